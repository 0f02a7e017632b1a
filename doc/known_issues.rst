Known issues
============

Each entry is a missed target, a failing or missing test, a weakness
found in review or a feature not yet built, with its reason. An entry
leaves the list when it is fixed and its test passes.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The clock of 2.08 ns is not met at the slow corner.
     - ``make synth`` times the full design of both builds. Setup and
       hold at the fast corner pass. Setup at the slow corner fails by
       151.3 ps (ingress) and 193.8 ps (egress), against 257.5 ps and
       128.1 ps before this round of timing work. The worst ingress
       paths run from the completion intake's register
       (``g_port[*].u_cmp.data_q``) into the thread table and into the
       shared-path register of the release engine. The worst egress
       paths run from the semaphore unit's request register
       (``req_q``) into its pending flags (``pend_q``), a net that fans
       out to every thread. Neither path has had a round of changes
       yet. The paths that had their rounds now pass in the full
       design or in the unit alone: the link stage (+229 ps, tracker
       alone), the dispatcher's pick (+131 ps, full design), the
       semaphore unit's unlink and append paths (clear of the 500
       worst endpoints, unit alone), the re-tag inserter's domain into
       the free-thread set (gone from the worst endpoints). Syntheses
       moved single path groups by up to 270 ps after small RTL changes
       elsewhere, so unit-alone figures only rank changes roughly. The
       next step is a one-hot copy of the completion register's thread
       in ``adc_trk_cmp`` and a registered, decoded request thread in
       the semaphore unit. No path was fixed by relaxing the clock.
   * - The semaphore unit's second timing round is measured only in
       the unit alone.
     - The join picker and the grant stage were changed for the worst
       semaphore paths of the full synthesis (see the Synthesis section
       of ``doc/semaphores.rst``). Each change was measured with
       ``make synth-unit UNIT=adc_sem``, where those paths already had
       positive slack and an untouched path moved by 70 ps between runs.
       ``make synth`` was not rerun, so the full-design slack after the
       round is not known. The egress paths from the table into the
       pending states (-93.0 ps) and their parity flags (-76.9 ps), and
       the join picker's decode of its taken index (-90.3 ps), had no
       change of their own. The owed-grant picker was also tried with
       its taken and kept picks side by side, for the egress path into
       its registers (-107.2 ps). Its tests passed, but the unit alone
       then failed by 127.7 ps on the unlink's writes of the next
       pointers, so the change was not kept. The Murphi model was not
       rerun, because the changes keep the order of requests, turns and
       ends (the unit testbench's logs match the previous RTL line for
       line).
   * - The order tracker alone does not keep its slack over 50 ps in
       every synthesis at the slow corner.
     - Every candidate register of the release engine now keeps a
       one-hot copy of its thread for the busy mask and the table
       selects, and the head and unlink checks of the commit are
       compared against every source before the source is known. The
       tracker alone was synthesized with and without the second change,
       in the ingress build and, from the same file list, with the
       tracker's build parameter set to egress (results below, in ps). The worst path of the low runs
       goes from the thread of a completion register through its
       thread-table lookup, the completion accept and the expiry's race
       check into the shared-path register and its one-hot copy. The
       completion register has no one-hot copy of its thread yet. That
       path moved by about 270 ps between runs in which its logic did
       not change, so a single run does not rank the two versions.

       .. list-table::
          :header-rows: 1

          * - Build
            - One-hot copies
            - Also source compares
          * - Ingress
            - +2.0
            - -139.0
          * - Egress parameter
            - -241.5
            - +53.9

       The second change shortens the worst tracker path of the last
       full egress synthesis (-316.5), from the parity check of the
       record RAM through the commit's source into the direct
       registers, which a run of the tracker alone does not show. In
       the +2.0 run the worst path is the domain table's write address,
       and in the +53.9 run a thread-table entry. The release engine's
       own worst path in those runs is the shared-path register at
       +90.2 and +71.3. The full design synthesized with these changes
       gives the figures of the entry above.

       The tracker alone was synthesized three times more in the ingress
       build. The previous RTL gave -139.0 again, so a run repeats
       exactly. The first version of the retry (tracker chapter,
       Progress bound) gave -254.7, on the same path from the
       completion register into the shared-path register's one-hot
       copy. The final version, with the retry selected after the
       round-robin arbiter and the candidate registers in their own
       module, gave +130.6. Its worst path runs from the shared-path
       commit register through the busy mask and the pick into the
       pick register, and no path from a completion register is among
       its 500 worst endpoints. The full ingress design with the final
       version gave -169.5 at the slow corner, with 107 failing
       endpoints: 96 in the error log from the APB address input, 8 in
       the thread table from the registered expiry thread and 3 from
       the inserter's hold. No endpoint of the release engine fails
       there (worst +29.0, the pick register's one-hot copy from the
       registered expiry thread), and no path from a completion
       register is among the 500 worst endpoints. The egress build was
       not synthesized.

Failing tests
-------------

These tests stay in their lists and are named in ``dv/known_fails.txt``,
so that they run in every CI run without failing it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``tb_trk retry_insert`` (egress, seed 5)
     - The test checks at full size that an insertion was written into
       the domain of a waiting retry. With this seed none was, while
       the ingress and egress runs of ``tb_trk all`` reached one to
       three. The order checks of the test pass. See also Verification
       not yet done.

Verification not yet done
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - ``make coverage`` is not in CI yet.
     - Its last full run, at ``JOBS=3``, took 61 minutes of wall time
       and 84 minutes of CPU time on the shared machine at a load of 30
       to 50, and has not been timed on an idle machine, where we
       expect 12 to 15 minutes. The report over that run failed only on
       the timeout cover point, whose sampler was then corrected. With
       the ``sems`` part rebuilt and rerun with the corrected sampler,
       the report over the same runs passes, but a full run with it has
       not been made (Coverage in the verification plan).
   * - The chain-limit and semaphore-queue cover points are inferred,
       not read from the design.
     - The tracker has no signal for a chained commit, so the sampler
       counts runs of releases of one domain in consecutive cycles,
       which a direct release can also extend. The queue length of a
       semaphore is counted from the semaphore checker's pending
       requests and can be one longer than the design's queue for a
       few cycles after a request joins or before its grant is shown.
   * - The formal proofs are bounded, and the deep ones run in a
       narrowed environment.
     - Every task is a bounded check from reset, at 16 threads and 4
       domains for the tracker and 4 threads and 2 semaphores for the
       semaphore unit. No unbounded proof finished, because PDR did not
       converge on either unit in runs of 5 to 10 minutes. The tasks in
       the full environment are shallow: order and loss run to 11 steps,
       turn to 10 and semaphore ownership to 11, while the first release
       comes in step 10, so they see only the first commits. The deeper
       tasks (re-tag hold to 14 steps, head progress to 21 and 30,
       expiry to 29) assume that the output is always ready, that no
       register release or second completion port is used, that a
       completion names a running thread and that data fields are zero,
       and some of them use only 4 threads or one domain, the expiry
       task both (``formal/sby/README.rst``, Environment). What they
       prove holds only for the traces those assumptions leave. A
       planted fault that disables the re-tag hold fails the ``retag``
       task in step 13, but the hold itself is checked only in that
       narrowed environment with 4 threads, and only in step 13, the
       first step in which a head can be held, because depth 15 no
       longer finishes within the time limit on the current release
       engine. The expiry and head progress tasks end in the first
       step in which their bound can be broken, or one step later, so
       they check only responses that start in the earliest one or two
       cycles possible (an expiry armed in step 12, a head waiting from
       step 12 or 13). With the mask path disabled in a copy of the
       RTL, the bound of 16 is first broken in step 29, which is why
       the four-domain task runs to depth 30.
   * - The formal tasks have not been timed on an idle machine, and the
       semaphore tasks were not run on the current RTL.
     - The last run of the ten tracker tasks (``make formal JOBS=8``)
       passed at a load average of 57 to 72 on 8 cores, with the
       slowest tasks at 240 s (``progress_domains``) and 172 s
       (``expiry``) against the limit of 900 s. An earlier run at a
       load of 50 to 80 took up to 424 s per task. We expect less than 400 s per task on an idle
       machine but have not measured it. ``sem owner`` and ``sem cover``
       end in an elaboration error of ``adc_sem`` at 4 threads, so
       ``make formal`` fails until that is fixed.
   * - The Murphi pipeline model with the retry of a lost mask
       candidate has not been checked in full.
     - ``make model`` on a machine at a load average of about 45 stopped
       both models at ``MODEL_TIMEOUT`` (1,200 s), the pipeline model
       after at least 400,000 states without an error. The figures are
       in the models' README. The limit was not raised, and a run on an
       idle machine is still to be made. The model's progress check is a
       drain check and keeps no wait count for each finished head, so
       the bound of the tracker chapter rests on simulation.
   * - An insertion into the domain of a waiting retry is reached only
       at full size, and only behind the retried head.
     - ``tb_trk retry_insert`` re-tags younger packets into the domains
       of competing heads while a run of expiries keeps retries waiting.
       In the full-size runs made, one to three insertions a run met a
       retry, in its pick, query or commit cycle, except the egress run
       with seed 5, which met none (Failing tests). At the reduced size
       none met a retry in 16 rounds, so the test checks that it reached
       the case only at full size.
       An insertion that lands ahead of the retried head needs an older
       packet of the domain to leave between the re-tag's query and its
       insertion, and no test aims at it.
   * - ``HeadProgress`` does not count while any flush runs.
     - The bound leaves flushes out, so a hang that keeps a flush from
       ending is seen only by the testbenches' watchdogs and drain
       checks. The flush hang of a direct candidate, fixed after the
       review of the retry, was found by ``tb_trk retry_flush`` while
       the property still counted through flushes.
   * - The formal harness of the semaphore unit restricts its inputs.
     - Thread ends come in one slot, a core waits for the answer to a
       request before the next one, and sequence numbers stay below 16
       and never go back. Without these the search did not reach depth
       8 in 10 minutes.
   * - The routed netlists are not proved equal to the RTL.
     - The job in ``tools/`` was run with a one-hour budget on the
       routed ingress netlist and, as a trial, on the synthesized one.
       Both ended with no answer (budget spent, exit code 2), which
       counts as a failure. A second job on the routed ingress netlist,
       which pairs the registers one to one (no ``mode`` line), also
       ended with no answer after 48 minutes. The machine was shared
       with the other members' jobs at a load of 35 to 70 on 8 cores.
       The egress check (``make lec-egress``, before the RTL changes
       above) ended with no answer after 45 minutes because the routed
       reset synchronizer flop ``u_rst_sync.sync_q[1]`` has no partner
       of its own in the reference, so the checker's rule against
       unseen pulses on clears could not be judged. Turning that rule
       off would hide glitches on the reset, so it was left on. A run
       on an idle machine, or unit by unit, is the next step.
   * - The layout covers the reduced configuration only.
     - The full design of about 440,000 cells is past the 40,000 cells
       at which the layout runs whole, so ``make pnr`` lays out
       ``rtl/adc_reduced.f``. Its arrays all stay under 4,096 bits, so
       no memory macro is placed, while the full design has 12
       (ingress) and 14 (egress). The full-size floorplan with macros
       has not been laid out.
   * - The egress layout figures in the README predate the latest
       dispatcher, semaphore unit and register changes.
     - The egress layout was measured on the RTL before those changes
       were merged and could not be repeated in time (a layout took
       about 50 minutes per build on the shared machine). Its synthesis
       estimate at the slow corner moved from -26.3 to -19.2 ps. The
       ingress layout was run again on the current RTL.
   * - Gate-level runs are functional only.
     - They use the typical-corner cell models with ``-nospecify`` and
       no back-annotated delays, so timing rests on the layout's static
       timing alone. The smoke test starts the netlist's flops from
       random values (``-initreg``), as the RTL runs do. Only the reset
       check starts from X. It holds the data inputs at 0, every valid
       low and every downstream ready high.
   * - In the random tests, error log entries that find the log full
       are checked only through the counters.
     - The testbench reads one entry per four cycles over APB. Tests
       with a higher error rate overflow the log (in the last full run
       ``malformed``, ``bad_completions``, ``hang_random``,
       ``sem_ordered``, ``sem_ordered_reuse``, ``wdog_limit_lower``,
       ``torture`` and ``expiry_storm``). The interface says what a full
       log does, but not in which cycle each kind of event reaches the
       log after the handshake or expiry that causes it, so the model
       cannot tell which events were left out when events and pops meet
       near a full log. Every entry that was read is still matched, and
       every counter is compared exactly. The directed test
       ``errlog_full`` spaces its events and stops the reader, so there
       every kept and every dropped entry is predicted.
   * - A semaphore revoke by a flush is optional in the model.
     - The specification revokes a running entry as its flush drop is
       released, which the ports do not show, and the interface gives no
       cycle from which a revoked thread counts as ended. A release of
       the semaphore by the thread near that cycle may or may not come
       first, so the model takes the revoke entry as optional. The test
       ``sem_four_ends``, where no release races the revoke, checks the
       revoke count exactly. Only that test and the parity tests flush.
   * - The top-level model cannot place a completion against a flush
       revoke.
     - A completion of a running packet in a flushed domain may come
       before or after the revoke, and the ports do not show which. The
       model accepts it, allows an ``ERR_LATE`` for it, and takes its
       semaphores as released by the completion. If the revoke came
       first, the tracker ends the thread by the revoke instead, and a
       semaphore still held would be logged as revoked, which the model
       does not expect. No top-level test completes a thread of a
       flushed domain in that window. The unit testbench sees the
       revoke cycle and checks the rule exactly.
   * - Planted fault m02 is waived.
     - It changes the reset value of the watchdog's enable flag, which
       only gates threads that are armed, and arming is reset with it.
       No test can see it, and the equivalence check could not pair the
       registers. This is one of the two waivers allowed.
   * - The enqueue arbiter's late select has been timed in the unit
       alone only.
     - The full synthesis was not run again after the change, so its
       effect on the egress paths from the tracker's record RAM into
       ``u_enq`` is not known. The arbiter alone was synthesized in the
       egress build with the release ports constrained to arrive late.
       With releases at 1,450 ps the old arbiter fails by 21.8 ps and
       the new one passes by 15.5 ps, and at 1,650 ps the new one still
       passes by 21.7 ps. Its remaining depth from ``rel_valid_i`` is the
       write enable of a store entry, which fans out to 120 registers.
       In the same unit run with the normal input delays, the worst
       register path (read pointer to upper record) went from over
       600 ps of slack to 169.9 ps.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - A flush can release drops of a domain ahead of an older packet
       re-tagged into it.
     - A flush cannot wait for a pending re-tag into its domain,
       because that re-tag waits for the flush. This needs a parity
       error, and the order of the flushed domain is already lost then.
   * - A grant whose stored sequence number fails parity carries the
       number as it was read.
     - The stored number is the only copy, so it cannot be corrected.
       The grant goes out as ``GNT_ERR_PARITY`` to the right thread, and
       a thread has one pending request, so software should take any
       ``GNT_ERR_PARITY`` to its thread as the answer to that request.
       The random unit tests do not inject this error, only the directed
       unit tests ``seq_parity`` and ``seq_parity_end`` and the top-level
       test ``parity_seq`` do. All of them flip the parity bit alone, so
       the number in the grant is still right and no test sends a grant
       with a wrong number.
   * - A finished head has no bound while re-tags into its domain are
       pending, and none when its own re-tag waits for the inserter.
     - The inserter holds the whole domain for each insertion, younger
       re-tags included, and a candidate that cannot commit because of
       a hold or a busy inserter is dropped without a retry. A stream of
       insertions can thus keep a head back, and a re-tag that needs the
       inserter can find it taken by another candidate every time its
       turn comes. In a proof trace at 16 threads a done head waited 9
       cycles while two younger packets were re-tagged into its domain.
       The bound of the specification (Release engine) leaves out both
       cases. ``HeadProgress`` leaves out the first and still checks
       the second, which has not fired in any run so far.
       ``tb_trk retry_insert_busy`` reaches a re-tag head that finds the
       inserter busy and checks only order and the other heads' bound.
       The formal progress tasks leave out both, so they say nothing
       about these heads.
   * - A re-tagged successor never chains, and a chain stops while a
       re-tag into its domain is pending.
     - Such packets take the mask path, about two cycles more. Order is
       kept. The latency target is met with re-tags in the measured
       mix.
   * - A chain gives way to every shared-path read on its record port.
     - The chain reads a successor's record only on a port that the
       shared path leaves free, so a pick on the same port breaks the
       chain and costs its domain two cycles. Letting the shared path
       read first only for an expiry or a retry was proposed in review
       and not built. ``tb_trk chain_collide`` runs a chain on port 0
       while lone heads on that port finish. At full size (ingress,
       seed 1) 19 chain reads gave way in four runs and 1 slot stayed
       empty in 317 cycles with a finished head waiting, which is within
       its limit of 5%. The throughput tests meet 0.95.
   * - At the fast corner the layout's timer ignores one arc of the
       XOR2 and XNOR2 cells, with a warning for each in the log.
     - The FF library gives these cells an unconditioned A-to-Y arc
       that the SS library lacks. The conditioned A-to-Y arcs are still
       timed at both corners, so a path through such a cell is not
       lost, but its fast-corner delay comes from those arcs only.

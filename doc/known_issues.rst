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

A failing test stays in its list and is named in ``dv/known_fails.txt``,
so that it runs in every CI run without failing it. No test is listed
at present.

Verification not yet done
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - ``make coverage`` fails and is not in CI.
     - Its last full run took 27 minutes at ``JOBS=6``, mostly in the
       Verilator builds (the tracker's unit testbench at the reduced
       size alone takes about 20 minutes to compile). The egress build
       reached 98.9% of lines and 98.3% of branches. The stage then
       failed because the report also judges the reduced builds of the
       unit tests, which carry no covergroup bins, and the report was
       not rerun. In the same run four RTL cover properties of the split
       semaphore unit had no hit (``DeferredJoin``, ``SkipCancels``,
       ``SeqParityGrant``, ``SeqParityFree``), and no test reaches them
       yet. The report must judge only the full-size builds, and those
       points need tests or listed reasons, before the stage joins CI.
       Because the top-level Verilator runs moved into this stage, CI
       now runs the top-level tests on the team simulator only.
   * - Some cover points are not reached by any test and are excluded
       with a reason in ``dv/cov/exclusions.txt``.
     - No test provokes ``ERR_TAIL``, ends four threads in one cycle
       (``FourEnds``), reaches the flush case ``CoverFlushEmpty``, or
       resets the block during register traffic.
   * - The chain-limit cover point is inferred, not read from the
       design.
     - The tracker has no signal for a chained commit, so the sampler
       counts runs of releases of one domain in consecutive cycles,
       which a direct release can also extend.
   * - The formal proofs are bounded and shallow, and the expiry bound
       is not proved.
     - The tracker is checked at 16 threads and 4 domains to 10 or 11
       steps from reset (18 for the head progress bound), and the
       semaphore unit at 4 threads and 2 semaphores to 11 steps. The
       first release can come in step 9, so few commits are covered. A
       breach of the re-tag hold needs about 13 steps, and a planted
       fault that disables the hold was not caught by the order task to
       depth 12, so the re-tag hold rests on simulation.
       No unbounded proof finished, because PDR did not converge on
       either unit in runs of 5 to 10 minutes. The expiry task can only
       fail after about 26 steps, because an expiry arms only once a
       head and a done successor are linked (around step 10) and the
       bound adds 16. In the last run it passed all 28 steps with the
       ``abc bmc3`` engine, but its reachability is not shown: the cover
       of an armed expiry that reaches its bound was moved out of the
       ``cover`` task into ``expiry_cover`` (depth 28), which is not in
       the default task list because it had not passed step 13 after
       ten minutes. The expiry proof may therefore hold vacuously, and
       the successor bound after an expiry rests on simulation (the
       ``expiry_latency`` test and the ``ExpiryProgress`` assertion).
       The progress task checks 8 cycles at 16 threads, below the
       bound of 2 x 16 + 8 cycles that the design gives at that size.
       It passes because 18 steps leave too few heads waiting, and a
       deeper run can fail without a fault in the design.
   * - The Murphi pipeline model with the retry of a lost mask
       candidate has not been checked in full.
     - ``make model`` on a machine at a load average of about 45 stopped
       both models at ``MODEL_TIMEOUT`` (1,200 s), the pipeline model
       after at least 400,000 states without an error. The figures are
       in the models' README. The limit was not raised, and a run on an
       idle machine is still to be made.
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
   * - Error log entries that find the log full are checked only
       through the counters.
     - The testbench reads one entry per four cycles over APB. Tests
       with a higher error rate overflow the log (in the last full run
       ``malformed``, ``bad_completions``, ``hang_random``,
       ``sem_ordered``, ``sem_ordered_reuse``, ``wdog_limit_lower``,
       ``torture`` and ``expiry_storm``), and the model cannot tell
       which events were left out. Every entry that was read is still
       matched, and every counter is compared exactly.
   * - A semaphore revoke by a flush is optional in the model.
     - The model does not know the cycle in which the flush revokes a
       running thread, so a grant delivered after that may or may not be
       revoked. Only the parity tests flush.
   * - Parity errors in the semaphore unit's sequence RAM have no
       top-level test.
     - They are tested only in the semaphore unit's testbench
       (``tb_sem seq_parity_end`` and its neighbours).
   * - No top-level test makes an ordered semaphore request from a new
       thread whose predecessor passed while its link was being written.
     - The review of the delayed link asked for one. The unit test
       ``tb_trk link_turn`` checks that the turn reaches the new thread
       when its predecessor skips in either link stage, and the
       semaphore unit reads only that flag, but the request itself was
       not driven.
   * - Planted fault m02 is waived.
     - It changes the reset value of the watchdog's enable flag, which
       only gates threads that are armed, and arming is reset with it.
       No test can see it, and the equivalence check could not pair the
       registers. This is one of the two waivers allowed.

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
       tests ``seq_parity`` and ``seq_parity_end`` do.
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
   * - A re-tagged successor never chains, and a chain stops while a
       re-tag into its domain is pending.
     - Such packets take the mask path, about two cycles more. Order is
       kept. The latency target is met with re-tags in the measured
       mix.
   * - At the fast corner the layout's timer ignores one arc of the
       XOR2 and XNOR2 cells, with a warning for each in the log.
     - The FF library gives these cells an unconditioned A-to-Y arc
       that the SS library lacks. The conditioned A-to-Y arcs are still
       timed at both corners, so a path through such a cell is not
       lost, but its fast-corner delay comes from those arcs only.

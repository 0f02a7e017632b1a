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
   * - Under a second seed of the synthesis search the egress build
       keeps only +56.8 ps at the slow corner.
     - The semaphore queue table's pointer writes from the unlink
       stage's thread (``u_sem.u_table.next_q`` from
       ``u_sem.u_unlink.unlink_thread_q``) moved from outside the
       worst 500 endpoints to +56.8 ps with seed 3 (Timing edge). The
       binary unlink thread reaches about 275 loads through a buffer
       tree before any logic, and the path still meets 2.08 ns, but not
       with the 100 ps that one synthesis moves a path by.
   * - A finished head held by a stream of younger re-tags into its
       domain can wait past the release bound.
     - ``bound_retag_stream`` measures 654 (ingress) and 653 (egress)
       cycles against the bound of 2 x NUM_THREADS + 8 = 520 (Failing
       tests). Each insertion drops the candidates of its domain, so
       the head can miss every pick while the insertions go on.
   * - With the watchdog off, a thread that sends 1,048,579 or more
       second requests for the semaphore it waits for can close the
       request channel.
     - Each thread counts up to 1,048,575 held error grants (20 bits),
       which a thread cannot reach while the watchdog runs. With
       ``WDOG_LIMIT`` at 0 a further second request of the same thread
       takes a held entry in the four-entry error grant buffer
       (semaphore chapter, Backpressure and progress). Four such
       entries close the request channel until one of the requests that
       they wait for is answered. If that needs a request of another
       thread, such as a nested request of the semaphore's owner, only a
       completion or revoke of a thread reopens the channel.
       ``held_full`` (semaphore unit test) covers two such entries.

Timing edge
-----------

Both builds meet 2.08 ns at both corners in ``make synth``, the ingress
build with +112.4 ps at the slow corner (``make synth-ingress``) and the
egress build with +193.8 ps (``make synth-egress``). The table lists
every path group within 250 ps of the clock among the 500 worst
endpoints of each run. Those reach +181.3 ps in ingress and +255.2 ps
in egress, so ingress groups between +181.3 ps and +250 ps are not seen.

One synthesis moves a group by 100 ps and more after changes elsewhere.
Synthesis builds the buffer trees of wide nets cheaply unless it is
told to size them, while the report times the netlist as it stands, and
a tree of single small cells on a late net of wide fan-out cost 200 to
400 ps in earlier runs. Synthesis now sizes every tree and aims at 88%
of the period (``tools/README.rst``). A second synthesis of the same RTL
with another seed of the synthesis search gave +172.4 ps (ingress) and
+56.8 ps (egress), which is all the spread that was measured on it. The
egress figure of that run is the semaphore queue table's pointer writes
from the unlink stage (Missed targets). The ingress build's worst group
is the tracker candidate stage's slow-path flags from its pair lookup,
which stood at +279.5 ps in the synthesis of the previous RTL
although neither end of it changed.

.. list-table::
   :header-rows: 1
   :widths: 12 48 12 28

   * - Build
     - Group (endpoint from start point)
     - Slack
     - Endpoints
   * - ingress
     - ``u_trk.u_rel.u_cand.slow_busy_q[]`` from
       ``u_trk.u_rel.u_cand.g_pair_lookup[].pair_lookup_q[]``
     - +112.4 ps
     - 241
   * - ingress
     - ``u_trk.u_rel.u_cand.slow_next_onehot_q[]`` from
       ``u_trk.u_rel.u_cand.g_pair_lookup[].pair_lookup_q[]``
     - +143.8 ps
     - 256
   * - ingress
     - ``u_trk.u_tab.table_q[][]`` from the record RAM macro read
       (``u_trk.u_rec1_ram``)
     - +177.2 ps
     - 2
   * - ingress
     - ``u_trk.g_port[].u_cmp.hit_raw_q[]`` from ``cmp1_data_i[]``
     - +181.3 ps
     - 1
   * - egress
     - ``u_sem.u_grant.reject_valid_q[]`` from ``u_sem.end_q[][]``
     - +193.8 ps
     - 4
   * - egress
     - ``u_trk.u_rtg.head_q[]`` from ``u_trk.u_dom.l2_tail_q[]``
     - +194.8 ps
     - 3
   * - egress
     - ``u_trk.u_rel.u_cand.slow_next_onehot_q[]`` from
       ``u_trk.u_rel.u_cand.g_pair_lookup[].pair_lookup_q[]``
     - +201.7 ps
     - 193
   * - egress
     - ``u_trk.u_rel.u_cand.slow_busy_q[]`` from
       ``u_trk.u_rel.u_cand.g_pair_lookup[].pair_lookup_q[]``
     - +214.9 ps
     - 82
   * - egress
     - ``u_enq.out_lo_new_q[]`` from the record RAM macro read
       (``u_trk.u_rec0_ram``)
     - +220.7 ps
     - 1
   * - egress
     - ``u_trk.u_rel.u_cand.g_valid_copy[].valid_copy_q[]`` from
       ``u_trk.u_rel.u_cand.g_pair_lookup[].pair_lookup_q[]``
     - +222.1 ps
     - 16
   * - egress
     - ``u_trk.g_port[].u_cmp.match_q`` from ``cmp1_data_i[]``
     - +226.0 ps
     - 1
   * - egress
     - ``u_sem.u_log.auto_add_q[]`` from ``u_sem.end_q[][]``
     - +228.8 ps
     - 2
   * - egress
     - ``u_sem.u_join.append_sem_hot_q[]`` from ``u_sem.end_q[][]``
     - +232.7 ps
     - 52
   * - egress
     - ``u_trk.g_port[].u_cmp.hit_raw_q[]`` from ``cmp1_data_i[]``
     - +234.1 ps
     - 111
   * - egress
     - ``u_enq.cursor_q[]`` from the record RAM macro read
       (``u_trk.u_rec0_ram``)
     - +236.5 ps
     - 1
   * - egress
     - ``u_trk.g_port[].u_cmp.hit_raw_q[]`` from ``cmp0_data_i[]``
     - +245.9 ps
     - 7

Hold before layout misses by 1.1 ps (ingress) and 2.9 ps (egress) at
the write data pins of the record RAM macros, which the layout repairs
(``tools/README.rst``).

Failing tests
-------------

These tests stay in their lists and are named in ``dv/known_fails.txt``,
so that they run in every CI run without failing it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``apb_setup_hold`` (ingress, egress)
     - The test holds the setup phase of a transfer for more than one
       cycle and expects the access to complete without a wait state.
       APB4 allows a setup phase of one cycle only, and the interface
       now says so. The register block takes the cycle after the setup
       phase as the access phase, so it performs a write early and again
       after a wait state, and its protocol assertions fire. The test
       stays in the list as written.
   * - ``bound_retag_stream`` (ingress, egress, on the simulator and
       on Verilator)
     - A head alone in its domain completes while packets of other
       domains, all younger than it, complete one every four cycles with
       a re-tag into that domain. The head leaves only when the stream
       ends, 653 or 654 cycles after its completion with the record
       stream always ready, above the bound of 2 x NUM_THREADS + 8
       cycles. Each insertion drops the candidates of its domain and
       the pick has moved past the head, so the head can miss every
       pick while the insertions go on. The specification's bound leaves
       this case out today, and the tracker change that closes it has
       not landed. With gaps of 3, 5 or 6 cycles, or another phase of
       the head's completion, the head leaves within 35 cycles.

Verification not yet done
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Two planted faults are waived as equivalent by inspection, the
       most the requirements allow.
     - m02 (a reset value in the watchdog) and m44 (the reset value of
       the pick register's retry flag) change only a register that is
       read while a valid flag of its own is set, and that flag resets
       to zero. Their tests cannot catch them. eqy pairs registers by
       name and cannot take a changed reset value, and its run on the
       release engine for m44 did not finish partitioning in 20 minutes,
       so neither has a proof (``dv/mutants/mutants.tsv``).
   * - The release bound of finished heads is judged from the ports
       only, and loosely.
     - The head-bound monitor starts each wait at the latest cycle the
       ports allow (the verification plan, section Release bound at the
       ports), so a wait it reports can be shorter than the true one by
       the arbiter's backlog and by the time an older packet's record
       spent in the arbiter. A re-tag through the inserter is judged
       only when a plain packet right behind it in its old domain leaves
       first, and then against twice the bound. A re-tag followed by
       another re-tag, or by no packet, is judged only to its record in
       the target, from the records of the target's older packets, so a
       re-tag held at the head of its old domain while its target still
       holds an older packet is not seen there. The end of a flush is
       not visible, so a wait restarts at the domain's last flush drop.
       Every record past a packet's first is taken off the wait, which
       is more than a copy holds the arbiter. ``bound_inserter_race``
       has not failed on the current RTL in the seeds run (the longest
       wait of a re-tag head of interest and the packet behind it was
       391 cycles), so the check against twice the bound was shown to
       fire only with its limit lowered by hand to 48 cycles.
   * - The chain-limit and semaphore-queue cover points are inferred,
       not read from the design.
     - The tracker has no signal for a chained commit, so the sampler
       counts runs of releases of one domain in consecutive cycles,
       which a direct release can also extend. The queue length of a
       semaphore is counted from the semaphore checker's pending
       requests and can be one longer than the design's queue for a
       few cycles after a request joins or before its grant is shown.
   * - The cycle of a grant around its thread's end is predicted only
       on an idle unit.
     - The semaphore checker predicts the cycle in which a grant is
       made, and so whether an end drops it, only for an unordered
       request to a semaphore that has been free for 16 cycles, with no
       other request open and no request cancelled in the last 300
       cycles (a cancelled node may still be linked until then).
       Elsewhere it applies the rule at the ports (interface document,
       Grants around a thread end). That rule cannot tell a grant made
       in the cycle the unit sees the end from one made a few cycles
       later while the grant channel stays busy, and cannot find a grant
       made before the end and then lost. For a revoke it takes the beat
       of the flush drop as the end. The unit testbench still takes a
       grant that the unit may have made at the end as optional.
   * - The top-level semaphore checker is loose on error grants to a
       thread that has ended.
     - ``GNT_ERR_THREAD`` to a request whose thread was running at its
       handshake fails every test, but a ``GNT_ERR_REQUEST`` to an
       accepted request is still taken once its thread has ended. That
       covers a gap of the model, which predicts ``GNT_OK`` for a
       request taken one cycle after its thread's end for a semaphore
       the thread holds, where the unit rejects it. A request that
       waits for held error grants and whose thread ends is allowed to
       go unanswered, but the checker never requires it, because the
       ports give no bound on its final check while the grant channel
       is stalled. Its two checks that a held grant made after the end
       means a cancelled request, and that no release or skip is taken
       during a wait that the ports show, fired in none of the 51
       semaphore runs. The rule is held by the direct checks of
       ``second_wait_end``, ``second_wait_judged`` and the unit tests.
   * - The semaphore unit testbench takes the phase of a waiting request
       from the design.
     - Its model cannot tell the cycle of a waiting request's final
       check, so it checks the closed release channel only while the
       request surely waits, and ``held_judged`` decides from the
       design's check register whether a swept end fell into the wait,
       the final check or after it. The outcome of each phase comes from
       the rules. The model also still expects ``GNT_ERR_PARITY`` when
       the semaphore of a waiting request fails parity in its first
       check cycle, where the unit judges parity at the final check. No
       test reaches that case.
   * - The formal proofs are bounded, and the deep ones run in a
       narrowed environment.
     - Every task is a bounded check from reset. No unbounded proof
       finished, because PDR did not converge on either unit in runs of
       5 to 10 minutes, nor on the order task at 4 threads in 580 s. The
       tasks in the full environment run at 4 threads to 14 steps (order,
       turn) and 15 steps (loss), past the reuse of a thread (released
       in step 10, back in the pool in step 11, dispatched again in step
       12), but not to the second commit of a reused thread, and with
       no more than four packets in flight. At 16 threads they stay at
       10 and 11 steps. Semaphore ownership stays at 11 steps, which
       covers a grant to the next packet of a thread that has ended
       (step 8). Each further step costs five to ten times the one
       before. A
       planted fault in the expiry pair (a re-tagged successor paired
       with its expired head) is not caught by the order task in 14
       steps. The deeper tasks (re-tag hold to 14 steps, head progress
       to 21 and 30, expiry to 29) assume that the output is always
       ready, that no register release or second completion port is
       used, that a completion names a running thread and that data
       fields are zero, and some of them use only 4 threads or one
       domain, the expiry task both (``formal/sby/README.rst``,
       Environment). What they prove holds only for the traces those
       assumptions leave. A planted fault that disables the re-tag hold
       fails the ``retag`` task in step 13, but the hold itself is
       checked only in that narrowed environment with 4 threads, and
       only in step 13, the first step in which a head can be held,
       because depth 15 no longer finishes within the time limit on the
       current release engine. The expiry and head progress tasks end
       in the first step in which their bound can be broken, or one step
       later, so they check only responses that start in the earliest
       one or two cycles possible (an expiry armed in step 12, a head
       waiting from step 12 or 13). With the mask path disabled in a
       copy of the RTL, the bound of 16 is first broken in step 29,
       which is why the four-domain task runs to depth 30.
   * - The formal tasks run close to their time limit on a loaded
       machine.
     - In the last run of ``make formal JOBS=8`` (all sixteen tasks, the
       machine shared by other jobs at a load average of 35 to 65) every
       task passed and the stage took 765 s. The slowest tasks were
       ``progress_domains`` in 754 s and the 4-thread ``loss`` in 736 s
       against the limit of 900 s, although no task used more than 125
       s of CPU time. In an earlier CI run on the same RTL family, at a
       load average of 50 to 90, the four deep tracker tasks
       (``retag``, ``progress``, ``progress_domains``, ``expiry``) hit
       the limit and failed, so the stage needs a machine that is not
       heavily shared. No run on an idle machine was made.
   * - The Murphi pipeline model checks progress only as a drain.
     - ``make model`` passes (pipeline model 4,163,939 states in 138 s,
       message model 3,882,889 states in 45 s, on the shared machine).
       Its verifiers are compiled with clang where it is installed. With
       gcc alone they were 2.5 to 4 times slower per state, which a
       machine of two cores may not fit in the 1,200 s limit, and
       ``make model`` is not part of CI. The model's progress check is
       a drain check and keeps no wait count for each finished head, so
       the bound of the tracker chapter rests on simulation and on the
       bounded formal tasks.
   * - An insertion into the domain of a waiting retry is reached only
       behind the retried head.
     - ``tb_trk retry_insert`` aims one insertion in every directed
       round at a retry's pick, query or commit, at both sizes, and the
       runs made with seeds 1 to 10 reached the aimed stage in every
       round. Each of these insertions lands behind the retried head.
       One that lands ahead of it would need a re-tag X older than the
       retried head H whose query finds an older packet of the domain,
       which sits ahead of H in the list. H becomes the head only after
       that packet has left, and X is done by then, so H's query finds X
       pending and holds H back. H therefore cannot pass its query, lose
       the slot and wait for a retry while X waits for its insertion. We
       take from this that the case cannot occur under the rules of the
       tracker chapter, but no formal task checks the argument. The test
       counts such insertions and reports the count, which was zero in
       every run made.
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
   * - No test reaches a join into a queue whose entry fails parity in
       the join cycle.
     - With the semaphore unit's overlay parity flag for the join tied
       to zero, so that such a join would owe ``GNT_ERR_REQUEST``
       instead of ``GNT_ERR_PARITY``, the unit testbench (seed 1 at full
       and reduced size) and the nine ``parity_sem``, ``parity_seq``
       and ``pair_record_parity`` tests still pass, with the same port
       digests as before the overlay. The assertion ``OverlayMatches`` fails on that case,
       because its reference copy takes the flag from the join's own
       check, but the case needs a parity error of the semaphore in the
       one cycle in which a waiter of it joins.
   * - The routed netlists are proved equal to the RTL in two chained
       checks, and the second makes a weaker claim than a register-by-
       register proof.
     - ``make lec-BUILD`` first proves the routed netlist equal to the
       synthesized one with every register paired, then proves the
       synthesized netlist against the RTL with the stage records of
       synthesis as hints. One check of the routed netlist against the
       RTL found no answer within an hour, because the layout rebuilds
       cones of logic that the hints do not describe. The second check
       lets registers differ from the RTL's (synthesis drops constant
       bits and merges copies), so it shows that every start state of
       the netlist acts as some start state of the RTL. It also runs
       without the guard against pulses on clocks and clears, which
       stopped at the reset synchronizer's last flop, and has the
       netlist's clocks and clears proved plain instead (clocks through
       buffers alone, clears from one input or synchronizer). A planted
       gate fault in a copy of the routed netlist failed the first check
       with 43 differing points. The same fault in a copy of the
       synthesized netlist ended the second check with no answer after
       about 31 minutes, which fails the target but names no differing
       point.
   * - The layout covers the reduced configuration only.
     - The full design of about 630,000 cells is past the 40,000 cells
       at which the layout runs whole, so ``make pnr`` lays out
       ``rtl/adc_reduced.f``. Its arrays all stay under 4,096 bits, so
       no memory macro is placed, while the full design has 12
       (ingress) and 14 (egress). The full-size floorplan with macros
       has not been laid out.
   * - Gate-level runs are functional only.
     - They use the typical-corner cell models with ``-nospecify`` and
       no back-annotated delays, so timing rests on the layout's static
       timing alone. The smoke test starts the netlist's flops from
       random values (``-initreg``), as the RTL runs do. Only the reset
       check starts from X. It holds the data inputs at 0, every valid
       low and every downstream ready high. The netlist runs only the
       ``smoke`` test, and the simulator warns there that two property
       modules of the testbench find no target, because they bind to
       units that the flat netlist no longer has.
   * - In random tests with semaphore revokes, error log entries that
       find the log full are checked only through the counters.
     - The reference model keeps a cycle model of the log as the
       testbench's reader sees it. It places every event with a port
       cause at its event cycle and checks every ``ERRLOG_STATUS`` and
       ``ERRLOG_DATA`` read and, at the end, the number of dropped
       events exactly (``malformed`` and ``bad_completions`` overflow
       the log by 358 to 606 events and are predicted exactly). It gives
       up at the first event that has no fixed cycle or may not happen
       (a revoke, a flush or parity event, the ``ERR_SEM_REQUEST`` of a
       skip that cancels a waiting request, which the model learns from
       the grant, or a late completion in a domain being flushed), and
       prints where in ``MEASURE log_prediction``. ``hang_random``,
       ``sem_ordered``, ``sem_ordered_reuse``, ``wdog_limit_lower``,
       ``torture`` and ``expiry_storm`` give up at their first
       ``ERR_SEM_REVOKE``, because no document gives the cycle in which
       a thread's end reaches the semaphore unit. After that, every
       entry that was read is still matched, and every counter is
       compared exactly.
   * - The grant to another thread that follows a thread end has no
       stated cycle.
     - The interface gives the cycle in which the unit sees a completion
       or an expiry, but not the cycle of a revoke, nor the join cycle
       of an ordered request whose turn arrives (``thr_turn_i`` is
       internal). ``sem_ends``, ``sem_ordered_mix`` and
       ``sem_turn_link`` therefore check the order of the grants to
       waiters and younger threads and that cancelled requests are never
       granted, and only measure the cycles (11 from an expiry to the
       younger thread's ordered grant, 5 from a flush drop's beat to the
       next waiter's grant, in the last runs). Grants behind a stall of
       the grant channel are likewise checked for order only, unless
       their request was taken on an idle unit.
   * - A semaphore request or skip taken while a flush may already have
       revoked its thread is checked loosely.
     - The interface leaves the outcome free until the beat of the
       thread's flush drop. For a release the model ties
       ``ERR_SEM_STALE`` to the revoke of the same semaphore, and for a
       completion ``ERR_LATE`` to the revokes and to the handle of the
       drop, but a request there may draw ``ERR_SEM_THREAD`` and a skip
       ``ERR_SEM_STALE`` without the model tying either to the grant or
       to the turn. No test makes a request or a skip in that window.
       The model opens the window when a test injects the fault, since
       the ports do not show when the flush starts.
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
   * - The ``rel_`` tests see the skid and the record parity events
       through internal ports.
     - They read the tracker's ``rel_valid_o`` and ``rel_ready_i`` and
       the error unit's tracker events, as the coverage sampler does.
       A netlist keeps neither, so at gate level these probes stay
       quiet and the tests fail on their own reach checks rather than
       pass. None of them runs at gate level or in the Verilator lists
       of ``make coverage`` yet. Their image part (``release``) was
       built once on Verilator for ``ingress_reduced`` (about six
       minutes), where ``rel_parity_held`` and ``rel_patterns`` pass.
   * - The ``rel_load`` tests check no figure at 50% backpressure, nor
       an enqueue latency under backpressure.
     - The specification states 0.95 records per cycle at 10% and the
       four-cycle latency at no backpressure only. The tests report the
       rate at 50% and the latencies, and check only the 0.95 at 10% in
       the full builds and the three-cycle first beat of a lone head
       into an empty stream.
   * - The semaphore log's completion count assumes the owner written by
       the grant.
     - To keep the count off the table's late path, the semaphore granted
       in the previous cycle is left out of the count by its registered
       index alone, which equals the old rule only while a granted
       entry's owner is the granted thread. The assertion
       ``LateOwnerDiffers`` checks this in every simulation, and every
       run made held it.
   * - The register tests' coverage image takes about 19 minutes to
       compile.
     - The register tests inline a cycle model of the register block
       into one coroutine, so their Verilator image is built in a part of
       its own (``tb_top:regs``), and its compile is most of the 22.5
       minutes of ``make coverage``.
   * - The port digest tells that two versions of the RTL differ at the
       ports, not in which cycle or port.
     - Equal digests also hold only for the stimulus of the tests and
       their seeds on one simulator. The first differing cycle has to be
       found by dumping the ports of both runs. ``apb_prdata_o`` is taken
       in the access phase of writes too, where the interface leaves it
       free except after an error, so a change there shows as a
       difference although no master reads it.
   * - Planted fault m02 is waived.
     - It changes the reset value of the watchdog's enable flag, which
       only gates threads that are armed, and arming is reset with it.
       No test can see it, and the equivalence check could not pair the
       registers. This is one of the two waivers allowed.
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
   * - A flush's head search can be held off while re-tags of other
       domains keep the inserter busy, until the re-tags in flight run
       out.
     - Found in the design review of the claims on finished heads. The
       flush searches for its domain's
       head through the inserter's compare port, only in a cycle in
       which the port is idle and no packet is handed to the inserter.
       Direct candidates that take the inserter every third cycle hold
       the search off until the re-tags end, which has no stated bound,
       although the stop of dispatch ends the supply of new packets. The flushed domain stays
       held meanwhile, and a link into it stops every dispatch in L1.
       No test flushes beside a stream of insertions. A fix keeps the
       inserter's ready low while a flush waits for its search, a term
       from flops.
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
       about these heads. The head-bound monitor runs in every
       top-level test, and the runs in which it reports a wait above the
       bound are listed under Failing tests.
   * - A re-tagged successor that needs the inserter never chains.
     - It takes the mask path to the inserter, about two cycles more.
       Order is kept. Its release waits for the older packets of its
       target anyway.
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
   * - Kept nets and registers carry structure that synthesis would
       otherwise undo.
     - The completion intake's per-thread stamp compares, the pool's
       prefix stages and group flags, and the copies of the re-tag hold
       domain, the offered core, the semaphore port's thread, the
       candidate registers' valid bits for each group of the pick, the
       linking domain for each eighth of the thread table and the
       enqueue store's read pointer are marked so that synthesis neither
       merges nor refolds them. So are the copies of the latest timing
       changes: the commit's source select for each group of its
       consumers, the pair query's expiry flag for each group of
       eight threads, the one-hot successor copies, the dispatcher's
       read pointer one ahead, the turn pick's select for each group of
       threads, the domain table's load enables, and the semaphore
       unit's request overlay state and held-count threads. Synthesis
       reports that some of these copies still share gates, because not
       everything they read is copied. Without
       the marks the completion intake moved from +151.8 ps to -37.4 ps
       between two syntheses of the same logic. A synthesis that
       ignores the marks would give back the old paths. The timing rounds
       together grew the full design from about 435,000 to 475,000
       (ingress) and 479,000 (egress) cells, kept logic included. The
       domain table's registered source select and copies alone added
       about 18,000. The private copies of the link's tail check, of the
       semaphore grant head's halves and of the reject gate's threads
       are kept the same way.
   * - The per-source short queries and the timing copies cost about
       156,000 cells.
     - The chain and the expiry pair each get a short query of their
       own with a stamp compare over all 256 entries, and every
       candidate register keeps its successor's stamp and re-tag target,
       so that the predicted commit only selects a result bit. Simpler
       forms missed the clock by 215 ps and more in the tracker's own
       synthesis. Each source also reads its successor's entry through
       an AND-OR of its own, the pair's query runs in groups of eight
       threads, and late selects are copied for each group of their
       loads. The semaphore unit counts held error grants in 20 bits per
       thread. The full design went from 474,722 to 630,720 cells
       (ingress) and from 478,521 to 634,031 (egress) since 1.0
       (``make synth``), with synthesis aiming at 88% of the period and
       sizing its buffer trees.

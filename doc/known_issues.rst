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
     - ``make synth`` times the full design of both builds. Setup at the
       fast corner and hold at the fast corner pass, setup at the slow
       corner fails by 257.5 ps (ingress) and 128.1 ps (egress). The
       worst paths are in the order tracker (the release engine's direct
       candidate into its shared-path register, and the re-tag
       inserter's domain into the free-thread set). The dispatcher's
       pick-and-clear loop (-142 ps) and the semaphore unit's unlink
       pick and grant selection (-118 ps) also fail in the ingress
       build. In a synthesis of the tracker alone the link stage, from
       the domain-table read through the tail check into all 256
       thread-table entries, misses by 174 ps. The semaphore unit alone
       missed by 36 ps and passes with 77 ps since its rework, after
       which the full design was not synthesized again. Two rounds of
       RTL changes were made on
       each of these units. The next step for the tracker is to apply
       the link one cycle later, with a bypass into the next link, the
       commit's successor lookup and the compare port. No path was fixed
       by relaxing the clock.

Verification not yet done
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Formal proofs are not run.
     - The formal stage of CI is not built yet.
   * - ``make coverage`` is not yet in CI, and its time at ``JOBS=8``
       was not measured.
     - The stage was run once at ``JOBS=2`` on a heavily loaded
       machine (68 minutes of wall time, 73 minutes of CPU time). The
       verification plan, section Coverage, gives the figures.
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

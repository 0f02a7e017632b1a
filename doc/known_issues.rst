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
       thread-table entries, misses by 174 ps, and the semaphore unit
       alone misses by 36 ps. Two rounds of RTL changes were made on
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
   * - Line and branch coverage and formal proofs are not run.
     - The coverage and formal stages of CI are not built yet. The
       testbench runs under Verilator, which will measure coverage, but
       only the unit tests and four top-level tests run there, because
       its build of the top takes many minutes.
   * - The routed netlists are not proved equal to the RTL.
     - The job in ``tools/`` was run with a one-hour budget on the
       routed ingress netlist and, as a trial, on the synthesized one.
       Both ended with no answer (budget spent, exit code 2), which
       counts as a failure. The machine was shared with the
       other members' jobs at a load of about 60 on 8 cores. The egress
       check was started last. A run on an idle machine, or unit by
       unit, is the next step.
   * - The layout covers the reduced configuration only.
     - The full design of about 440,000 cells is past the 40,000 cells
       at which the layout runs whole, so ``make pnr`` lays out
       ``rtl/adc_reduced.f``. Its arrays all stay under 4,096 bits, so
       no memory macro is placed, while the full design has 12
       (ingress) and 14 (egress). The full-size floorplan with macros
       has not been laid out.
   * - On this branch the gate-level smoke test fails, as the RTL one
       does at the reduced size.
     - The top-level testbench still checks the full-size
       initialization time (``INIT_DONE after 137 cycles``). With the
       testbench sized from the package (the branch of that work applied
       to a copy), ``make gate`` passed for both builds: the reset
       check and ``smoke`` with seeds 3 (ingress) and 4 (egress). The
       reset check passes here too.
   * - Gate-level runs are functional only.
     - They use the typical-corner cell models with ``-nospecify`` and
       no back-annotated delays, so timing rests on the layout's static
       timing alone. The smoke test starts the netlist's flops from
       random values (``-initreg``), as the RTL runs do. Only the reset
       check starts from X. It holds the data inputs at 0, every valid
       low and every downstream ready high.
   * - Parity errors in the context RAM and in the semaphore table have
       no top-level test.
     - Both are tested only in the unit testbenches (``tb_trk``,
       ``tb_sem``).
   * - Some top-level checks accept two outcomes.
     - The reference model accepts either error kind for a duplicate or
       unknown, a wrong-port or unknown, and a late or unknown
       completion, and compares only the completion and timeout error
       counters in random tests. A semaphore request within four cycles
       of its thread's state change may get either answer. Under a
       backlog of expired threads the watchdog model gives a window
       rather than an exact cycle.
   * - Planted fault m27 survives and is waived.
     - It changes the semaphore unit's unlink candidate mask so that a
       thread in the last unlink stage can be picked again. No unit or
       top-level test sees it, and no proof was made that the second
       unlink leaves every state unchanged. A directed test of unlinks
       in back-to-back cycles is the next step.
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
   * - A re-tagged successor never chains, and a chain stops while a
       re-tag into its domain is pending.
     - Such packets take the mask path, about two cycles more. Order is
       kept. The latency target is met with re-tags in the measured
       mix.
   * - ``adc_sem.sv`` holds about 790 lines of logic.
     - It is past the team's guide of 600 lines and should be split at
       its grant stages.
   * - The semaphore unit keeps 32 bits of sequence number for every
       pending request in flops.
     - About 8,000 flops that a RAM behind the wrapper could hold, read
       at the select stage.
   * - At the fast corner the layout's timer ignores one arc of the
       XOR2 and XNOR2 cells, with a warning for each in the log.
     - The FF library gives these cells an unconditioned A-to-Y arc
       that the SS library lacks. The conditioned A-to-Y arcs are still
       timed at both corners, so a path through such a cell is not
       lost, but its fast-corner delay comes from those arcs only.

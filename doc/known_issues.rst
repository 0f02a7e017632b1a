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
   * - The release engine's round-robin pick misses the clock in a
       synthesis of the tracker alone.
     - After the release and re-tag changes the tracker alone misses by
       135.6 ps at the slow corner, from the thread of the chain
       register through the busy mask, the pick and the selected entry
       into the shared-path register. The decoder of each candidate's
       thread feeds both the busy mask and the table lookups of that
       thread. The shared-path register already keeps a one-hot copy for
       the busy mask, and the chain, direct and commit registers need
       the same. The full design has not been synthesized again since.
       Successive syntheses of the tracker alone moved single path
       groups by up to 200 ps after small RTL changes elsewhere, so a
       gain on one path is judged over more than one run.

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
   * - Place and route, equivalence and a gate-level test are not run.
     - They belong to a release, which this is not.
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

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
       thread-table entries, missed by 174 ps, and the semaphore unit
       alone misses by 36 ps. The link now writes the thread table one
       cycle after its check. In the tracker-alone run its paths now
       have at least +241 ps, and the commit's paths into the head and
       turn flags, which its write also depends on, +229 ps. The worst
       slack of that run is -268 ps, from the release engine's direct
       candidates into its mask pick and shared-path registers. No path was fixed by
       relaxing the clock.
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
       +90.2 and +71.3. The full design has not been synthesized with
       these changes.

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
   * - Place and route, equivalence and a gate-level test are not run.
     - They belong to a release, which this is not.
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
   * - Throughput of the delayed link is measured with the dispatcher as
       it was before it.
     - The delayed link adds a cycle between the dispatcher's pick and
       the dispatch. A change of the dispatcher that adds another one
       needs ``tb_top throughput`` run again with both.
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

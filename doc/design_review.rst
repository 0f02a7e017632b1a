Design review
=============

The architecture was reviewed before design work started, by working
concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the latency and area
budgets. Each row gives a failing case that was shown, its severity, the
fix now in the design (or the reason for none), and the test or run that
covers it. Rows 1 to 10 come from the review of the first plan, rows
11 to 16 from the review of the semaphore, re-tag and release rules that
followed it, rows 17 to 24 from the review of the change that writes
the dispatch link into the thread table one cycle after its check, and
rows 25 to 36 from the review of the planned retry of a shared-path
candidate that loses the slot, rows 37 to 42 from the review of the
release engine change that sends a re-tag behind a pending re-tag into
its target to the inserter, keeps an expiry that loses its slot, and
gives the short queries of the chain and the pair a stamp compare, and
rows 43 to 47 from the review of the timing change that reads each
source's successor through one-hot copies and picks the commit's source
for each outcome of the record parity. The reviews of rows 25 to 42
were made on the plans, and the Fix column of their rows says what was
built. The review of rows 43 to 47 was made on the RTL, by comparing the
old and new logic cycle by cycle in simulation.

A test is named by its bench and its name: ``tb_trk retag`` is the
test ``retag`` of the tracker's unit testbench, which ``make test`` runs
together with the bench's other tests, and ``tb_top latency`` is a
top-level test. The Murphi models are run by ``make model``.

Critical means that a packet can be lost, duplicated or released out of
order, a lock can be held by two threads, or an ordered grant can
overtake an older thread of its domain. High means that a stated
target is missed or a thread can hang until its watchdog expires.
Medium means that a domain can be delayed well beyond its share without
breaking a rule. Low means that a rule was right but rested on an
argument that was not written down, and none means that the case was
worked through and nothing was found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two dispatches into domain D in consecutive cycles both read the
       old tail T, because the first one's table write lands after the
       second one's read. The second then finds T without the tail flag
       and flushes D, or overwrites T's next pointer and loses the
       first. The same happens when a buffered re-tag write drains after
       a younger dispatch write, and when the only entry of a domain is
       released in the cycle a new entry links behind it, which leaves
       the new entry without the head flag and hangs D.
     - critical
     - The tail read is forwarded from every dispatch and insertion in
       the pipeline for the same domain. A dispatch write cancels a
       buffered re-tag write to the same domain. The linking stage
       checks its tail against the threads released or moved since the
       read and makes the new entry the head if the tail has left.
     - ``tb_trk one_domain_256``, ``tb_trk link_release_race``,
       ``tb_top one_domain_256``, ``tb_top link_release_race``, tracker
       pipeline model
   * - 2
     - Two adjacent packets of domain A both re-tag to B. The second
       query is taken before the first insertion is written, so both
       link behind B's old tail and one is lost. A dispatch into B or a
       release of B's head during the query does the same.
     - critical
     - The re-tag inserter holds domain B from its query to its write.
       Dispatches into B, the release of B's head and other insertions
       into B wait, at most two cycles.
     - ``tb_trk retag``, ``tb_top retag_flow_busy``, tracker pipeline
       model
   * - 3
     - A timed-out head's drop waits behind a busy release engine or
       backpressure. Its late completion, or a register release,
       returns the thread to the pool, the thread is dispatched again,
       and its old domain loses its head and its drop record.
     - critical
     - A quarantined thread rejoins the pool only when its drop has been
       released and its late completion or register release has
       arrived.
     - ``tb_trk quarantine``, ``tb_top quar_late_backpressure``,
       ``tb_top quar_sw_release``
   * - 4
     - A completion handshake in cycle t and the watchdog reaching its
       limit in cycle t + 1, before the thread state is updated, give
       both an enqueue and a timeout drop, or lose the enqueue.
     - critical
     - The watchdog runs until the completion handshake, and expiry and
       completion meet in one state-update stage, where a completion
       whose handshake came in or before the expiry cycle wins.
     - ``tb_trk expire_vs_completion``, ``tb_top expire_vs_completion``
   * - 5
     - A pass event for thread X waits behind another walk step. X
       completes, is released and is dispatched again into another
       domain. The old event then moves the turn from the new X to the
       entry behind it, whose ordered grant overtakes X.
     - critical
     - Every turn event and walk step carries the thread's stamp and
       domain and is discarded when they no longer match.
     - ``tb_trk turn``, ``tb_sem ordered_turn``,
       ``tb_top sem_ordered_reuse``, message and tracker pipeline models
   * - 6
     - A slow thread expires and its semaphores are revoked. Its core
       then sends an ordered request, which is granted, and hangs, so
       the semaphore is never freed.
     - high
     - A request from a thread that is not running gets an error grant,
       and a release from such a thread is ignored. Both are logged.
     - ``tb_sem stale``, ``tb_sem end_cancel``, ``tb_top sem_after_expiry``
   * - 7
     - An expiry during a 120-packet chain in another domain waits for
       the chain. A shared prescaler tick expires several threads at
       once, each needing two release slots. Lowering the limit below a
       thread's elapsed time skips its expiry. Each misses the 16-cycle
       recovery target or hangs the domain.
     - high
     - An expiry preempts a chain. The expired head's drop and its
       finished successor are released in one slot. Each thread times
       from its own dispatch cycle, so at most one expires per cycle,
       and expiry is at or above the limit.
     - ``tb_trk expiry_latency``, ``tb_err limit_lowered``,
       ``tb_err back_to_back``, ``tb_top expiry_latency``,
       ``tb_top wdog_limit_lower``
   * - 8
     - With at most one release per cycle and a queued output stage, the
       successor's beat comes five cycles after its predecessor's
       completion, which misses the four-cycle target.
     - high
     - A release goes straight into the output register when the
       arbiter's queue is empty, so the predecessor's beat is in cycle 3
       and the successor's in cycle 4.
     - ``tb_trk latency``, ``tb_top latency``
   * - 9
     - A re-tag took one release slot without a record and another for
       its release, so records per cycle were at most 1 / (1 + f) for a
       re-tag share f (0.909 at 10%), and a re-tagged packet took about
       nine cycles.
     - high
     - A one-cycle query checks the candidate early. With no older
       packet of the target in flight the packet is released at once,
       and otherwise a re-tag inserter beside the release engine links
       it, so no slot is lost.
     - ``tb_top throughput_retag``, ``tb_top latency``
   * - 10
     - The compare port needs each thread's successor stamp. Taken
       through the next pointer it costs 256 multiplexers of 256 inputs
       and 18 bits, about 1.2 million cells.
     - high
     - Each thread stores its successor's stamp, written with every
       next pointer.
     - Cell count and timing of the compare port in ``make synth``
   * - 11
     - A thread takes ordered semaphore S1 and releases it, which passed
       its turn. The turn moves to a younger thread Y. The first thread
       then makes an ordered request for S2, which is served in request
       order, and Y is granted S2 first. The ordered grants of S2 no
       longer follow dispatch order.
     - critical
     - A thread passes only on a skip, a completion, an expiry or a
       revoke, not on a release. An ordered request from a thread that
       has passed gets ``GNT_ERR_REQUEST`` and changes no queue.
     - ``tb_sem request_errors``, ``tb_top sem_ordered_multi``
   * - 12
     - A thread sends a release of semaphore S and then its completion.
       The completion arrives first and releases S for it, the packet is
       released, and the thread is dispatched again and granted S for
       its new packet. The old release then arrives and frees S under
       the new packet, so two threads can own it. A request left over
       from a timed-out packet is granted to the new packet the same
       way.
     - critical
     - Requests, releases and skips carry the packet's sequence number
       and are checked against the thread's stamp. A mismatched request
       gets ``GNT_ERR_THREAD``, and a mismatched release or skip is
       ignored and logged.
     - ``tb_sem stale``, ``tb_top sem_protocol``
   * - 13
     - Packet X of domain A completes with a re-tag to B while an older
       packet of A is still running. A younger packet Z of B completes
       later and, being B's head, is released. X then moves into B and
       is released after Z, although X is older and its re-tag was known
       before Z completed.
     - critical
     - A packet that has completed with a re-tag to B and has not yet
       moved holds back every younger packet of B. The release engine's
       one-cycle query includes these pending re-tags.
     - ``tb_trk retag``, ``tb_top retag_hold``
   * - 14
     - Thread Y skips before it has its turn. The turn later reaches Y
       through the release of the head, a link or a re-tag insertion,
       which raise no pass event, so the turn stops at Y and the next
       thread's ordered request waits until a watchdog expires.
     - high
     - Whenever a release, link or insertion gives the turn to a thread
       that has already passed, a new turn event is raised for it.
     - ``tb_trk turn``, ``tb_top murphi_v4_turn_handover``, tracker pipeline model
   * - 15
     - A chain of 200 finished packets in one domain retires at one per
       cycle while releasable heads of other domains wait for all of it.
     - medium
     - A chain ends after 8 chained releases when another releasable
       head is waiting. Its next packet goes back to the mask.
     - ``tb_trk chain_limit``, ``tb_top chain_limit``
   * - 16
     - A thread with two pending requests is linked into two waiter
       queues through its one next pointer, which corrupts one queue.
       Cancelling a request on expiry also needs a walk of a singly
       linked queue.
     - critical
     - A thread has at most one pending request, and a second one gets
       ``GNT_ERR_REQUEST``. The waiter queues are doubly linked, so a
       cancelled request is removed in one step.
     - ``tb_sem request_errors``, ``tb_sem end_cancel``,
       ``tb_top sem_protocol``
   * - 17
     - A dispatch into a domain whose only entry is its tail and is
       released in the cycle before the check, in the check cycle (L1),
       in the write cycle (L2) or in the cycle after it.
     - none
     - No fault. A tail that left in L1 is unlinked in the table in L2,
       and one that leaves in L2 shows in the commit's unlink, so the
       new entry becomes the head. Released one cycle later, the new
       entry is already its successor and the commit moves the head.
     - ``tb_trk link_head_gone``, ``tb_trk link_release_race``,
       ``tb_top link_release_race``, tracker pipeline model
   * - 18
     - Back-to-back dispatches X, Y and Z into one domain whose old tail
       is released in X's write cycle. Y is checked while X is still in
       L2. If Y took its tail from a stale source, it would overwrite
       the old tail's successor and lose X.
     - none
     - No fault. The tail comes from the registered write port and the
       check takes the link in L2 as the linked tail. The assertion
       ``FlightNotTail`` now checks that a link checked while a link of
       its domain is in L2 always takes that link as its tail.
     - ``tb_trk link_head_gone``, ``tb_trk link_back_to_back``,
       ``tb_trk one_domain_256``, ``tb_top one_domain_256``
   * - 19
     - A re-tag into B is handed over in the cycle in which a link into
       B is checked, so the inserter's compare runs while the link is
       in L2. With B empty in the table the compare finds no head, and
       the insertion and the link both become heads of B.
     - critical
     - The compare port counts the link in L2 as the head of its domain
       when L2 makes it the head. With B not empty the predecessor
       found in the table is right, and the insertion reads its
       successor from the table after L2 has written it.
     - ``tb_trk link_retag`` (empty and non-empty B), tracker pipeline
       model
   * - 20
     - A flush of a domain starts while a link into it is in L2. The
       new entry is only safe if the flush's head search comes after
       the write, which rests on the flush's own timing.
     - medium
     - No fault now. The search runs in the cycle after the hold starts
       at the earliest, when L2 has written the entry, and the hold
       stops the next link. The assertion ``FlushFindAfterLink`` fails
       if a change of the flush ever searches a domain with a link in
       L2.
     - ``tb_trk link_flush``, ``tb_trk parity_head``
   * - 21
     - An expiry of the thread being linked, and an expiry of the tail
       that is applied, or whose drop is released, in the check or the
       write cycle of the link behind it.
     - none
     - No fault. The thread's state is free until L2, so an expiry in
       L1 or L2 is ignored, and only a stale one can arrive there. An
       expired tail stays linked until its drop is committed, which is
       the case of row 17.
     - ``tb_trk link_expiry``, ``tb_trk expiry_latency``
   * - 22
     - The write stage checks that the tail is still linked but not
       that it is still in the domain. A thread that left and was
       linked again elsewhere within one cycle would pass the check.
     - low
     - No fault. An insertion writes a thread two cycles after it left
       its list at the earliest, and a thread back in the pool needs a
       new dispatch. The argument is in the tracker chapter, and the
       assertion ``TailOtherDomain`` checks it.
     - ``tb_trk link_retag``, ``tb_trk retag``, ``tb_trk random``
   * - 23
     - The tail passes in the check or the write cycle of the link
       behind it, or its turn step runs while the link is in L2 and
       finds no successor yet.
     - medium
     - No fault. A change in L1 or L2 is stepped two cycles later at the
       earliest, when the table holds the new entry, and a step in L1
       or L2 belongs to a change that L1 saw and gave to the new entry.
       The tail keeps its own turn flag after it passed, as after every
       step, and the semaphore unit takes no ordered request from a
       thread that has passed. The top-level test drives an ordered
       request from the new thread in the cycle after its dispatch,
       with the head passing from ten cycles before to three after.
     - ``tb_trk link_turn``, ``tb_trk turn``, ``tb_top sem_turn_link``,
       tracker pipeline model
   * - 24
     - The dispatch is presented one cycle later, four cycles after the
       link handshake. With another cycle added in the dispatcher, its
       buffer of eight could run dry and dispatch fall below one per
       cycle.
     - high
     - An entry now stays five cycles in the buffer at one dispatch per
       cycle, within its eight entries. The throughput tests were run
       on this change with the dispatcher as it was, and must be run
       again with any change that lengthens the dispatcher.
     - ``tb_top throughput``, ``tb_top throughput_retag``
   * - 25
     - The retried thread H is taken by a flush while it waits for its
       retry pick. In cycle c, H loses the slot to the chain and enters
       the retry register. In c + 1 a flush of H's domain offers H, and
       the flush take goes ahead of the pick. In c + 2 an expiry is
       applied, so no pick is made. In c + 3 the flush commits H from
       the commit register, and a retry pick gated only by the table
       takes H again, because the table still shows H as a linked
       finished head until the end of the cycle. No leave check
       covers a new pick against the slot of its own cycle. The flush
       ends in c + 4 and releases its hold in c + 5, where H commits a
       second time from a freed thread.
     - low
     - The retry pick is gated by ``pick_request`` (releasable and not
       busy), so it cannot take a thread that a flush or another
       candidate holds. No assertion was added, because it would only
       restate that gate, and a second commit of H would show as a
       duplicate release in the scoreboards. The test of this row found
       a hang next to the case, now fixed in the RTL: a head that
       completed after its domain's flush had started sat in a direct
       register, where the flush would not take it. A direct candidate
       of the flushed domain now leaves its register.
     - ``tb_trk retry_flush``: a link into the domain of a finished head
       finds a corrupted domain entry while the mask is full, at eight
       offsets. It checks the releases against the scoreboard and that a
       flush step came while a retry waited, not that the flush took the
       waiting thread itself. The planned expiry in the cycle after is
       not part of it. The reduced ingress run of ``tb_trk all`` also
       meets a completion in the commit cycle of a revoke, which the
       completion wins (Revoke meets completion in the specification).
   * - 26
     - Two losses in a row. A retry cannot lose to another candidate,
       but it can fail for other reasons. A query hold parks it, and a
       parity error in its record flushes its domain. Both are covered,
       because the parked head leaves the mask until the re-tag goes
       away, and the flush releases H. The skid is not covered. The
       plan does not say whether a cycle with the skid full counts as a
       loss. If it does, the register rotates in a run of skid-full
       cycles. The candidate that loses in c is picked in c + 1 while
       the next one loses, so no thread loses its place. An expiry
       applied in c + 1 stops that pick, and the candidate that loses in
       c + 1 then finds the register still full. If a skid-full cycle is
       not a loss, every such cycle sends one candidate behind the
       pointer, which under multicast backpressure can repeat without a
       bound. The count of ``HeadProgress`` restarts after a
       ``rel_ready_i`` low cycle, so no assertion fires in either case.
     - low
     - Built as proposed. A cycle with the skid full counts as a loss,
       and a loss while the retry register is full is not kept, so that
       candidate waits in the mask. The tracker chapter (Progress bound)
       states both rules, and ``AheadLost`` allows a retry or a
       candidate behind it to lose only behind a full skid.
     - ``tb_trk retry_skid``: ``rel_ready_i`` low for two and for five
       cycles, eight times each, under a full mask, with the expiry of a
       running head presented in the fourth stretch. It checks every
       head against the bound plus the low cycles, and that a
       shared-path candidate met a full skid and that a retry was
       picked.
   * - 27
     - A finished head H that re-tags to B, where older packets of B
       are in flight, is picked in cycle p. In p + 1 a direct candidate
       of another domain hands its own re-tag to the inserter, so the
       inserter is busy in p + 2 and p + 3. In p + 2 H cannot commit.
       That is not a loss under the plan, so H is dropped with the
       pointer already past it and is picked again only after a full
       round, where the inserter can be busy again. The plan leaves
       this wait out in words ("its commit does not wait for the
       inserter"). ``HeadProgress`` does not, because ``held_back``
       ignores the thread's own re-tag. With 10% re-tags at full load a
       second round can take the wait past 2 x NUM_THREADS + 8 with the
       output ready and no re-tag into H's domains pending. Step 1 of the
       bound ("a direct candidate commits or leaves in its first
       cycle") does not hold for such a direct candidate either, which
       stays in its register.
     - high
     - Not built. A candidate that finds the inserter busy is not
       counted as a loss and goes back to the mask, and no source is
       kept off the inserter. The specification and the tracker chapter
       leave such heads out of the bound, and Known issues (Design
       weaknesses) lists the missing bound.
     - ``tb_trk retry_insert_busy``: eight heads re-tag into a domain
       whose older packet runs, beside a full mask. It checks that they
       wait behind that packet and follow it, that the other heads keep
       the bound, and that a re-tag head found the inserter busy. The
       re-tag heads themselves have no bound. ``tb_top
       throughput_retag`` runs with ``HeadProgress``, which still counts
       such heads.
   * - 28
     - The bound leaves out, for H alone, an older pending re-tag into
       its domain, a wait for the inserter, a flush and ``rel_ready_i``
       low. ``HeadProgress`` leaves out ``rel_ready_i`` low and every
       pending re-tag into H's effective domain, which covers the first
       two (the insertion hold ends in I1, when the packet stops being
       pending). It does not leave out a flush. A flush of any domain
       takes the shared path instead of the pick in up to one cycle of
       three, and a flush of H's re-tag target keeps H from committing
       until the flush ends, which takes three cycles or more per
       entry. Also, "expiry cycles not counted" needs a counter that
       pauses. The present form, a repetition of ``eligible``, restarts
       on every gap.
     - medium
     - ``HeadProgress`` pauses its count in every cycle with an applied
       expiry and in every cycle in which a flush holds a domain, and
       restarts after a ``rel_ready_i`` low cycle or a pending re-tag
       into H's effective domain. The tracker chapter lists the same
       exclusions beside the bound.
     - ``tb_trk retry_flush`` (flushes under a full mask), ``tb_trk
       random``, ``tb_top random``, ``tb_top parity_head``, ``tb_top
       parity_domain``
   * - 29
     - ``ExpiryProgress`` without its exemption for other domains'
       finished heads. Head E of domain A runs, its successor S is
       done, and ``expire_valid_i`` and E's completion handshake are
       both in cycle x. The assertion arms on S in x, because E is
       still running in the table. The completion wins, so no expiry is
       applied. E becomes done in x + 1 and is taken directly. In x + 2
       a retry, a shared-path candidate while the retry register is
       full, or the chain within its limit takes the slot, so E goes to
       the mask and waits up to 2 x NUM_THREADS + 8 cycles, and S with
       it. ``rel_ready_i`` is high and no re-tag is pending, so the
       assertion fires. For an applied expiry the plan's claim holds:
       the expiry enters the query stage in x + 2 (nothing waits there
       any more) and commits first in x + 3 with S.
     - medium
     - No design fault. ``ExpiryProgress`` now arms on the tracker's
       applied expiry, one cycle after ``expire_valid_i``, and keeps its
       deadline of 16 cycles from the expiry input, so an expiry that
       loses to a completion arms nothing.
     - ``tb_trk expire_vs_completion_busy``: a completion in the expiry
       cycle of a head with a finished successor while the mask is full,
       at four offsets. It checks that the completion wins and that the
       successor leaves within the head bound. Whether the old form of
       the property fired in this test was not checked. ``tb_trk
       expiry_latency`` runs with the new form armed.
   * - 30
     - A chain is not formed when its read collides with the shared
       path. Domain A has a run of finished packets, and one other head
       X (domain B, with a running successor) is on the same record
       port. In cycle t the chain commits a(i) while X, picked in
       t - 1, reads the RAM, so a(i+1) is not chained. In t + 1 X
       commits and a(i+1) is picked. In t + 2 the slot is empty,
       because nothing was picked in t. a(i+1) commits in t + 3. Each
       such collision costs one slot and two cycles of A. Under full
       load the slot is filled by other picks, but with a pick on the
       path in every cycle about half of A's chain steps break, and A's
       run leaves at about two packets per round instead of one per
       cycle, which the specification's Release engine section states.
       A direct candidate that loses adds its finished successors to
       the same case. No throughput run was made on the plan.
     - medium
     - Not built. The chain still gives way to every shared-path read on
       its record port. Known issues (Design weaknesses) lists the cost,
       which ``tb_trk chain_collide`` measures.
     - ``tb_top throughput`` and ``tb_top throughput_retag`` (figures
       against 0.95), ``tb_trk chain_collide``: four runs of finished
       packets in one domain (40 at full size) with lone heads of other
       domains finishing during each run, all on record port 0. It
       checks that a chain read gave way and that the slots left empty
       while a finished head waits stay within 5% of those cycles.
   * - 31
     - A direct candidate that could commit but loses goes to the mask,
       and its finished successor waits for it. Heads of A and B finish
       on both ports in cycle 0. Direct 0 commits in 2, direct 1 loses
       and is picked in 3, commits in 5, and its beat is in cycle 6
       instead of 4. Its successor follows it.
     - none
     - No change was needed. The latency target is measured with the
       engine otherwise idle, and within one domain a direct candidate
       meets no other candidate. The extra cycles under load are stated
       in the tracker chapter (Progress bound).
     - ``tb_top latency``, ``tb_trk latency``
   * - 32
     - An expiry meets the retry. The retried thread is done or
       quarantined, so it cannot expire itself. An expiry of another
       head applied in c, the loss cycle, stops the pick of c, and the
       expired head commits first in c + 2. An expiry applied in c + 1
       delays the retry pick to c + 2 and keeps the register full, so
       the candidates in the shared path still win. An expiry of H's
       running successor stops one pick without an expiry take. If H's
       retry commits in the cycle the successor's expiry is applied, the
       successor becomes head through the slot and takes the expiry
       path, and the chain does not read it, because it is still
       running in the flops.
     - none
     - No change was needed. The pick is made only in a cycle without an
       applied expiry, and the retry register is kept over that cycle
       (``retry_hold``), so each applied expiry costs one pick cycle,
       which the bound adds.
     - ``tb_trk expiry_latency``, ``tb_trk retry_expiry``: eight
       expiries of heads with finished successors, one per cycle, while
       a full mask keeps retries waiting, at four offsets. It checks
       each successor within 15 cycles of its expiry input, the other
       heads against the bound, and that an expiry was applied while a
       retry waited. Expiries of the retried thread's own successor are
       not aimed at.
   * - 33
     - The retried thread is the tail, and a link behind it is in L2
       while it is in the query stage or commits. Its successor copy
       misses the new entry for one cycle, which is the case the Commit
       section already covers (the entry is running and cannot chain),
       and a commit in L2 shows in the unlink, so the new entry becomes
       the head. A pair unlinks only the successor of an expired head,
       which is never a head, while a retried thread always is.
     - none
     - No change was needed. A retried commit is an ordinary shared-path
       commit for the link and the pair.
     - ``tb_trk link_release_race``, ``tb_trk link_head_gone``
   * - 34
     - An insertion is written into the retried thread's domain B. I1 in
       the retry pick cycle drops the pick through the written-domain
       check, I1 in the query stage drops it through the leave check,
       and the hold refuses it at commit. When the packet lands ahead of
       H, H is no longer the head and its retry is cleared at the pick.
       When it lands behind H, H only loses its place. The inserted
       packet was pending until I1, so ``HeadProgress`` restarts there.
     - none
     - Built as proposed. The retry pick goes through the same
       written-domain check as a normal pick, and the leave check and
       the hold apply to it in the query and commit stages as to any
       shared-path candidate.
     - ``tb_trk retag``, ``tb_trk retry_insert``: younger packets re-tag
       into the domains of competing heads while a run of expiries keeps
       retries waiting, in 16 rounds. It checks the order, the other
       heads' bound and, at full size only, that an insertion met a
       retry. One to three such insertions a run were reached, all
       behind the retried head, and none with egress seed 5 (Known
       issues).
   * - 35
     - The steps of the bound were checked. A normal pick moves the
       pointer past its thread, so a thread that requests without a
       break sees at most NUM_THREADS - 1 normal picks before its own. A
       retry has nothing ahead of it at commit but the full skid,
       because an expiry uses the same register. With the skid empty,
       only one candidate can lose per cycle, and none while the
       register is full. With H in
       the mask in m, the pick comes by m + 2 x NUM_THREADS and the
       commit by m + 2 x NUM_THREADS + 5, which leaves one cycle spare.
       Three facts are missing in the text. An expiry or a flush take
       can hold the register full for several cycles. A retry that is
       cleared costs its pick cycle, not a normal pick. A pick that an
       insertion drops still moves the pointer, but only for a thread
       of the written domain.
     - low
     - No fault. The three facts were added to the proof in the tracker
       chapter (Progress bound).
     - ``tb_trk random``, ``tb_top random`` with ``HeadProgress``
   * - 36
     - The checks that would see a breach of the bound do not reach it.
       The formal progress task runs the tracker at 16 threads to depth
       18, and the bound there is 40 cycles, so it cannot fail. The
       pipeline model checks only that a draining tracker makes some
       progress every 16 cycles, which a starved head among busy others
       passes.
     - low
     - Partly done. The pipeline model has the retry register and the
       new commit order, but its progress check is still the drain
       check, with no wait count for each head. The formal task
       ``trk progress_domains`` now checks the stated bound at its own
       size (16 cycles with 4 threads in use, four domains) to depth 30,
       where a planted fault that disables the mask path breaks it in
       step 29. At full size the bound rests on simulation with
       ``HeadProgress``.
     - ``make formal`` (tasks ``trk progress`` and ``trk
       progress_domains``), ``HeadProgress`` in every simulation, and
       the pipeline model run by hand to its end without an error
       (Known issues)
   * - 37
     - A kept expiry could be paired with a successor that an insertion
       has replaced. Domain 130 holds the running head E (stamp 100) and
       its finished successor S (stamp 300). Packet X (stamp 200)
       completes in x - 3 with a re-tag into 130, is handed to the
       inserter in x - 1 and linked between E and S in x + 1, the cycle
       in which E's expiry is lost to the written insertion and kept. A
       keep that held the whole candidate and its successor copy would
       pair E with S at the retake, so S would leave ahead of the older
       X and X would stay linked behind a head that has gone.
     - critical
     - The keep holds only the one-hot thread and the domain. A retake
       is loaded through the pick's select, as a retry is, the pair is
       searched from the table in the query stage, and the pair stamp
       of a retaken expiry is read through the keep's one-hot copy.
       ``RetakePairCurrent`` and ``PairStamp`` check the successor and
       its stamp at every retake. With the stamped short query a
       refused pair also left the shared path's successor copy with a
       stamp that did not belong to it, and the chain then released the
       successor ahead of an older pending re-tag. The commit register
       now marks a refused pair, and no chain is looked up behind it
       (``ChainAfterRefusedPair``, ``ChainSuccessorStamp``).
     - ``tb_trk expiry_keep_between`` (all four builds, losses in the
       pick, the query stage and the commit), the assertions named, the
       pipeline model (kept expiry, refused pair)
   * - 38
     - Younger re-tags into the expired head's domain, handed to the
       inserter every three cycles from x - 1, each refuse the kept
       expiry at its retake, so S leaves in x + 19, and a continuing
       stream holds E and S back without limit.
     - high
     - A hand-over to the inserter into the domain of an expiry that is
       between its pick and its commit, or kept, is refused. The compare
       uses a copy of the query stage's domain kept in the pick and the
       two keep entries, all from flops (``InsertIntoExpiry``,
       ``InsertBesideExpiry``). A refused direct candidate keeps its
       register and a refused shared-path candidate returns to the mask.
     - ``tb_trk expiry_insert_stream`` (all four builds),
       ``tb_top expiry_retag_race``
   * - 39
     - A kept expiry waited behind every newly applied expiry, so in a
       run of 14 back-to-back expiries it committed in x + 18, and a
       second loss could go to the mask with the skid empty.
     - high
     - The keep has two entries, served oldest first and ahead of newly
       applied expiries (``KeepInOrder``). A kept expiry is never passed
       by a later one.
     - ``tb_trk expiry_keep_run`` (all four builds). Once the keep is
       active, a hold at the commit becomes a loss in the query stage,
       so the test checks that each marked expiry meets the insertion in
       some stage.
   * - 40
     - The stamped short query still counted the predecessor's own
       re-tag in its commit cycle. H and S in domain D, S finished, H
       completes in c with a re-tag to D (or H and S both re-tag into one
       empty domain, or two re-tagged successors follow one head). H is
       released at once in c + 2, but the lookup in c + 2 sees H pending
       into S's domain, so S goes through the mask and its beat comes in
       c + 6 against the target of c + 5.
     - high
     - Each source's short query leaves out its own candidate when that
       candidate is released at once: always for the chain, and for a
       direct or shared-path candidate that re-tags with neither query
       bit set. A candidate handed to the inserter still counts as
       pending (``ChainSkipReleased``).
     - ``tb_trk latency`` (three variants for these cases),
       ``tb_top retag_chain_latency``, ``tb_top retag_successor_latency``
   * - 41
     - The per-source short queries waited for a 256-way read of the
       successor's re-tag target before their compares, on the group of
       the chain valid, and the plan gave no figures.
     - low
     - Every candidate register keeps its successor's stamp and re-tag
       target beside the successor's thread, with a forward from the
       completion stage, and each source has its own query copy, so the
       predicted commit only selects a result bit. The figures are in
       the README (``make synth``) and the Timing edge rows of the known
       issues. The copies cost about 90,000 cells at full size.
     - ``make synth``, ``tb_trk chain_retag``,
       ``tb_trk expiry_younger_retag``
   * - 42
     - Keep cycles cost mask picks but were not counted in the progress
       bound, and ``HeadProgress`` did not pause in them.
     - low
     - Every cycle with a kept expiry is counted like an expiry cycle in
       the bound of the specification (Release engine) and the tracker
       chapter (Progress bound), and ``HeadProgress`` pauses in it.
     - ``make formal`` (tasks ``trk progress`` and
       ``trk progress_domains``), ``HeadProgress`` in every simulation
   * - 43
     - In a cycle without a commit the first release (``rel_o[0]``) is
       now all zeros, where it carried the lower record port's read data,
       so the skid's first register and the enqueue stage's data
       registers load other values while nothing is valid.
     - low
     - Kept, because no valid transfer changes and stale record data no
       longer reaches the bus. The tracker chapter states it.
     - Port digest of every top-level test, which takes data only while
       it is valid
   * - 44
     - The chain's successor assertions compared the new one-hot read
       with its own result, so a wrong index in one source's read would
       be caught only by its effects.
     - low
     - ``ChainReadBinary`` checks the chain register's whole next state
       against a binary read of the thread table in every cycle.
     - Every ``tb_trk`` test and every top-level test
   * - 45
     - Only the commit's source was checked against the plain priority,
       not the prebuilt release or the inserter flag.
     - low
     - The slot choice checks every select copy against the plain
       priority, and the picked offer against the release on the port.
       The release is not yet checked against the form built from the
       winner alone.
     - Every ``tb_trk`` test and every top-level test
   * - 46
     - ``adc_trk_commit.sv`` passed the 600 lines of logic at which a
       module is split.
     - low
     - The choice of the slot moved into ``adc_trk_slot``.
     - ``make lines``
   * - 47
     - The order of the sources (shared path, chain, direct 0, direct 1,
       none) is written out separately in three modules, so a reorder in
       one of them would pass lint.
     - low
     - None yet. Named constants in the tracker package would tie them.
     - The assertions of the slot choice and of the chain's expected
       source

Semaphore unit
==============

The semaphore unit (``adc_sem``) runs 64 semaphores that threads use to
lock shared tables. Each semaphore has at most one owner and a queue of
waiting threads, and the queue is granted in order whenever the
semaphore is free. A request is either unordered, which joins the queue
when it arrives, or ordered, which joins only once the thread has its
ordered turn in its domain. Because every older thread of the domain has
passed its turn by then, an ordered grant never overtakes an older
thread of the same domain.

The queues are doubly linked lists through two pointers per thread, so a
thread can be taken out of the middle of a queue in one step when it
ends. A thread has at most one pending request, so one list node per
thread is enough. The unit issues at most one grant per cycle
for all 64 semaphores together.

The rules at the ports are summarized in the specification, section
Ordered semaphores. This chapter gives the structure, the cycle of each
decision and the cases in which operations meet.

Structure
---------

The unit is split at its stages. ``adc_sem`` owns the request check
and connects the stages, ``adc_sem_state`` keeps the
per-thread state that every stage reads, and the other modules each take
one job.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``adc_sem``
     - Input registers and the request check.
   * - ``adc_sem_lookup``
     - Running, turn and passed flags and stamp of the thread named on
       each message port, read through its one-hot select.
   * - ``adc_sem_release``
     - Release and skip check.
   * - ``adc_sem_state``
     - Per-thread pending state, its next-state logic and the overlay of
       the last request and join outcomes.
   * - ``adc_sem_join``
     - Join of waiting requests and the append register shared with
       the request path.
   * - ``adc_sem_table``
     - Semaphore table and the waiter lists, with one pop, one unlink
       and one append per cycle.
   * - ``adc_sem_grant``
     - Grant select and perform, error grant buffer, sequence RAM and
       output buffer.
   * - ``adc_sem_unlink``
     - Pick and unlink of cancelled nodes.
   * - ``adc_sem_log``
     - Frees by releases and ends, parity resets, revoke and parity log
       entries, error events and the automatic release count.
   * - ``adc_sem_pick``
     - Round-robin picker that gives the index of its pick, used for
       joins, unlinks, owed grants and semaphores.
   * - ``adc_sem_pkg``
     - Internal types.

The pickers choose exactly as the shared round-robin arbiter does, the
first candidate at or after the position behind the last pick. Rather
than a one-hot grant that is then encoded, they find the lowest
candidate with a binary tree that carries the index up from the leaves,
so a 256-way pick takes eight levels of two-way choices. A picker can
carry a word of each candidate up the same tree, so that the word of its
pick comes out with the index instead of through a read behind it. The
grant select carries the head of each queue up the semaphore picker in
this way, so the head of the chosen queue needs no 64-way read of the
table.

Whether a pick is taken is decided late in its cycle (by the grant
select, or by a join keeping its append slot), too late to steer 256
position flops and 256 candidate flops. A picker therefore moves its
position in the cycle after the pick, from a flag flop of its own, and
in that cycle it keeps the taken pick out of its own requests. Both need
the pick as a mask rather than as an index. Beside the tree, a prefix OR
over the same requests marks every position at or above the pick, and
this mask is registered with the pick. In the next cycle the positions
above the pick are the mask shifted up by one, and the pick itself is
the mask without them, so neither waits for a compare or a decode of
the index. The user still registers the index, which is only checked
against the mask. The picks are the same as if the position had moved at
once. For example, a pick of thread 5 registers a mask with bits 5 to
255 set, and if it is taken the next cycle searches from thread 6 and
leaves thread 5 out.

The join picker goes further. Its flag still had to reach all 256
positions and candidates through a buffer tree, which made it the worst
path of the unit in the full design. The picker therefore builds two
picks side by side from registered inputs, one for a taken and one for a
kept previous pick. The flag only chooses between the two results at the
output, at the cost of a second pair of trees. The join needs the
semaphore of its pick as well. Carried up the tree, it made the longest
path of the pick, so it is read in the next cycle instead, from the
per-thread ``pend_sem`` through the one-hot copy of the pick that the
picker forms from its registered mask. A ready request keeps its
semaphore until it joins or is cancelled, and a cancelled thread cannot
be ready again one cycle later, so this read finds the semaphore that the
thread had at the pick.

The semaphore picker also builds a taken and a kept pick side by side,
but it uses no trees, because its pick is followed by the grant head's
one-hot halves and has the least time of the three. Each of its two
picks searches a doubled vector, with the candidates above the position
in the low half and all candidates in the high half, so the first set
bit of the vector is the pick. That bit is found with a prefix OR of
seven stages at full size, each kept as a net of its own, because synthesis
otherwise turned the prefix into long OR chains. The taken flag chooses
the one-hot pick, and the index and the word of the pick are read
through it by AND-OR. The word of a semaphore is its queue head together
with the two one-hot halves of the head's number, decoded from the table
ahead of the pick, so the halves come out of the picker ready to be
registered. With no candidate, the picker gives the last index and the
word of the last semaphore, as a tree does, so the select registers take the same
values in an idle cycle. In simulation the assertion ``PrefixPickSame``
compares every pick with the tree form.

State
-----

Semaphore table
~~~~~~~~~~~~~~~

The table has 64 entries in flops, one per semaphore, each with one
even-parity bit over the whole entry. Every entry is checked in every
cycle, which covers every use of it.

.. list-table:: Semaphore table entry (27 bits)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``owned``
     - 1
     - The semaphore is held.
   * - ``owner``
     - 8
     - Thread that holds it, valid with ``owned``.
   * - ``waiting``
     - 1
     - The queue is not empty.
   * - ``head``
     - 8
     - First thread in the queue, valid with ``waiting``.
   * - ``tail``
     - 8
     - Last thread in the queue, valid with ``waiting``.
   * - ``parity``
     - 1
     - XOR of the other 26 bits.

An idle semaphore is all zeros, which is also its reset value. The head
and tail fields are written as zero whenever a queue becomes empty, so an
idle entry never holds stale pointers.

Per-thread state
~~~~~~~~~~~~~~~~

Each of the 256 threads has a pending-request slot and a list node, all
in flops. The slot is read through an overlay, described under Requests.

.. list-table:: Per-thread state
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``pend``
     - 3
     - State of the pending request, below.
   * - ``pend_sem``
     - 6
     - Semaphore of the pending request.
   * - ``pend_parity``
     - 1
     - An owed error grant is ``GNT_ERR_PARITY`` rather than
       ``GNT_ERR_REQUEST``.
   * - ``skipped``
     - 1
     - The thread has skipped. Cleared when the thread ends.
   * - ``held``
     - 20
     - Error grants held for second requests of the semaphore of the
       pending request. Kept when the thread ends.
   * - ``held`` flags
     - 4
     - The count is nonzero, full, exactly one, or one below full.
   * - ``linked``
     - 1
     - The list node is in a queue.
   * - ``link_sem``
     - 6
     - The semaphore whose queue holds the node.
   * - ``next``, ``prev``
     - 8, 8
     - List pointers. ``next`` of a tail and ``prev`` of a head are not
       used.

.. list-table:: Pending-request states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``NONE``
     - No pending request.
   * - ``WAIT``
     - An ordered request waits for its turn.
   * - ``READY``
     - The request may join its queue and waits for a join slot. An
       ordered request gets here when its turn arrives. Any request gets
       here when the thread's node is still linked from a cancelled
       request of an earlier packet.
   * - ``QUEUED``
     - The node is in the queue of ``pend_sem``.
   * - ``OWED``
     - An error grant is owed for the request (a skip cancelled it or a
       parity error reset its semaphore).

Sequence RAM
~~~~~~~~~~~~

The sequence number of each thread's pending request is kept in a RAM
of 256 words of 32 bits behind the RAM wrapper, with one parity bit per
word. It is written when a request is accepted and read when its grant
or owed error grant is performed (see Grants). A thread's word is only
written while the thread has no pending request, so a read never meets
a write of the same word. Kept in flops, these numbers cost 8,192
flops. The RAM takes two macros.

A node that is linked while its thread's slot is not ``QUEUED`` belongs
to a cancelled request. It no longer takes part in granting and is
removed by the unlink step below, or dropped when it reaches the head of
a free semaphore, whichever comes first.

Normal operation
----------------

Requests
~~~~~~~~

A request taken in cycle *c* has its thread's ``thr_running_i``,
``thr_stamp_i``, ``thr_turn_i`` and ``thr_passed_i`` sampled in cycle
*c*, so that no check path starts at an input port. It is checked in
cycle *c* + 1 against that sample and against the unit's own state. An
end of the thread applied in cycle *c* + 1 counts as the thread not
running.

The thread and the semaphore of a request are also registered one-hot
at the handshake, and so is the thread of a release or skip. Each thread
then checks a request against its own state (its pending slot, its
``skipped`` flag, its end and a skip of its own in the same cycle), and
only two signals are shared by all threads, whether the semaphore fails
parity and whether the thread owns it. Both start at the table and
come late in the cycle, after the entry's parity tree and a 64-way OR.

We therefore never write the outcome of a request or a join into the
256 thread slots in its own cycle. Which thread takes it is decided from
early terms only (the thread's own state, its one-hot select, its end,
cancel and parity events) and registered as a one-hot mask, one for the
request and one for the join. The outcome itself goes to a 3-bit overlay
state, plus a parity-fail flag for the join. In the next cycle every
reader of the slot (the ready, queued, owed and pending masks, the
checks of the next request, the grant stages and the next-state logic
itself) sees the overlay state for the thread in the mask and its own
register for every other thread. The next-state logic starts from this
view, so the overlay is folded into the slot in that cycle, and an end,
grant or cancel of that cycle applies on top of it exactly as if the
slot had been written a cycle earlier. The late signals thus drive
a few flops instead of 256 slots. The join's overlay state is a single
register that drives the multiplexer of every thread. The request's
overlay state is read by more logic, and it reached the table's entries
through the unlink's check of its thread, so it has one copy for each
group of 16 threads. The copies are kept apart by synthesis and all load
one kept next-state net, because without that net synthesis gives each
copy its own copy of the table's parity trees and owner compares in
front of it. An assertion keeps every copy equal to the original. A
simulation-only reference copy of the slots, written with the outcomes
in their own cycle, is checked against the overlaid view in every
cycle.

For example, a request of thread 7 checked in cycle *c* that finds its
semaphore free and may join sets bit 7 of the request mask and the
overlay state ``QUEUED``, while slot 7 keeps ``NONE``. In cycle *c* + 1
thread 7 reads as ``QUEUED``, and slot 7 takes ``QUEUED``, or ``NONE`` if
the thread ends in that cycle. A join of thread 9 in cycle *c* becomes
owed if its queue fails parity, stays ready if the join lost the append
slot, and is queued otherwise. The owner compares of a request
and of a release use two copies of the port's thread register, one for
each half of the semaphores, which synthesis keeps apart from the
original and an assertion keeps equal to it.

If the request is accepted, the thread's slot records the semaphore, its
sequence number is written to the sequence RAM, and one
of three things happens in cycle *c* + 1:

* An unordered request, or an ordered request whose thread has its turn,
  goes to ``QUEUED`` and is appended to the semaphore's queue in cycle
  *c* + 2.
* An ordered request whose thread does not have its turn goes to
  ``WAIT``.
* A request that may join but whose thread's node is still linked goes
  to ``READY``.

A thread in ``WAIT`` moves to ``READY`` in the cycle after it is seen
with ``thr_turn_i`` high. The ``READY`` threads are registered as
candidates, one of them is picked per cycle, round-robin over threads,
and it goes to ``QUEUED`` in the next cycle and is appended in the one
after, so a turn seen in cycle *x* leads to an append in cycle *x* + 4
at the earliest. The owed-grant and unlink
pickers below work the same way on registered candidates, because a
256-way pick does not fit in a cycle together with the logic in front
of it. Every pick is checked again when it is used. The request
path and the join step share one append per cycle. The request path
goes first, and when a join had to wait the request channel is held not
ready for one cycle so that the join gets its slot. A join that waits
keeps its pick. Both the new pick and the join as it was are registered,
and a registered flag chooses between them in the next cycle, because
the request check decides too late to steer the join's 256 one-hot
thread flops. The append itself is
registered, so that the table is written from registered operands. An
end of the thread in the append cycle stops the append, and a parity
failure of the queue in that cycle turns it into ``GNT_ERR_PARITY``.
The table applies the parity check of the append to the entry from the
entry's own flag, so only the node writes wait for the OR over the
flags.

Appending thread *a* to semaphore *s* writes ``prev[a] = tail``,
``next[tail] = a`` and ``tail = a``, or sets head and tail to *a* when
the queue is empty.

Grants
~~~~~~

A semaphore is a grant candidate when it is not owned, its queue is not
empty, its entry passed parity in the previous cycle, no revoke of it
waits to be logged, and it was not selected in the previous cycle. The
parity result of the previous cycle keeps the parity trees of the table
off the semaphore pick. Without a parity error it equals the check of
the current cycle, because an entry is only written while it passes or
when it is reset, and always with good parity (see Parity). A grant is selected in
one cycle and performed in the next. In each cycle one grant is selected
from three sources, in round-robin order among those that have one:

* The semaphore candidates, round-robin over the 64 semaphores.
* The error grants of rejected requests, oldest first among those that
  may leave, from a four-entry buffer.
* Owed error grants and held error grants, round-robin over threads.

Grants to one thread leave in the order of the thread's requests, with
one exception: the error grant of a request for another semaphore can
leave ahead of a request that still waits in a queue or for its turn.
A second request for the semaphore of a pending request is where this
matters, because its error grant carries the same semaphore and
sequence number as the grant of the first. Such an error grant is held
while the first request is pending, that is, until its grant or error
grant has been performed or its thread has ended. It needs no word of
its own, because the thread's ``pend_sem`` and its word in the sequence
RAM describe it, so the check only adds one to the thread's ``held``
count. Once the thread has no pending request, the thread is a
candidate of the owed-grant picker for as long as ``held`` is not zero,
and each grant performed from the count is a ``GNT_ERR_REQUEST`` with
the number read from the RAM (``GNT_ERR_PARITY`` if the read fails
parity) and takes one off the count. A thread that is owed an error
grant gets it first, because it still has a pending request until then.
The held grants therefore leave after the answer to the first request,
two cycles after its perform at the earliest. Note that the grant
echoes the number stored for the first request, which differs from the
second request's own only if their high bits differ.

A thread with held error grants takes no new request until they have
been performed, because the new request would overwrite ``pend_sem``
and the thread's word in the RAM. Such a request stays in the check
register and is checked again in the next cycle (see Backpressure and
progress). Its grants, error grants included, therefore leave after
the held ones.

The count has 20 bits, as many as ``WDOG_LIMIT``. While the watchdog
runs, a thread expires at most a few hundred cycles after 2^20 cycles
from its dispatch (the specification, section Watchdog). Its count grows
at most every second cycle, because the check of a request from a
thread with held grants closes the request channel for that cycle, so
the count reaches about half of its range at most and never fills. Only one
thread adds to the counts and one takes from them in a cycle, so the
unit forms the incremented and decremented counts once, reading the
count of the request's thread and of the owed grant's thread through
their one-hot selects. Both new counts are registered and written in the
next cycle, because as selects of every bit of every count they did not
fit behind the request check and the owed grant's read. The take
registers the count as read and decrements it at the write. An add of the
same thread in that next cycle uses the registered count in place of the
stored one. We form the new count from both side by side and choose with
a compare of the registered threads, so the choice comes early. A take
needs no such bypass, because the owed-grant picker keeps its last taken
thread out of the next pick. An add and a take never meet on one thread, and neither meets a
write of the other still in flight, because a count grows only while
its thread has a pending request and shrinks only while it has none.

The nonzero and full flags of each count are flops of their own that
follow the add and the take in their own cycle, because the request
check and the request channel's ready read them. Each thread also keeps
a flag for a count of one and a flag for a count one below full, so the
take that empties the count and the add that fills it are seen without
a read of the count. A simulation-only reference count per thread,
without a width limit, is checked against the count and all four flags
in every cycle.

With the watchdog off (``WDOG_LIMIT`` 0) a thread can fill its count
with 1,048,575 held grants. A further second request for the semaphore
is then marked and goes into the error grant buffer, where its entry is
held in the same way. The hold of each entry is registered from the
pending state of its own thread, so a marked entry can leave two cycles
after the first request is answered at the earliest. Once the hold is
released it is not set again.

The buffer keeps its entries in age order and closes up behind an
entry that leaves. The first free entry takes the word of the request
being checked in every cycle, and only its valid bit follows the push,
which comes late behind the table checks. The select takes the oldest
entry that is not held, so a held entry never delays the error grant of
another thread. Error grants of a thread for other semaphores may leave
ahead of its held error grants, whether these are counted or stored. No error grant is
selected while another one is being performed, so the buffer issues at
most one every two cycles.

The grants of a later request must not overtake the error grants of
earlier requests of the same thread either. When a request is accepted,
every entry of its thread still in the buffer is flagged. The perform
stage gives up the slot of a ``GNT_OK`` or owed error grant whose
thread has a flagged entry, and the semaphore or owed grant is selected
again later. A flagged entry is never held, because its thread had no
pending request when the new one was accepted, so it leaves on its own.
For a ``GNT_OK`` the check reads the registered one-hot halves of the
head, one bit of each per entry, so it adds no compare of the binary
head ahead of the pop. It reads them from copies kept for it alone, and
selects the bits by copies of each entry's thread, because the halves
also drive the 256-way select of the head and the thread drives the
read of the pending state. Synthesis keeps the copies apart
(``dont_touch``), and assertions check that they equal the originals.

For example, a thread sends two unordered requests for a free
semaphore back to back. The first is checked in cycle *c* and appended
in *c* + 1, so the semaphore becomes a candidate in *c* + 2. The second
is rejected in *c* + 1, and without the mark its error grant could be
selected in *c* + 2 as well and leave first. With the mark it leaves
after the ``GNT_OK`` of the first.

In a second example, thread 3 holds semaphore 1. Thread 5 requests
semaphore 1 twice, and its second error grant is counted. Thread 8 then
requests semaphore 2 and, in the next cycle, semaphore 3. The error
grant of the request for semaphore 3 is not held and leaves at once. Had thread 8 received ``GNT_OK``
for semaphore 2, released it and requested semaphore 3 again while that
error grant still waited, the new ``GNT_OK`` would wait at the perform
stage until the error grant had left.

For a semaphore, the perform stage pops the head *h* (``head = next[h]``,
or an empty queue if *h* was the tail), where *h* was read at the
selection. If *h* is live, it becomes the
owner and its grant is issued with status ``GNT_OK``. If *h* belongs to
a cancelled request, or its thread ends in that cycle, it is only
dropped and the semaphore stays free for a later selection. If an
unlink removed *h* since the selection, or the entry now fails parity,
the slot is given up. An owed grant whose thread ends before it
is performed is dropped the same way.

The select also registers the semaphore one-hot, and the perform stage
checks the entry through that copy. The table takes the same copy for
the pop, so no semaphore decode lies between the select registers and
the entry writes.

The perform stage never compares *h* with the table. Instead the table
keeps a moved flag per entry, set for one cycle after a cycle in which
it rewrote the entry's head (a pop, an unlink at the head, an append to
an empty queue or the reset after a parity failure). A selected entry
that is still waiting and has the flag clear has the head read at the
selection, so *h* is the tail exactly when the entry's own head and
tail are equal. The assertion ``HeadMovedExact`` checks this against
the compare it replaces. The select also registers *h* as two one-hot
halves of its number (16 bits each at full size), which the semaphore
picker gives with the head, and their AND gives
a one-hot select of *h* over the threads. The perform stage reads
``next[h]`` and whether *h* is still queued and not ending through that
select, and the table clears the node's linked flag with it, so the
binary head register only feeds the owner write, the sequence RAM and
the output buffer. With the binary head behind every check, synthesis
had built nets of fan-out 140 in front of a 256-way read.

Issued grants go into a four-entry output buffer. A grant is selected
only while the buffer holds two entries or fewer, so the perform stage
always finds room whatever ``sem_gnt_ready_i`` does. A grant selected in
cycle *g* is performed in *g* + 1 and visible on ``sem_gnt_valid_o``
from cycle *g* + 2 at the earliest. A grant on the port is held until
``sem_gnt_ready_i`` takes it. The buffer writes the perform stage's word
into the free place at its write pointer in every cycle in which it is
not full, and the push, which comes late behind the pop check, only
moves the pointer and the count. While the buffer is empty its head
therefore changes with ``sem_gnt_valid_o`` low, which the port allows.

The grant carries the sequence number of its request. An error grant of
a rejected request keeps it in the error grant buffer. For a grant from
a queue or an owed grant, the perform stage reads it from the sequence
RAM, addressed by the head or owed thread registered at the selection.
The number arrives one cycle after the grant entered the output buffer
and goes into a second four-entry buffer beside it. A grant that reaches
the head of the output buffer in that cycle takes its number straight
from the RAM, so a grant performed in *g* + 1 is still on the port from
*g* + 2.

Releases
~~~~~~~~

A release taken in cycle *c* is checked in cycle *c* + 1. If the thread
is running with a matching stamp and owns the semaphore, the semaphore
is freed at the end of that cycle and can be selected for a grant in
cycle *c* + 2. Releasing a semaphore never passes the turn, whether it
was granted in ordered or unordered mode.

The thread state of a request or release (running flag, stamp, turn
and passed flags) is read in the handshake cycle through a one-hot
decode of the message's thread, so the weak driver of the input port
only drives the decoder. The semaphore is
registered one-hot beside its number, and the owner and parity checks
of cycle *c* + 1 are made on every entry ahead of the one-hot select,
as for requests. The semaphore freed by a release is formed on every
entry from the same owner compare, and the entry leaves itself out when
it fails parity, so no OR over the entries lies ahead of the entry
writes.

Skips
~~~~~

A skip taken in cycle *c* from a running thread with a matching stamp
that has not passed yet (neither ``thr_passed_i`` in cycle *c* nor the
thread's ``skipped`` flag) is reported to the tracker on ``pass_valid_o``
in cycle *c* + 2, and the thread's ``skipped`` flag is set at the end of
cycle *c* + 1. The flag covers the cycles before the tracker's
``thr_passed_i`` follows, so a later ordered request of the thread is
rejected either way. The ``sem`` field of a skip is not used.
The error of a skip that cancels a waiting request competes with the
revoke log for error slot 1, so the cancel for that slot is formed
from the release's own thread and end compare, apart from the
per-thread cancel flags (the assertion ``SkipCancelSame`` keeps them
equal).

A skip from a thread that has already passed changes nothing and is not
logged.

Timing summary
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event in cycle *c*
     - Effect
   * - Request taken
     - Thread state sampled in *c*. Checked in *c* + 1, error grant
       buffered in *c* + 1, appended in *c* + 2. Error logged on
       ``err_o[0]`` in *c* + 2.
   * - Release or skip taken
     - Thread state sampled in *c*. Checked in *c* + 1. Semaphore free
       for the selection of *c* + 2. ``pass_valid_o`` in *c* + 2. Error
       logged on ``err_o[1]`` in *c* + 2.
   * - ``thread_end_i`` valid
     - Applied in *c* + 1, described below.
   * - ``thr_turn_i`` high for a thread in ``WAIT``
     - ``READY`` in *c* + 1, appended in *c* + 4 at the earliest.
   * - Grant selected
     - Performed in *c* + 1, on the grant channel from *c* + 2 at the
       earliest.
   * - Grant handshake with ``GNT_OK``
     - ``grant_count_o`` pulses in *c* + 1.

A request to a free semaphore with an empty queue is therefore granted
on the port five cycles after its handshake when nothing else competes.

Ordered turn
------------

The tracker owns the turn and passed flags, and the unit only reads
them. The turn moves when the thread that has it passes, which happens
on a skip (reported by this unit), a completion, an expiry or a revoke.
Releasing a semaphore does not pass, so a thread with the turn can take
several ordered semaphores one after the other and then skip or
complete.

An ordered request appended at once had its turn in the check cycle, so
every older thread of its domain had passed by then. An older thread
that passed cannot make an ordered request any more, and one that was
still waiting for its turn had its request cancelled when it passed (by
the skip rule below, or by its end). Every ordered request of an older
thread of the domain is therefore either already in its queue, or gone,
before a younger one joins.

For example, threads 5, 9 and 12 are dispatched in that order into one
domain and each makes an ordered request for semaphore 3. Thread 12
asks first and waits in ``WAIT``. Thread 9 asks next and waits too.
Thread 5 has the turn, joins at once, is granted, releases and skips.
The tracker then gives the turn to 9, which joins and is granted, and
after 9 skips the turn reaches 12. The grants go to 5, 9 and 12 in that
order whatever the order of the requests.

Thread end
----------

The tracker reports up to four thread ends per cycle on
``thread_end_i``: two completions, an expiry and a revoke. An end seen in
cycle *k* is registered and applied in cycle *k* + 1, where every slot is
handled in parallel:

* Every semaphore owned by the thread is freed. For a completion each
  one adds one to the auto-release count, and for an expiry or revoke
  each one is logged as ``ERR_SEM_REVOKE`` with the semaphore in
  ``aux``.
* The pending request is cancelled without a grant. A ``WAIT``,
  ``READY`` or ``OWED`` slot simply returns to ``NONE``. A ``QUEUED``
  slot returns to ``NONE`` and leaves its node linked as a cancelled
  node.
* The thread's ``skipped`` flag is cleared.
* A grant performed or a join of the thread in that cycle is dropped.
* The ``held`` count is kept, and its error grants are sent once the
  pending request has been cancelled.

A grant performed in cycle *k* or earlier is delivered even though its
thread has ended, because the output buffer cannot take a grant back.
The semaphore of such a grant is owned by the thread in cycle *k* + 1,
so it is freed, counted or logged together with the thread's others.
The one exception is a ``GNT_OK`` grant performed in cycle *k* itself,
whose sequence number is read in *k* + 1. Its semaphore is freed,
counted or logged one cycle later, once the read has passed parity
(see Parity).

A request or release taken in cycle *k* is rejected by the end itself
in its check in *k* + 1, and the tracker holds ``thr_running_i`` low
from cycle *k* + 1 at the latest, so a message taken from then on finds
the thread not running. The unit needs no other ordering with the
tracker.

Grants around an end
~~~~~~~~~~~~~~~~~~~~

For an end seen in cycle *k*, the cycle of the perform stage decides
what becomes of a grant. A ``GNT_OK`` or owed error grant performed in
*k* or earlier is already in the output buffer and leaves after the end,
from *k* + 1 at the earliest. The buffer holds at most four grants, so
with ``sem_gnt_ready_i`` high every such grant has left by *k* + 4, and
a stalled channel holds them for as long as it stalls. A grant of the
ended packet selected in *k* or later is dropped at the perform stage. A
request taken in *k* - 1 or earlier that is still pending in *k* + 1, or
still waits in the check register, is cancelled without a grant, even if
its append, join or final check falls in that cycle, while a request of
the ended packet taken in *k* or later is rejected with
``GNT_ERR_THREAD``. Error grants of rejected requests are never dropped,
so these, any others still in the error grant buffer and the held ones
can leave well after the end. A request of the next
packet of the thread waits in the check register until the held ones
have left. The thread no longer holds the semaphore
of a ``GNT_OK`` grant that leaves after the end, because the unit frees
it in *k* + 1 (*k* + 2 for a grant performed in *k*) and counts or logs
it as above. The receiver must still take such a grant off the channel,
and should drop every grant whose ``seq`` is not that of the packet that
the thread runs at that moment, since the thread may already have been
dispatched again. It must not use or release the semaphore of a dropped
grant. A release from the ended packet is logged as ``ERR_SEM_STALE``
and has no other effect.

Unlink
~~~~~~

One cancelled node per cycle is taken out of its queue, round-robin over
threads. The node is picked in one cycle, its semaphore is read in the
next, and it is unlinked in the third, all from registered values. At
the unlink the node must still be linked to that semaphore and must not
be queued, because it may have been dropped at the head and queued again
by a new request in the meantime. The first condition is found in the
read cycle and registered. The second is read by the per-thread state
through the one-hot thread, with the request's overlay state applied
last, because that state comes late and the unlink reaches every entry
of the table. A node linked in that cycle keeps its
semaphore, because only an unlinked node is appended, and stays linked unless
that cycle pops it or resets its entry after a parity failure. The unlink
of the same cycle is never for it, because a node in flight is not picked
again. A node not linked in the read cycle can be appended in it, but its
thread is then queued at the unlink. The unlink waits, and its node is
picked again later, if a grant pops or an append extends the same queue
in that cycle, so that neither depends on it. A node that keeps waiting is dropped when it reaches the
head of a free semaphore at the latest. Unlinking node
*u* with neighbours *p* and *n* writes ``next[p] = n`` (or
``head = n`` if *u* is the head) and ``prev[n] = p`` (or ``tail = p`` if
*u* is the tail). An unlink whose node was dropped at the head in the
meantime is discarded.

The unlink stage registers the node's thread and semaphore both in
binary and one-hot. The table reads the node's pointers through the
one-hot thread, and checks the entry's parity, head and tail through the
one-hot semaphore, with the head and tail compared on every entry ahead
of the select. No decode lies between these registers and the pointer
writes.

A thread that ended can be dispatched again and make a new request
before its old node is unlinked. The new request then goes to
``READY`` and joins once the node is free, so the new request never meets
the old entry.

Counts and logs
~~~~~~~~~~~~~~~

``auto_release_count_o`` pulses once per automatically released
semaphore. Ends can free several semaphores in one cycle, so the unit
keeps a count of pulses still owed and sends one per cycle. The number
freed in a cycle is registered and added to that count in the next
cycle, which gives the same pulses as adding it at once.

A revoked semaphore waits for its ``ERR_SEM_REVOKE`` entry in a
per-semaphore flag together with the thread, and is not granted again
until the entry has been sent. This keeps a second revoke of the same
semaphore from overwriting the first.

Errors
------

Checks
~~~~~~

A message matches its thread when, in its handshake cycle,
``thr_running_i`` is high and bits 17:0 of ``seq`` equal
``thr_stamp_i``, and no end of the thread is applied in its check
cycle. The checks are applied in the
order of the table, and the first that fails decides.

.. list-table:: Request checks
   :header-rows: 1
   :widths: 45 25 30

   * - Condition
     - Grant
     - Log
   * - Thread does not match
     - ``GNT_ERR_THREAD``
     - ``ERR_SEM_THREAD``
   * - Thread has a pending request (any state but ``NONE``)
     - ``GNT_ERR_REQUEST``
     - ``ERR_SEM_REQUEST``
   * - Ordered, and ``thr_passed_i`` or ``skipped`` is set
     - ``GNT_ERR_REQUEST``
     - ``ERR_SEM_REQUEST``
   * - Semaphore entry fails parity in the check cycle
     - ``GNT_ERR_PARITY``
     - none (the reset is logged)
   * - Semaphore owned by the thread
     - ``GNT_ERR_REQUEST``
     - ``ERR_SEM_REQUEST``
   * - Otherwise
     - accepted
     - none

A request of a thread that has held error grants but no pending request
is not checked until they have left (see Grants). It keeps the thread
checks of its first check cycle, where an end of its thread rejects it
as the table says. The release channel is closed while it waits (see
Backpressure and progress), so the thread's skip and passed state cannot
change before the final check. Its owned semaphores can, because a
release taken in the cycle of the request's handshake is checked
together with the first check and frees the semaphore one cycle later.
The owner check is therefore registered in the first check cycle. The
semaphore's parity is read in the final check, and an entry that failed
in the first cycle has been reset by then and is judged as such.

The request is pending until its final check. An end applied after the
first check cycle, up to and including the cycle of the final check,
cancels it as it would any pending request, with no grant and no log
entry, whatever its first check found. For example, a thread that
completes in the cycle of such a request's handshake never gets a grant
for it, however long the request waits, and a thread that asks again for
a semaphore it holds and releases it in the same cycle gets
``GNT_ERR_REQUEST``, however long its request waits.

.. list-table:: Release and skip checks
   :header-rows: 1
   :widths: 45 25 30

   * - Condition
     - Effect
     - Log
   * - Thread does not match
     - ignored
     - ``ERR_SEM_STALE``
   * - Release, semaphore entry fails parity in the check cycle
     - ignored
     - none (the reset is logged)
   * - Release, semaphore not owned by the thread
     - ignored
     - ``ERR_SEM_REQUEST``
   * - Release
     - semaphore freed
     - none
   * - Skip, thread already passed or skipped
     - ignored
     - none
   * - Skip, with a pending request in ``WAIT`` or ``READY``
     - request cancelled with ``GNT_ERR_REQUEST``, skip reported
     - ``ERR_SEM_REQUEST``
   * - Skip
     - skip reported
     - none

The skip rule is needed for ordering. Once a thread has passed, a
younger thread of its domain can get the turn and join. If the older
thread's request could still join afterwards, the younger thread would
overtake it. A request that is already ``QUEUED`` stays queued, because
it joined while the thread had its turn. The rule also holds for a
``READY`` thread that is picked for a join in the same cycle: the skip
wins and the join is dropped.

Every log entry carries the thread in ``thread`` and the semaphore in
``aux``. Error events go out on two slots: ``err_o[0]`` carries request
errors and ``err_o[1]`` release and skip errors. A revoke or parity
entry goes out on slot 1 in a cycle without a release or skip error. If
it has to wait, the release channel is held not ready for one cycle so
that the entry gets through.

Parity entries go before revoke entries, and within each kind the lowest
semaphore goes first. Whether any parity entry waits is kept in a
register of its own beside the per-semaphore flags and is computed from
the same next state, so the choice between the two kinds does not wait
for an OR over all the flags. The register has two copies, one for the
choice of the entry and one for the update of the flags, and assertions
check both against the flags. The parity and revoke entries are each
formed on their own, and the register only picks one of the two.

Parity
~~~~~~

An entry that fails its parity check is reset to idle at the end of the
cycle, and its failure is logged as ``ERR_PARITY_SEM`` with thread 0 and
the semaphore in ``aux``. The owner and the pointers of a failing entry
cannot be trusted, so the reset does not use them. The waiters are found
instead by comparing every thread's ``link_sem`` with the semaphore:

* Every live waiter (``QUEUED``) goes to ``OWED`` and gets one
  ``GNT_ERR_PARITY`` grant. These grants go out one per cycle with the
  other owed grants.
* Every cancelled node in the queue is simply unlinked.
* Threads in ``WAIT`` or ``READY`` for the semaphore are not affected
  and later join the fresh queue.

In the cycle of the failure, a request that would join the semaphore
and an append to it get ``GNT_ERR_PARITY``, a release of it is dropped without a log, an
end does not free it (no count and no revoke entry), and no grant of it
is performed. The former owner is not told. Its later release is logged as
``ERR_SEM_REQUEST``, which is the only trace software sees of the lost
ownership apart from the parity entry.

The grant select sees a failure one cycle late, because a semaphore's
candidate flag takes the parity result of the previous cycle. In the
first cycle of a failure the entry can therefore still be selected. The
perform stage then finds it failing or already reset and gives up the
slot, so no grant is performed in that cycle and no grant of the
semaphore follows the failure. The waiters get their ``GNT_ERR_PARITY``
grants as above. From the second cycle of a failure the entry is no
longer a candidate.

Such a lost slot is the only difference from a check in the select
cycle. The grant that would have been selected instead comes at least
one cycle later, so the grants after it can move by a cycle and can come
in another order among the semaphores and the three sources. In every
cycle in which no entry fails parity, or no failing entry is chosen, the
grants are the same. A second upset that restores the parity of an
entry before its reset would keep the entry out of the pick for one
more cycle.

For example, thread 3 holds semaphore 12 and thread 8 waits behind it.
Thread 3 releases, so semaphore 12 is a candidate from the next cycle.
If a bit of entry 12 flips in exactly that cycle, the select can still
choose semaphore 12, the entry is reset at the end of the cycle, and
the perform stage gives up the slot. Thread 8 gets ``GNT_ERR_PARITY``
as an owed grant, exactly as it would without the late flag.

One entry is reset per cycle, the lowest failing one first. Any other
failing entry stays frozen under the rules above until its own cycle.
The lowest failing entry is found by a tree of two-way choices and is
also given as a one-hot vector, which resets the entry itself, while
the index is compared with every thread's ``link_sem`` once, for both
the unlinks and the owed grants.

A word of the sequence RAM that fails parity is found when it is read
for a grant, in the cycle after the perform stage. The grant is sent
with ``GNT_ERR_PARITY`` in place of its status and carries the number as
it was read. If it was a ``GNT_OK`` grant, its semaphore is freed at the
end of the following cycle, and the next waiter can be granted. The
thread never counts or revokes that semaphore. For this, an end of the
thread in the cycle of the read holds back the end of that one
semaphore for a cycle, until the read is known to be good. The held end
is kept with a one-hot copy of the semaphore, and each revoke flag takes
it with its own entry's parity check. The failure
is logged as ``ERR_PARITY_SEM`` with thread 0 and the semaphore of the
grant in ``aux``, through the same per-semaphore flag as a table
failure, so a table failure and a sequence failure of one semaphore
that wait for the log together give one entry.

For example, thread 4 holds semaphore 9 and thread 7 waits behind it.
A bit of thread 7's stored number flips. Thread 4 releases, and the
grant to thread 7 is selected and performed, which pops it and makes it
owner. In the next cycle the read shows the parity failure and thread 7
gets ``GNT_ERR_PARITY``. One cycle later semaphore 9 is free again for
the next waiter.

Backpressure and progress
-------------------------

A grant waiting for ``sem_gnt_ready_i`` holds only the grant channel.
Releases, skips, thread ends, unlinks, joins, counts and logs all go on
while it waits, and requests are taken as long as the error grant buffer
has room. The request channel is held not ready in these cases:

* ``accept_i`` is low (reset and table initialization).
* The error grant buffer has no free entry, or one free entry while a
  request is being checked. A request taken in cycle *c* adds its error
  grant at the end of *c* + 1, so the request checked in *c* must find
  room too.
* A join lost its append slot in the previous cycle.
* The request being checked is from a thread whose ``held`` count was
  not zero when it was registered. If the thread has no pending request,
  the request waits in the check register, and the channel stays closed
  until the count is zero. Otherwise it is checked as a second request
  and the channel is closed for that one cycle only.

The release channel is held not ready while ``accept_i`` is low, after
a log entry lost its slot, and whenever the request channel is closed
for a request from a thread with held error grants. The last keeps
releases and skips out of the wait of such a request, which is judged as
if it had been checked at once. A skip taken during the wait could
otherwise pass the turn before an ordered request that had the turn
joined its queue, and a younger thread of the domain could then join
first. The holds are registered and never depend on the valid inputs.

Every waiting step makes progress. A join or log entry that loses its
slot wins after at most two cycles, a cancelled node leaves its queue
by the unlink or at the head, and the round-robin selection serves every candidate
semaphore within 64 selections of the semaphore source. An error grant
that is not held leaves within four selections of the reject source, and
a grant that gave up its slot for an older error grant of its thread is
selected again once that has left. Counted error grants that are due
are served by the owed-grant picker within 256 selections of its
source.

A request that waits for the held error grants of its thread closes the
request and release channels, but those grants are due by then, because the thread
has no pending request, and they need only the grant channel. Counted
error grants that are not yet due take no room in the error grant
buffer, so any number of threads can wait with a second request for
their semaphore, and the owner of that semaphore can still request
another one before it releases the first.

While the watchdog runs, no held entry ever goes into the buffer. With
the watchdog off, a thread that sends more than 1,048,575 second
requests for the semaphore it waits for puts held entries there, and
four such entries close the channel until one of the requests that they
wait for is answered. If that needs a request of another thread, only
the end of a thread (a completion or a revoke) reopens it. A thread that
waits for each grant before its next request never gets there.

Cases that meet in one cycle
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Request and release of one semaphore, different threads
     - The release frees it at the end of the check cycle. The request is
       appended in the next cycle and is granted by a later selection,
       behind any earlier waiter.
   * - Request and release of one semaphore by its owner
     - The request is checked against the state before the release, so
       it finds the semaphore held and gets ``GNT_ERR_REQUEST``.
   * - Ordered request and skip of one thread, same check cycle
     - The skip counts first, so the request gets ``GNT_ERR_REQUEST``.
       Taking the request first would let it wait for a turn that the
       skip has already handed on.
   * - Two requests of one thread, back to back
     - The second sees the first as pending and gets
       ``GNT_ERR_REQUEST``.
   * - Grant and end of its thread
     - Performed in the cycle before the end applies or earlier:
       delivered, and the semaphore is freed with the end. Performed
       later: not made.
   * - Request or release checked in the cycle an end of its thread is
       applied
     - The thread is no longer running, so the request gets
       ``GNT_ERR_THREAD`` and the release is logged as
       ``ERR_SEM_STALE``.
   * - Join and skip of one thread
     - The skip wins (see the skip rule).
   * - Pop and append on one queue
     - Both are applied, the pop first. An append to a queue whose last
       waiter is popped makes the new thread head and tail.
   * - Unlink and append on one queue
     - The append is applied and the unlink waits.
   * - Unlink and pop on one queue
     - The pop is applied and the unlink waits.
   * - Parity failure and any operation on that semaphore
     - As listed under Parity.

Rules for software
------------------

* Wait for the grant of a request before making the next one. A second
  request while one is pending is rejected.
* Make every ordered request before passing the turn. Skip only after
  the last ordered request of the packet has been granted, because a
  skip cancels an ordered request that has not joined its queue.
* Never request a semaphore the thread already holds. Such a request
  gets ``GNT_ERR_REQUEST``, because it could only wait behind the
  thread's own ownership.
* Never make an ordered request while holding a semaphore that an older
  thread of the domain may still request. The older thread waits for
  the semaphore and the younger one waits for the turn that the older
  one holds. The unit does not detect this deadlock, and the watchdog
  breaks it at the cost of one of the packets.
* Release semaphores before completing where possible. A completion
  releases them too, but each such release is counted in
  ``CNT_SEM_AUTO_RELEASE`` as a sign of a missed release.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Description
   * - ``accept_i``
     - in
     - High once the block is out of reset and initialized. While low,
       both input channels are not ready.
   * - ``sem_req_*``, ``sem_rel_*``, ``sem_gnt_*``
     - 
     - The semaphore channels, see :doc:`interface`.
   * - ``thr_running_i``, ``thr_stamp_i``
     - in
     - Per thread: state running, and its 18-bit stamp.
   * - ``thr_turn_i``, ``thr_passed_i``
     - in
     - Per thread: running with the ordered turn, and passed.
   * - ``pass_valid_o``, ``pass_thread_o``
     - out
     - A checked skip, one cycle, to the tracker.
   * - ``thread_end_i[0:3]``
     - in
     - Thread ends: completions on ports 0 and 1, expiry, revoke.
   * - ``err_o[0:1]``
     - out
     - Error events, one cycle each.
   * - ``grant_count_o``
     - out
     - One pulse per ``GNT_OK`` grant handshake.
   * - ``auto_release_count_o``
     - out
     - One pulse per semaphore released by a completion.

Model checking
--------------

The message model of the ordering protocol includes this unit at one
semaphore, one domain and three threads. It found that a request for a
semaphore that the thread already owns had no defined answer, which led
to the ``GNT_ERR_REQUEST`` rule in the request checks above. The model
takes a semaphore message in the step that sends it, so the cycle-level
rules of this chapter (sampling at the handshake, the join step, the
select and perform stages) are covered by the unit testbench rather
than by the model.

Unit testbench
--------------

The testbench (``tb_sem``) drives the thread state the way the tracker
does. It runs at the full size and at the reduced size (32 threads,
8 semaphores), where the directed tests fold their thread and semaphore
numbers onto the smaller build. It keeps a small model of threads and
their domains, moves the turn along dispatch order when a thread skips,
completes or expires, and drives ``thr_turn_i`` and ``thr_passed_i`` one
to three cycles after the event. Its own model of the rules in this chapter checks every grant,
every error event, ``pass_valid_o`` and both counters. The grant
checks are these:

* A ``GNT_OK`` grant goes to a waiter of a semaphore that the model sees
  free, and no waiter that surely joined earlier is still waiting.
* An ordered grant goes to a thread whose older threads in its domain
  have all passed, and no older thread of the domain has an ordered
  request for the same semaphore still pending.
* Grants to one thread come in request order in the directed cases of
  a double request and of a request followed by an ordered request
  after passing.
* Error grants of rejected requests come in request order per thread.
  One held for the first request of its thread comes after the answer
  to that request, even if the thread ends, and later error grants of
  the thread may pass it.
* No grant of an accepted request comes ahead of the error grant of an
  earlier request of its thread.
* Every owed and parity grant comes exactly once.
* A free semaphore with a waiter is granted within 3,000 cycles.

The exact join cycle of a request that waited for its turn is the unit's
own choice, so the model only orders it after every request that surely
joined before its turn arrived. Where a thread end meets a grant that
may already be in the output buffer, the model accepts the grant once
and then expects the matching automatic release or revoke entry. Parity
errors are injected by flipping one stored bit of a table entry, or the
parity bit of a word of the sequence RAM.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Content
   * - ``accept``
     - Channels held not ready while ``accept_i`` is low, then a stale
       request taken in the first cycle.
   * - ``unordered_fifo``
     - Eight unordered requests on one semaphore, granted in request
       order.
   * - ``ordered_turn``
     - Ordered requests made in reverse dispatch order, granted in
       dispatch order, with another domain in between.
   * - ``request_errors``
     - Second request, skip of a waiting request, several ordered
       semaphores under one turn, ordered request after passing and one
       cycle after a skip, skip and request in one cycle, request of a
       held semaphore.
   * - ``reject_order``
     - A held error grant ahead of an error grant of another thread,
       which leaves first and ahead of that thread's next ``GNT_OK``.
   * - ``reject_progress``
     - Three held error grants, and a nested request of the owner of
       their semaphore, which is taken and granted.
   * - ``reject_nested``
     - As ``reject_progress`` with four and then eight waiters, each
       with a second request for the semaphore. Every held error grant
       follows its thread's ``GNT_OK``.
   * - ``reject_held``
     - Six second requests of one thread, a request for another
       semaphore sent right after the answer, and an expiry of a thread
       with two held error grants.
   * - ``second_many``
     - Six threads send 4 to 40 second requests each for the semaphore
       they wait for, some with a request for another semaphore among
       them, while the owner's nested request must be taken within 16
       cycles. The second round holds the grant channel at random and
       lets one waiter expire with its grants held. Every thread's
       grants for the semaphore are its ``GNT_OK`` and then one error
       grant per second request.
   * - ``grant_waits``
     - The grant channel is held while error grants of other threads
       fill the output buffer, and a thread's error grant and its next
       request wait behind them. The ``GNT_OK`` of that request is
       selected first, gives up its slot and leaves after the error
       grant.
   * - ``held_end``
     - A request that waits for eight held error grants while the grant
       channel is held, and an expiry of its thread in that time. The
       request gets no grant and no event.
   * - ``held_end_offsets``
     - The same wait, with the completion seen 0, 1, 2, 4 and 7 cycles
       after the request's handshake. Only at 0, where the thread
       counted as ended at the handshake, does the request get
       ``GNT_ERR_THREAD`` and ``ERR_SEM_THREAD``.
   * - ``held_end_check``
     - The grant channel is opened again while the request waits, and
       the end is swept over 28 cycles from then. No end rejects the
       request, and at least one must meet its final check, where it
       gets no grant.
   * - ``held_judged``
     - A waiting request meets a release, a skip or an end of its
       thread. A release of the owned semaphore taken with the request,
       or offered during the wait, leaves it ``GNT_ERR_REQUEST``. A skip
       offered during the wait is taken after the final check, so an
       ordered request with the turn gets ``GNT_OK`` and one without it
       is cancelled by the skip. An end of a thread whose request was
       refused (owned semaphore, skipped, passed) cancels it during the
       wait and at the final check, and leaves the rejection after it.
       The release channel must stay closed in every cycle of a wait.
   * - ``held_full``
     - One thread fills its count and sends two more second requests,
       which take held entries in the error grant buffer. An error grant
       of another thread passes them, the owner's nested request is
       taken, and all 1,048,578 grants of the thread follow in order.
       Not part of ``unit``, because it runs for about five million
       cycles.
   * - ``stale``
     - Requests, releases and skips with a stale stamp or from threads
       that are not running, and a change in the high bits of ``seq``.
   * - ``end_cancel``
     - Waiters cancelled at the head, in the middle and at the tail by
       each end kind, automatic release of two semaphores, a cancelled
       thread dispatched again and queued at once.
   * - ``parity``
     - Parity failure on an owned semaphore with three waiters, on an
       idle entry, in the cycle a request joins, and on a freed
       semaphore with a waiter in the first cycle it can be selected.
   * - ``seq_parity``
     - Parity failure of a stored sequence number, on a queued waiter's
       grant (the semaphore goes to the next waiter) and on an owed
       grant after a skip.
   * - ``seq_parity_end``
     - The same failure on a ``GNT_OK`` grant while its thread expires,
       swept over six cycles from before the perform stage to after the
       read. At least one end must meet the read, and no revoke may
       follow.
   * - ``backpressure``
     - Grant channel stalled while skips, releases and ends go on.
   * - ``unlink_order``
     - Four cancelled nodes whose unlink picks must run in four
       back-to-back cycles, with the last node joining the candidates
       between the first pick and the pointer. The *n* nodes must be out
       of their queue by cycle *e* + 5 + *n* when the first end is seen
       in cycle *e*.
   * - ``unlink_burst``
     - Twelve of sixteen waiters end four per cycle (head, tail, a run
       of neighbours), under the same limit. Four of them are
       dispatched again at once and wait for their old nodes, and the
       live waiters keep their order.
   * - ``random_basic``
     - Random traffic on four semaphores and three domains, with stale,
       unheld and after-pass messages and 10% grant backpressure.
   * - ``random_ends``
     - Up to 120 threads, fast thread reuse, all four end slots, random
       expiries and revokes, parity flips and 30% backpressure.
   * - ``random_contention``
     - Up to 200 threads in one domain on two semaphores, mostly
       ordered.
   * - ``reset_traffic``
     - Reset in mid-traffic, then a request in the first cycle after it.

The directed tests reach every cover property of the unit. On seeds 1
and 2 at full size, ``SkipCancels`` is hit by ``request_errors`` and
``seq_parity``, ``DeferredJoin`` by ``unlink_burst`` and
``random_ends``, ``SeqParityGrant`` and ``SeqParityFree`` by
``seq_parity`` and ``seq_parity_end``, and ``FourEnds`` by
``unlink_burst``. ``FailingEntryPicked`` is hit by the last case of
``parity``, which was checked on seed 1 at full size and seed 3 at the
reduced size.

The unit testbench's lines in ``dv/unit/tests.txt`` run in ``make test``
on the team simulator and under Verilator with ``--x-initial unique``
and random reset values, at full and reduced size. ``make coverage``
measures the unit's line and branch coverage in the ingress build.

Synthesis
---------

The unit alone is synthesized with ``make synth-unit UNIT=adc_sem``. It
takes nothing from the build define, so the ingress run stands for both
builds. The table compares the unit before and after the changes for
timing described above (one-hot message registers with per-thread
checks, grouped late checks, pickers that move after the pick, the join
kept by a registered choice, the one-hot parity reset and the registered
release count). The behaviour is unchanged, cycle for cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Before
     - After
     - Change
   * - Setup slack, slow corner
     - -76.1 ps
     - +59.9 ps
     - +136.0 ps
   * - Setup slack, fast corner
     - 812.0 ps
     - 794.3 ps
     - -17.7 ps
   * - Hold slack, fast corner
     - 7.7 ps
     - 10.0 ps
     - +2.3 ps
   * - Cells
     - 96,365
     - 98,270
     - +1,905
   * - Flops
     - 13,886
     - 14,495
     - +609
   * - Macros
     - 2
     - 2
     -
   * - Area
     - 14,449 um2
     - 14,668 um2
     - +219 um2

In the full design the worst paths ran from the request register
through a decode of its thread and the 256-way reads of the checks into
every thread's pending state, and from the table into the same state.
In the unit alone they ran from the parity trees through the grant
select into the positions of the owed-grant picker. Now the worst paths
run from the thread ends into the count of released semaphores, through
the semaphore picker into the head read for the grant, through the join
picker into the join registers, and from the table into the pending
states. The worst of them has 59.9 ps to spare. The slack of single
paths moved by up to 100 ps between runs after small changes of the RTL.

A second round started from a full synthesis, where the worst paths of
the unit ran from the join picker's taken flag into the join registers
(-247.1 ps, ingress), from the registered grant semaphore into the
table entries (-121.6 ps) and the head register (-51.4 ps), and in the
egress build from the owed-grant picker's registers back into them
(-107.2 ps) and from the table into the pending states (-93.0 ps). Two
changes were made, both described above. The join picker builds its
taken and kept picks side by side, and the grant stage checks and pops
its entry through a one-hot copy of its semaphore. Their figures in the
unit alone are below (worst slack of each group at the slow corner).

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Path group
     - Before
     - Join picker
     - One-hot grant
   * - Join registers from the join registers
     - 94.9 ps
     - 115.2 ps
     - 84.4 ps
   * - Table entries, from any start
     - 180.2 ps
     - 156.4 ps
     - over 236 ps
   * - Grant head register from the table
     - 91.9 ps
     - 215.7 ps
     - 113.7 ps
   * - Released count from the thread ends (untouched)
     - 59.9 ps
     - 123.2 ps
     - 52.6 ps
   * - Worst slack of the unit
     - 59.9 ps
     - 115.2 ps
     - 52.6 ps
   * - Cells
     - 98,270
     - 100,807
     - 97,739
   * - Area
     - 14,668 um2
     - 14,912 um2
     - 14,648 um2

The paths named in the full synthesis were already positive in the
unit alone, and the untouched path from the thread ends moved by 70 ps
between these runs, so the unit alone cannot confirm the gain. Only the
table entries left the 500 worst endpoints. The full synthesis was
not rerun after this round.

A third round started from the full synthesis of both builds on that
RTL. Its worst semaphore paths were the join picker's loop through its
own register (-136.1 ps egress, -95.5 ps ingress), the owed-grant
picker's loop through the grant thread register (-78.4 ps egress), the
table into the grant head register (-75.1 ps egress), and the unlink's
one-hot thread into the table entries (-5.0 ps ingress). Four changes
were made, all described above:

* Every picker registers the mask of its pick and keeps a taken pick
  out by itself, so no picker compares or decodes a registered index.
  This breaks both loops.
* The grant select carries the queue heads up the semaphore picker
  instead of reading the table behind the pick.
* The join reads the semaphore of a new pick in the next cycle through
  the picker's one-hot copy, instead of carrying it up the join
  picker's tree.
* The unlink's check that its node is still linked to its semaphore is
  made and registered in the read cycle, the unlink reads the pending
  state through its one-hot thread, and the table reads the parity of
  each list pointer beside the pointer.

The changes keep the behaviour at the ports of the unit, cycle for
cycle. Beside the unit and top-level tests and the two formal tasks of
the unit, this was checked by recording the grant channel,
both ready outputs, ``pass_valid_o``, the error slots and the count
pulses in every cycle of the unit testbench, on the RTL before and after
the round, and comparing the records (seed 1 at full size and seeds 3
and 4 at the reduced size, about 89,000 cycles each, identical). The
table gives the worst slack of each endpoint group in the unit alone at
the slow corner, where "over" means that the group left the 500 worst
endpoints.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Path group
     - Before
     - After
   * - Join registers
     - 84.4 ps
     - over 304.3 ps
   * - Owed-grant thread register
     - 71.5 ps
     - over 304.3 ps
   * - Grant head register
     - 113.7 ps
     - 105.3 ps
   * - Table entries
     - over 236.1 ps
     - 202.7 ps
   * - Pending states
     - 176.7 ps
     - 168.6 ps
   * - Released count (untouched)
     - 52.6 ps
     - 202.4 ps
   * - Release check register from the input port (untouched)
     - over 236.1 ps
     - 35.4 ps
   * - Worst slack of the unit
     - 52.6 ps
     - 35.4 ps
   * - Cells
     - 97,739
     - 102,964
   * - Flops
     - 14,559
     - 15,386
   * - Area
     - 14,648 um2
     - 15,486 um2

The worst path of the unit alone after the round starts at the release
input port, which the unit alone sees with the full input budget of
624 ps, and its logic was not changed. It had more than 200 ps in the
two earlier runs of this round, which shows how far synthesis moves
single paths between runs.

In the full synthesis of the egress build after the round, the join and
owed-grant registers and the table entries are no longer among the 500
worst endpoints (the last of which has 48.5 ps), but the grant head
register still fails by 71.6 ps and the semaphore picker's mask
register by 3.0 ps, both behind the parity trees of the table. In a full
synthesis of the same build one step earlier, with the join semaphore
still carried up the tree, the grant head register was not among the
500 worst endpoints (more than 132.4 ps) while the join registers failed
by 45.3 ps. In the full synthesis of the ingress build after
the round, the only semaphore endpoints below 50 ps are the grant head
register (-0.6 ps) and pending states fed from the thread ends (33.1 ps),
and the join, owed-grant and table groups are not among the 500 worst
endpoints (more than 123.5 ps).

The grant head path ran from the table through the parity trees, the
candidate flags and the 64-way pick into the head register. A fourth
round takes the parity check off it. The semaphore candidates use the
parity result of the previous cycle, registered in the grant stage, as
described under Grants and Parity. This moves grants only in the first
cycle of a parity failure, and only if the failing entry is selected.
Beside the unit tests, the top-level tests of the semaphores and of
table parity in both builds and the two formal tasks of the unit, the
grant channel was recorded in every cycle of the unit testbench on the RTL before and after the round (every grant
performed and every grant handshake, on seed 1 at full size and seed 3
at the reduced size). The records are identical, including the case of
``parity`` in which the failing entry is selected, because no other
source had a grant to offer in that cycle.
The table below gives the worst slack of each endpoint group in the
unit alone at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Path group
     - Before
     - After
   * - Grant head register
     - 105.3 ps
     - 132.0 ps
   * - Semaphore picker's mask register
     - 253.8 ps
     - 254.1 ps
   * - Grant semaphore registers
     - 254.0 ps
     - 260.7 ps
   * - Table entries
     - 202.7 ps
     - 287.9 ps
   * - Pending states (untouched)
     - 168.6 ps
     - 143.8 ps
   * - Released count (untouched)
     - 202.4 ps
     - 147.2 ps
   * - Release check register from the input port (untouched)
     - 35.4 ps
     - 185.6 ps
   * - Worst slack of the unit
     - 35.4 ps
     - 132.0 ps
   * - Cells
     - 102,964
     - 102,874
   * - Flops
     - 15,386
     - 15,450
   * - Area
     - 15,486 um2
     - 15,522 um2

The grant head path no longer starts at the table. Its worst path now
runs from the semaphore picker's taken flag, which reaches all 64
positions ahead of the tree, through the pick into the head register.
The gain of 27 ps is well short of the 200 ps that the swing between
runs calls for, and the untouched groups moved by up to 150 ps in the
same run. Two variants were synthesized and not kept. Building the
taken and kept picks side by side (as the join picker does) left
37.7 ps on the head register, because it doubles the load on every
candidate and head. Eight copies of the taken flag, each for eight
positions, were merged back into one flop by synthesis, and the
rewritten masking gave 294.5 ps on the head register while a log
register fed from the table fell to 74.8 ps. The full synthesis was
not rerun after this round.

A fifth round took on the unlink. In the full synthesis of the ingress
build on the RTL above, the table's previous pointers (``prev_q``)
missed by 0.7 ps from the unlink's semaphore register, whose decode
(fan-out 29, then 23) selected the entry for the unlink's parity check
and its head and tail compares. The table now takes these through the
one-hot copy of the semaphore, which the unlink stage already registered
from the same value, as described under Unlink. The assertion
``UnlinkSemHot`` checks in every cycle that the copy equals the decode
of the binary register. No register was added, and since the copy
always equals the decode, the unit behaves the same in every cycle. The
table gives the slow corner, in the unit alone and in the full
synthesis of the ingress build. The path figures were reported from the
same runs as the summaries, for paths that start at the unlink's
semaphore register.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Before
     - After
     - Join moved out
   * - Unlink semaphore register into ``prev_q``, unit alone
     - 397.1 ps
     - 1,050.7 ps
     - 1,085.8 ps
   * - Unlink semaphore register into ``prev_q``, full synthesis
     - -0.7 ps
     - 825.7 ps
     - not run
   * - Release check register from the input port (untouched), unit
       alone
     - over 316.6 ps
     - -3.7 ps
     - 303.2 ps
   * - Release check register from the input port (untouched), full
       synthesis
     - 45.3 ps
     - 97.0 ps
     - not run
   * - Worst slack of the unit alone
     - 137.6 ps
     - -3.7 ps
     - 167.0 ps
   * - Cells of the unit alone
     - 103,202
     - 103,984
     - 104,502
   * - Flops of the unit alone
     - 15,450
     - 15,450
     - 15,450
   * - Area of the unit alone
     - 15,538 um2
     - 15,579 um2
     - 15,599 um2

In the unit alone the worst path after the round is the untouched
release check, which starts at the input port with the full input
budget of 624 ps and reads the thread state of the message's thread. In
the full synthesis the same path has 97.0 ps, and it is the only
semaphore endpoint among the 500 worst (the last of which has
132.4 ps). The worst path of that full synthesis lies in the tracker's
thread table, at -29.5 ps against -8.8 ps before, with no change to the
tracker. The last column is the unit alone after the join moved into a
module of its own, with the same registers. There the worst path runs
from the join picker into the pending states, and the release check
has 303.2 ps, a swing of 307 ps on logic that neither change touched.

A sixth round started from the full synthesis of both builds under the
tightened constraints. The pop path from the grant head register into
the table entries had +38.4 ps in the ingress build and -108.7 ps in
the synthesis before, behind nets of fan-out 140 from the binary head.
In the egress build the revoke log missed by 35.8 ps from the release's
semaphore register, through a binary select of the entry for the owner
and parity checks, and the release check register missed by 16.6 ps
from the input port. The changes are described under Grants, Releases
and Skips:

* The perform stage checks the popped entry through the table's moved
  flags and reads the head's successor and pending state through the
  one-hot select of the head, so no compare or binary read of the head
  register lies ahead of the entry writes.
* The output buffer's word is chosen by the registered source and
  pushed only if the grant is live.
* Requests and releases read the thread state through a decode of the
  port's thread, and a release checks the owner and parity of its
  semaphore through a one-hot copy.
* The cancel of a skip that takes error slot 1 is formed from the
  release's own thread.

None of these moves an event at the ports. The unit testbench, the
semaphore, parity and ordering tests of both builds and the two formal
tasks of the unit pass, and each of the 46 top-level tests run (the
semaphore, parity and ordering tests with smoke, random, throughput,
latency and backpressure) printed the same port digest as before the
round. The table gives the worst slack of
each group at the slow corner in the full synthesis of the egress
build, run before the last change, where "over" means that the group
left the 500 worst endpoints.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Path group
     - Before
     - After
   * - Table entries
     - 55.8 ps
     - over 66.0 ps
   * - Revoke log (release's semaphore register before, thread ends
       after)
     - -35.8 ps
     - -47.2 ps
   * - Release check register from the input port
     - -16.6 ps
     - over 66.0 ps
   * - Pending states from the join picker (untouched)
     - 54.2 ps
     - -16.5 ps
   * - Worst slack of the design
     - -221.9 ps
     - -132.2 ps

The revoke log path that appeared runs from the thread ends through the
end mask and the 256-wide OR of the skip cancels into error slot 1, and
from there through a chain of gates that synthesis built across the
revoke flags. The last change takes the end mask and the OR off it and
was not synthesized in the full design. The join picker's path into the
pending states was not changed.

The full synthesis of the ingress build was started at the time of the
last change and most likely does not contain it. There the table
entries, the grant head registers and the release check register are
not among the 500 worst endpoints (more than 138.2 ps), against 38.4 ps
for the table entries before. The worst semaphore endpoints are the
pending states from the join picker (51.2 ps, 79.6 ps before), the join
picker's own mask (54.9 ps) and the grant output buffer (62.8 ps), which
is written behind the parity trees of the table through the pop check.
The revoke log has 100.7 ps. The worst path of the design is in the
tracker, at -11.6 ps against -78.3 ps before.

A full synthesis of both builds with the other units' changes, on the
RTL before the skip cancel and request port changes, showed the request
check register from the input port at -134.3 ps (ingress) and
-100.4 ps (egress), the pending states from the table at -31.1 ps and
from the join picker at -1.8 ps (ingress), the grant head halves from
the semaphore picker's taken flag at 47.5 ps and the table entries at
42.4 ps. The request port now takes the same decode as the release
port. Neither build was synthesized again after that change.

A seventh round took the pending states, the revoke log and the grant
output buffer. A synthesis of the unit alone on the RTL with the skip
cancel and the request port decode confirmed the skip cancel change: the
revoke log no longer starts at the thread ends and has 198.9 ps, from
the release's thread register, whose 98 loads (most of them the 64
owner compares) gave it 382 ps of slew. The worst path of that run went
from the join picker through the join's group gate into the pending
states. Three changes followed:

* The request and join outcomes enter a thread's next state in its last
  multiplexer, selected by early terms only (see Requests).
* The owner compares of a request and of a release read two kept copies
  of the port's thread register (see Requests).
* The grant output buffer writes its word whatever the push, and only
  its pointers and count follow the push (see Grants).

None of them moves an event at the ports. The unit testbench on both
simulators, the two formal tasks of the unit and the four mutants of the
unit pass, and each of the 46 top-level tests run (the semaphore, parity
and ordering tests with smoke, random, throughput, latency and
backpressure) printed the same port digest as before the round. The table gives the
worst slack of each group in the unit alone at the slow corner, before
the round and after each change, where "over" means that the group left
the 500 worst endpoints.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Path group
     - Before
     - Outcomes last
     - Thread copies
     - Buffer write
   * - Pending states from the join picker
     - 114.1 ps
     - 237.1 ps
     - over 178.8 ps
     - over 283.1 ps
   * - Pending states from the table
     - 196.4 ps
     - 219.6 ps
     - 123.3 ps
     - 221.4 ps
   * - Pending states from the thread ends
     - 148.6 ps
     - 200.8 ps
     - over 178.8 ps
     - 164.2 ps
   * - Revoke log
     - 198.9 ps
     - 152.8 ps
     - over 178.8 ps
     - 272.2 ps
   * - Grant output buffer
     - over 256.9 ps
     - 258.2 ps
     - -95.4 ps
     - over 283.1 ps
   * - Grant head halves (untouched)
     - 207.8 ps
     - 123.4 ps
     - 172.8 ps
     - 113.7 ps
   * - Worst slack of the unit
     - 114.1 ps
     - 123.4 ps
     - -95.4 ps
     - 113.7 ps

The output buffer failed in the third run behind the table's parity
trees, the pop check and its push enable, which then drove every bit of
the buffer's four words (nets of fan-out 113, 51 and 49), and it had
258.2 ps one run earlier with the same logic. The grant head halves,
fed from the semaphore picker's taken flag, moved between 113.7 ps and
207.8 ps with no change to their logic and were not rebuilt.

A full synthesis of the egress build after the round has three
semaphore groups among the 500 worst endpoints (the last of which has
84.6 ps): the pending states from the join picker at 65.0 ps, the
table entries at 79.1 ps and the pending parity flags from the join
picker at 81.2 ps. The revoke log, the output buffer and the grant head
halves are not among them. In the previous full synthesis of this build
the pending states had -16.5 ps and the revoke log -47.2 ps. The
worst path of that synthesis is in the tracker, at -23.5 ps. The
ingress build was not synthesized in full after the round.

An eighth round took the pending states off the table. In the full
synthesis of the ingress build after the seventh round, the pending
states and their parity flags failed by 110.7 ps and 55.2 ps (349
endpoints), from the entry's parity tree through the request's
semaphore checks and a group gate of fan-out 63, while the unit alone
had them at more than 200 ps. Two earlier arrangements of the
per-thread multiplexers had only moved this group between runs. The
request and join outcomes now go to the overlay described under
Requests, and the per-thread state moved to ``adc_sem_state``, so the
late checks drive seven flops and no per-thread logic. No event at the
ports moved. The unit testbench on both simulators, the two formal tasks
of the unit pass, the four mutant rows of the unit keep their status
(three killed, one equivalent), and each of the 61
top-level tests run (every semaphore, parity and ordering test with
smoke, random, throughput, latency and backpressure) printed the same
port digest as before the round. The table gives the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Before
     - After
   * - Pending states, full ingress synthesis
     - -110.7 ps
     - over 146.0 ps
   * - Pending parity flags, full ingress synthesis
     - -55.2 ps
     - over 146.0 ps
   * - Worst semaphore endpoint, full ingress synthesis
     - -110.7 ps
     - 123.4 ps
   * - Worst semaphore endpoint, full egress synthesis
     - 18.4 ps
     - over 57.4 ps
   * - Pending states from the table, unit alone
     - 221.4 ps
     - over 317.7 ps
   * - Pending states from the thread ends, unit alone
     - 164.2 ps
     - over 317.7 ps
   * - Worst slack of the unit alone
     - 113.7 ps
     - 152.4 ps
   * - Cells of the unit alone
     - 103,334
     - 103,299
   * - Flops of the unit alone
     - 15,644
     - 16,155

"Over" means that the group is not among the 500 worst endpoints of the
run, whose last has the figure given. The semaphore endpoints left among
the 500 worst of the full ingress synthesis are the table's next
pointers from the table entries (123.4 ps, 83 endpoints), the one-hot
append semaphore from the thread ends (135.1 ps) and the grant head's
low half from the semaphore picker's taken flag (139.6 ps). The worst
paths of both full syntheses after the round lie outside the unit
(-71.4 ps ingress, -94.9 ps egress).

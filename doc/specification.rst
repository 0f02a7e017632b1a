Specification
=============

Ansan-DCU sits between the receive data path and a cluster of 64 packet
cores with four threads each. It takes data, control and timer
descriptors, hands each one to a free thread, and when the threads
finish it sends one record per packet (or one per copy) to the queue
manager. Within each of 4,096 flow-ordering domains the records leave in
the order the packets were dispatched, even when threads finish out of
order, hang or fail. The block also runs 64 semaphores that threads use
to lock shared tables, granted either in request order or in the
dispatch order of the requester's domain.

The block runs on one clock, ``clk_i``, near 480 MHz (2.08 ns) in ASAP7,
with one active-low asynchronous reset. One RTL top, ``adc_top``, serves
two builds. The ingress build sends one copy of each packet to one of 64
fabric queues. The egress build adds multicast of up to eight copies and
has 256 port queues.

The ports, record formats and registers are given in :doc:`interface`.
The order tracker and the semaphore unit have chapters of their own,
:doc:`tracker` and :doc:`semaphores`, which hold the cycle-level detail
that this chapter only outlines.

Terms
-----

Thread
   One of 256 hardware threads, numbered 0 to 255. Thread ``t`` runs on
   core ``t / 4``. A packet in flight is identified by its thread.

Domain
   A flow-ordering domain, 0 to 4,095, taken from the descriptor.

Sequence number and stamp
   Every dispatch gets the next 32-bit sequence number, starting from 0
   after reset. The stamp is its low 18 bits. Ages are compared by
   wrapped subtraction of stamps, so stamp ``a`` is older than ``b``
   when bit 17 of ``a - b`` is set.

In flight
   A thread is in flight from the cycle it is linked into its domain
   until its last record has been handed to the enqueue arbiter. Its
   state is then running (dispatched, not yet finished), done (finished,
   waiting to be released), or quarantined with its drop still due.

Head
   The oldest packet in flight in a domain. Only a head can be released.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Unit
     - Module
     - Function
   * - Input queues
     - ``adc_inq``
     - Three stream ports with a four-entry queue each, and the class
       arbiter.
   * - Dispatcher
     - ``adc_dsp``
     - Free-thread pool, per-core load balancing, sequence numbers and
       the dispatch bus.
   * - Order tracker
     - ``adc_trk``
     - Thread table, domain lists, completion intake on two ports,
       release engine, re-tag inserter, ordered turns, flush and
       quarantine.
   * - Semaphore unit
     - ``adc_sem``
     - 64 semaphores with request, release and grant channels and
       per-semaphore waiter queues.
   * - Enqueue arbiter
     - ``adc_enq``
     - Release queue, copy expansion, packing of two records per beat
       and the record stream.
   * - Error and recovery unit
     - ``adc_err``
     - Per-thread watchdog, error log and per-kind event counts.
   * - Registers
     - ``adc_regs``
     - APB4 slave, configuration, status, counters and interrupt.

Shared types and widths are in ``adc_pkg``. Every RAM sits behind
``adc_ram_1r1w``, which adds one parity bit per entry, and the reset
synchronizer is ``adc_rst_sync``.

Data flow
---------

A descriptor enters through one of the three stream ports and waits in
that port's queue. The class arbiter picks one descriptor per cycle:
control first, then timer, then data, except that a data descriptor
goes next once ``STARVE_LIMIT`` descriptors of the other classes have
been dispatched since it became the head of the data queue.

The dispatcher gives it a thread from the free pool, a 256-bit mask of
free threads masked by ``THREAD_EN``. It prefers the core with the most
eligible threads, takes turns among equal cores and takes the lowest
eligible thread of the chosen core (see Dispatcher). It then assigns the
sequence number and asks the tracker to link the thread into its domain.

The tracker appends the thread to the tail of the domain's list and
writes the handle and length into its context RAM. Only after the link
is the dispatch presented on the dispatch bus, so no completion can
arrive for a thread that is not yet linked. The watchdog of the thread
starts at the dispatch handshake.

The thread runs, may use semaphores, and sends a completion on its port
with the outcome (enqueue, copies or drop), an optional re-tag, and the
final handle and length. The tracker checks it against the thread's
state and stamp, writes the outcome into that port's record RAM and
marks the thread done. A done thread that is the head of its domain is
releasable.

The release engine releases one head per cycle. Releasing a packet hands
its outcome to the enqueue arbiter, moves the head of the domain to the
next packet, and returns the thread to the free pool. The enqueue
arbiter expands copies in copy order, packs two 64-bit records into each
128-bit beat and sends them to the queue manager.

Pipelines and latencies
-----------------------

The figures below hold with no backpressure and the units otherwise
idle. Cycle 0 is the cycle of the handshake named in the first column.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - From
     - Cycles
     - To
   * - Completion of a domain's head
     - 3
     - Its first record's beat is valid on the record stream.
   * - Completion of a head with a finished successor
     - 4
     - The successor's first record's beat.
   * - Each further finished packet of the chain
     - +1
     - Its first record's beat, one packet per cycle.
   * - Watchdog expiry of a head (expiry cycle)
     - 4
     - The beat with its drop and the first record of its finished
       successor. The target is 16.
   * - Link request taken by the tracker
     - 4
     - The dispatch is valid on the dispatch bus.
   * - Semaphore request to a free semaphore
     - 5
     - Its ``GNT_OK`` grant is presented.

A completion of a domain's head goes through three stages. In cycle 1
the tracker updates the thread table and the release engine selects the
thread directly from the completion pipeline, if the port's direct
candidate register is free. Otherwise the thread goes through the mask
and leaves two cycles later. In cycle 2 the thread is released, its
record is taken from the completion pipeline rather than the record RAM
(which it has not yet reached), and its successor is found done. When
the arbiter's queue is empty the release goes straight into the output
register, so the beat is valid in cycle 3. The successor is released in
cycle 3 and its beat is valid in cycle 4.

The dispatch link has four stages. The first reads the domain table,
the second resolves and checks the tail and decides the domain-table
write, the third writes the new entry into the thread table and the
context RAM, and the fourth tells the dispatcher, which presents the
dispatch in the next cycle. The entry is linked before the dispatch is
presented, so the length of this pipeline does not affect ordering. At
most one descriptor is dispatched per cycle.

An expiry in cycle E is applied in E + 1, in the same stage as the
completions, and the expired head and its successor are released
together in E + 3 when the engine is otherwise idle.

Dispatcher
----------

The dispatcher has a thread on offer in every cycle, and a descriptor
that arrives takes it, so one descriptor can be dispatched per cycle.
The offer for the next cycle is chosen one cycle ahead from registers:
the eligible threads (free and enabled) and, for each core, a level mask
in which level k is set when the core has more than k eligible threads.
We make the choice twice in parallel, once as if the current offer is
taken and once as if it is not, and the descriptor handshake only
selects between the two results. The "taken" choice leaves the offered
thread out, moves its core down one level and starts the round-robin
after that core. Back-to-back dispatches therefore account for each
other exactly and never pick the same thread, while the loop from the
registers through the round-robin and back stays short.

Each choice runs the round-robin on every level mask at once and keeps
the result of the highest non-empty level. The levels are nested, so
that result is the round-robin among the cores with the most eligible
threads, and the search does not wait for the reductions that find the
top level.

Each round-robin search works on a vector of twice the core count: the
cores of the level that lie after the pointer in the low half, and all
cores of the level in the high half. The first set bit of this vector is
the grant, so no flag has to choose between the two halves. For example,
with cores 3 and 9 at the level and the pointer after core 5, the low
half holds core 9 and the high half cores 3 and 9, and the grant is
core 9. With the pointer after core 9 the low half is empty and the
grant is core 3. The first set bit comes from a prefix OR over the
vector, built as seven stages of two-input ORs (a Kogge-Stone prefix for
128 bits). Each stage is marked to be kept, so synthesis can neither
fold it into a chain nor share it between the eight searches (four
levels, two choices). The cores after the grant are the prefix of the
low half, or the prefix of the high half when the low half is empty.
The prefix bit at the top of the low half tells which one applies.

Which levels are non-empty is registered for the "kept" choice, so its
level select comes from flip-flops. The "taken" choice reduces each of
its levels directly, which is shallower than the last bit of the
prefix. The offered core and the cores after it are copied once per
level, and the "taken" choice at level k reads copy k, which keeps the
fan-out of each register low.

Issued dispatches wait in an eight-entry buffer until the tracker has
linked them and the dispatch bus has taken them. The next sequence
number and the epoch guard that belongs to it are held in registers of
their own, so the descriptor handshake only selects between register
values. The link handshake comes late in the cycle, at the end of the
tracker's domain lookup. It rotates a one-hot select of the entry to
send and is registered, and the buffer counts take it one cycle later.
None of this changes the timing at the dispatcher's ports.

A user sees the following rule, in which t is the cycle in which the
dispatcher takes the descriptor from its input queue. That is the cycle
after the descriptor's stream handshake when the queue was empty, and
the dispatch bus shows the dispatch from t + 5 at the earliest. For a
dispatch in cycle t, each core counts its threads that were eligible at
the start of cycle t - 1, less the thread dispatched in cycle t - 1, if
there was one. The dispatcher takes the core with the highest count.
Among cores with that count it takes the first one after the core of the
previous dispatch, in ascending order and wrapping from the last core to
core 0. After reset the search starts at core 0. Within the chosen core
it takes the lowest-numbered thread that was counted.

For example, suppose that at the start of cycle t - 1 cores 0 to 3 have
2, 4, 4 and 3 eligible threads, and the last dispatch, some cycles
earlier, went to core 1. A descriptor in cycle t goes to core 2, the
first core with four threads after core 1. A descriptor in cycle t + 1
then goes to core 1, because core 2 now counts three. A thread of
core 0 that returns to the pool in cycle t is not counted yet.

Because the choice is made a cycle ahead, changes to the pool reach it
one cycle later than they reach the pool itself.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - First dispatch that takes it into account
   * - A thread returns to the pool in cycle r
     - Cycle r + 2
   * - A ``THREAD_EN`` write clears a thread's bit, access phase in
       cycle w
     - Cycle w + 2 for the thread itself, which is not dispatched from
       then on. Its core's count drops from cycle w + 3.
   * - A ``THREAD_EN`` write sets a thread's bit, access phase in cycle w
     - Cycle w + 3
   * - Reset
     - The first choice is made from the reset value of the eligible
       register, which holds every thread, so thread 0 is on offer in
       the second cycle after reset.

An offer whose thread has been disabled since it was chosen is
withdrawn. The dispatcher then takes no descriptor in that cycle and
offers a new thread in the next, so a disable can cost one dispatch
slot. The same happens after reset when thread 0 is disabled. A thread
on offer stays in the pool until a descriptor takes it.

Thread table and domain lists
-----------------------------

The per-thread state that is read or compared in parallel is kept in
flops: domain, state (free, running, done, quarantined), next pointer,
head and tail flags, turn and passed flags, the stamp, the stamp of the
successor, the re-tag flag and target of a finished packet, and the
quarantine flags. Each
domain's packets in flight form a list through the next pointers in
dispatch order. The domain table holds the tail thread of each domain
with a valid bit. It is split into an even and an odd bank of 2,048
entries, each a one-read, one-write RAM, so that a dispatch and a re-tag
insertion can write in the same cycle when their domains differ in the
low bit. The heads need no RAM, because the head flag is kept per
thread.

The domain table is a hint that is checked against the thread table. Its
tail must be linked in that domain and carry the tail flag. A tail that
has left the domain means that the domain is empty. A tail that is still
in the domain but has lost the tail flag can only come from corruption,
and is handled like a parity error.

Back-to-back dispatches into one domain link at one per cycle, because
the tail read by a dispatch is forwarded from every dispatch and
insertion still in the pipeline for that domain, and the check takes a
dispatch that is still waiting for its thread-table write as the linked
tail. The writing stage checks the tail again against the threads
released or moved out since the check. If the tail has left, even in
the writing cycle itself, the new entry becomes the head of an empty
domain. The compare port counts a dispatch waiting for its write as the
head it will be.

A compare port matches the domain, stamp and successor stamp of every
thread against a query in two pipelined cycles. The re-tag inserter uses
it to find its insertion point and the flush uses it to find a domain's
head. A second query, answered in one cycle, tells whether a packet
older than a given stamp is in flight in a given domain, or has finished
with a re-tag into it that has not yet taken effect. The release engine
runs it on its next candidate (see Re-tag).

The stamp range is split into eight epochs by stamp bits [17:15]. The
dispatcher does not issue the first stamp of an epoch while any thread
of the epoch four behind it is still linked, so every live stamp lies
within 2\ :sup:`17` of the newest one and wrapped comparison stays
correct. An epoch is 32,768 stamps, so the stall needs a packet that
stays in flight for more than about 98,000 dispatches. With the
watchdog at its reset limit of 65,536 cycles a packet is normally
released long before that.

Details of the table, the forwarding and the compare port are in
:doc:`tracker`.

Release engine
--------------

Releasable threads (done, and the head of their domain) are flagged in a
256-bit mask, and the engine takes one per cycle, round-robin. After
releasing head H the engine reads H's next pointer. If that thread is
done, and has no re-tag or a re-tag that is released at once, it is
released in the next cycle without going back through the mask, so a
chain of finished packets in one domain retires at one per cycle. Only
an older pending re-tag into the successor's effective domain stops the
chain, and a successor whose re-tag needs the inserter goes through the
mask. A chain ends after
8 consecutive chained releases (``CHAIN_LIMIT``) in a cycle in which a
completing head, the mask or the flush could take the slot instead. Its
next packet, already done, goes back into the mask and takes its turn
with the others.

A head that the mask offers but that loses the slot to the chain or to
a completing head is offered again at once and then goes ahead of both,
also within the first 8 releases of a chain. With this rule every
finished head has a bound. While the arbiter is ready, a finished head
that no older pending re-tag into its domain holds back, whose release
does not wait for the re-tag inserter, and whose domain is not being
flushed leaves its list within 2 x NUM_THREADS + 8 cycles (520 cycles
at 256 threads), plus one cycle for every watchdog expiry and one for
every cycle in which the release engine holds a kept expiry in that
time.
The bound does not depend on ``CHAIN_LIMIT``.

A watchdog expiry preempts a chain. The expired head takes the next
slot, and the interrupted successor waits in the mask. In that slot the
engine releases both the expired head's synthesized drop and, if it is
done, the head's successor, which are read from separate RAMs. The two
releases go to the arbiter in one cycle, the drop first. A run of
back-to-back expiries therefore costs one slot each.

Releasing a packet hands one release to the arbiter, moves the head flag
and the ordered turn to its successor, and returns the thread to the
free pool. A quarantined thread is not returned (see Quarantine).

Re-tag
------

A completion can move its packet to another domain B. The move takes
effect when the packet reaches the head of its old domain A, so that
packets of one flow that move together keep their order. The packet is
then ordered in B by its dispatch stamp among the packets of B in flight
at that moment: behind every older one and ahead of every younger one.
A packet of B that was released before the move took effect is not held
back. A re-tag to the packet's own domain has no effect on order, but it
is still counted in ``CNT_RETAG``.

The release engine resolves a re-tag when the packet is its candidate.
It asks the one-cycle query whether B has an older packet in flight or
an older re-tag to B is pending. If not, the packet would be B's head, so it is released at once in its own
slot and B's list is not touched. If so, the engine hands the packet to
the re-tag inserter and moves on to A's next packet, so a re-tag costs
no release slot. The inserter links the packet into B at the point found
by the compare port. If it lands at B's head it becomes releasable, and
if it lands at B's tail the inserter writes B's domain-table entry.
Domain B is held from the compare to the write, two cycles unless the
write waits for the domain-table write buffer. Dispatches into B, the
release of B's packets and other insertions into B wait, so nothing
changes B between the compare and the write. If every older packet of B
has left by the time of the compare, the packet simply becomes B's head.

A packet that has completed with a re-tag to B but has not yet moved
holds back every younger packet of B. This closes the gap between its
completion and the move: without it, a younger packet of B could be
released while the re-tagged packet waits for its old domain. The
release engine's query is therefore, for a candidate C with stamp s and
effective domain E (the re-tag target if C re-tags, otherwise its own
domain): is there a packet in flight, older than s, that is either in
domain E while C re-tags, or done with a re-tag to E? If there is, C is
not released in this slot. A candidate without a re-tag stays in the
mask until the older re-tag has taken effect. A re-tag candidate goes to
the inserter instead, so that its old domain moves on at once. It is
placed in E by its stamp, and if it lands at E's head while an older
re-tag to E is still pending, it waits there. That older re-tag is placed
in front of it when it moves. A candidate waits only for older packets,
so the hold cannot deadlock.

For example, packets 11 and 14 are in domain A and packets 10 and 15 in
domain B (the numbers are sequence numbers), and packet 11 completes
with a re-tag to B while 10 is still running. From then on packet 15
cannot be released until packet 11 has moved, even if 15 has finished.
Packet 11 is A's head, so it moves at once into B between 10 and 15, and
B then releases 10, 11 and 15 in that order, while A goes on with 14.
Had packet 10 already been released, 11 would have found no older packet
of B and would have been released at once. Had packet 9 been the
running head of A instead, 11 would stay pending behind it. If packet
12, the head of domain C, then completed with a re-tag to B, 12 would
move into B at once and C would go on with its next packet, while B
would release 12 only after 11 had moved in front of it.

Ordering rules
--------------

These rules hold at the record stream and are what the scoreboard
checks. "Older" is by dispatch sequence number, and "leaves a domain"
means that the packet's records are handed over or that its re-tag takes
effect.

#. Dispatch order. The records of packets dispatched into one domain and
   released from it leave in dispatch order.
#. Head first. A packet leaves its domain only after every older packet
   of that domain has left it. A re-tag therefore takes effect at the
   head of the old domain, and no younger packet of the old domain is
   released before an older one has completed.
#. Re-tag order. A packet re-tagged to domain B has its records after
   those of every older packet of B that was in flight when the re-tag
   took effect and is released from B, and before those of every
   younger packet of B that was still in flight at that moment.
#. Re-tag hold. A record of packet Z in domain B comes after the records
   of every older packet X re-tagged to B whose completion handshake was
   in a strictly earlier cycle than Z's. A packet that expires counts as
   completed in its expiry cycle.
#. Domains are independent. Records of different domains may interleave
   in any order, and a domain that is waiting never holds back another.
#. Copies. The records of one packet are consecutive on the stream, in
   copy order 0 to n-1, with ``last`` on copy n-1. No record of another
   packet comes between them.
#. Exactly once. Every dispatched packet yields exactly its records (one
   for an enqueue, n for n copies) or exactly one drop record, never
   both and never more.

Rules 3 and 4 together say that, once a re-tag is known, it behaves as
if the packet had been dispatched into B at its original time, except
for packets of B that were released before the re-tag completed.

A flush is the one exception to rules 3 and 4. Flush drops do not wait
for a pending re-tag into their domain, because that re-tag waits for
the flush to end, so a packet re-tagged into a flushed domain can leave
after younger flush drops of that domain. Rules 1, 2, 5, 6 and 7 hold
through a flush.

Ordered turn
------------

Each domain has one ordered sequence that all 64 semaphores share. A
thread has its turn when every older thread of its domain has passed. A
thread passes on one of four events: a skip on the release channel, an
accepted completion, a watchdog expiry, or a revoke by a flush.
Releasing a semaphore that was granted in ordered mode does not pass the
turn, so a thread can take several ordered semaphores one after another
while it holds its turn and then skip or complete.

The tracker keeps a turn flag and a passed flag per thread. A new entry
gets the turn at once when its domain is empty, or when its predecessor
has the turn and has passed. The head always has the turn. A small turn
engine moves the turn one step along the list when a thread with the
turn passes. Whenever a release, a link or a re-tag insertion gives the
turn to a thread that has already passed, a new turn event is raised for
it, so the turn keeps moving. Each step of the turn engine checks again
that its thread is still in the same list with the same stamp and still
has the turn, and is dropped otherwise, because a thread can be released
and dispatched again before an old step is taken.

The turn reaches a thread a few cycles after the pass that frees it.
Say the last older thread of a domain passes in cycle p while the
tracker and the semaphore unit are otherwise idle. The next thread of
the domain then has its turn from cycle p + 4 after a completion or an
expiry (p + 3 when the release engine releases the completed thread as
the domain's head at once) and from p + 5 after a skip. A waiting
ordered request of that thread joins its queue four cycles after the
turn at the earliest (p + 8 after a completion or expiry, p + 9 after
a skip). Each older thread between the two that passed earlier and is
still listed adds up to two cycles, one step of the turn engine. The
engine takes one step per cycle for all domains, round-robin over the
threads that owe one, so under load a step can also wait for up to 255
steps of other threads.

The turn engine is described in :doc:`tracker`.

Ordered semaphores
------------------

The semaphore unit has 64 semaphores. Each has an owner and a waiter
queue, granted in queue order whenever the semaphore is free, with one
grant per cycle for the whole unit. The waiter queues are doubly linked
lists through per-thread pointers, so a request can be removed in one
step. The rules at the ports are these:

* An unordered request joins the semaphore's queue at once.
* An ordered request joins it when the requester has its turn, which
  may be at once or later. An ordered grant therefore never overtakes an
  older thread of the same domain that has not passed.
* An ordered request from a thread that has already passed gets
  ``GNT_ERR_REQUEST`` and changes no queue. Unordered requests are
  always allowed.
* A thread has at most one pending request, queued or waiting for its
  turn. A second one gets ``GNT_ERR_REQUEST`` and changes nothing.
  Holding several semaphores at once is allowed, but a request for a
  semaphore that the thread already holds also gets
  ``GNT_ERR_REQUEST``.
* Requests, releases and skips carry the 32-bit sequence number of the
  thread's packet, and the grant echoes it. A request from a thread that
  is not running, or whose low 18 bits do not match the thread's stamp,
  gets ``GNT_ERR_THREAD``. Such a release or skip is ignored and logged
  as ``ERR_SEM_STALE``.
* A release of a semaphore that the thread does not hold is ignored and
  logged as ``ERR_SEM_REQUEST``. Releasing a semaphore never passes the
  turn.
* A skip passes the turn. A skip from a thread whose ordered request is
  still waiting for its turn cancels that request with
  ``GNT_ERR_REQUEST``, because a younger thread may join once the skip
  has passed the turn. A request that has already joined its queue stays
  there. A skip from a thread that has already passed is ignored.
* When a thread completes, its held semaphores are released for it
  (counted in ``CNT_SEM_AUTO_RELEASE``) and its pending request is
  cancelled without a grant.
* When a thread expires or is revoked, its held semaphores are revoked
  (logged as ``ERR_SEM_REVOKE``) and its pending request is cancelled.
* A parity error on a semaphore's entry resets that semaphore. Its
  waiters get ``GNT_ERR_PARITY`` and the event is logged as
  ``ERR_PARITY_SEM``. A parity error on the sequence number stored for
  a request turns its grant into ``GNT_ERR_PARITY``, leaves the
  semaphore free and is logged the same way.

A thread that holds a semaphore and then waits for its ordered turn can
deadlock with an older thread of its domain that is waiting for that
semaphore, because each waits for the other. Software must not make an
ordered request while it holds a semaphore that an older thread of its
domain may request. The hardware does not detect this. The watchdog
breaks the deadlock when one of the two threads expires, at the cost of
that packet.

The full rules, the queue structure and the cycle of each decision are
in :doc:`semaphores`.

Enqueue arbiter
---------------

The tracker hands over one release per cycle, or two when an expired
head is paired with its successor. The arbiter keeps them in an
eight-entry release queue, expands copies in order, and packs the next
two records into each beat. A beat can hold the last copy of one packet
and the first record of the next. When the queue is empty and the
output register free, a release goes straight into the output register.
The output is held while ``m_enq_tready_i`` is low.

The tracker's valid and release data arrive late in the cycle, because
a release whose record fails its parity check is withheld. The arbiter
therefore keeps both away from any net that fans out widely. The count,
the ready flag and the pointers are made in advance from registers
alone, each moved by 0, 1 and 2 beyond what the queue itself hands to
the beat. For each offered release, a late test of its copy count tells
whether it leaves in this cycle's beat or stays in the queue. The valid
and that test then form three one-hot picks for the count (releases
that stay), three for the read pointer (releases that leave) and three
for the write pointer (releases taken), and each pick drives only a few
gates before the flops. The ready flag needs no copy count and follows
the number of releases taken. A release can leave in the beat only
while at most one entry is stored, and the count then stays far below
the limit whether it leaves or not. The control reads the head's copy
count through its own copy of the read pointer, because the data read
of the head loads that pointer with over a hundred gates.

The output records are packed in every cycle, also when there is
nothing to send, and the upper record of a one-record beat is cleared
at the output. The output beat is kept in two register pairs. One takes
the packed records in every cycle, and the other takes the beat as
shown in that cycle. A flop that takes "output register free"
(``m_enq_tready_i`` high or no valid beat) selects the first pair in
the next cycle and the second otherwise. The port's ready, which
arrives late, then drives that flop and the few control flops, and no
enable of the wide data. When a release of several copies goes straight
into the beat, its second copy is the upper record. Choosing 64 bits
with its late copy count would put that count on a wide net, so the
upper record of the first pair is then built at the output from the
lower one, with the queue, copy and last fields held in a few registers
beside it. The two queue entries at the write pointer are written in
every cycle in which the arbiter is ready, because they are always free
then, and the valid only moves the write pointer. The data lines carry
no meaning while ``m_enq_tvalid_o`` is low.

Backpressure stops only the output. Completions keep being accepted on
both ports, and dispatch continues while threads are free. The release
engine waits only when the release queue cannot take two more releases,
which at 10% random backpressure is rare enough to sustain 0.95 records
per cycle.

Errors and recovery
-------------------

Completion classification
~~~~~~~~~~~~~~~~~~~~~~~~~

A completion is checked against the port that carries its thread, the
thread's state, and the thread's stamp (the low 18 bits of ``seq``).
The first row that matches decides.

.. list-table::
   :header-rows: 1
   :widths: 18 16 12 16 38

   * - Port
     - Thread state
     - Stamp
     - Result
     - Effect
   * - not the thread's port
     - any
     - any
     - wrong port
     - Dropped, ``ERR_WRONG_PORT`` logged. No record.
   * - thread's port
     - running
     - matches
     - accepted
     - Record written, thread done and passed.
   * - thread's port
     - done
     - matches
     - duplicate
     - Dropped, ``ERR_DUPLICATE`` logged. No record.
   * - thread's port
     - quarantined
     - matches
     - late
     - Dropped, ``ERR_LATE`` logged, release flag of the quarantine
       set. No record.
   * - thread's port
     - free, or any state with a stamp mismatch
     - any
     - unknown
     - Dropped, ``ERR_UNKNOWN`` logged. No record.

The classification uses the thread's state in the cycle after the
handshake. The port, the stamp and the running state are therefore
exact at the ports, but the moment at which a done or quarantined thread
returns to the pool is not. A done thread returns when its release is
handed to the enqueue arbiter, and its record can then wait in the
arbiter's queue behind backpressure. A quarantined thread returns once
its drop has been handed over and its late completion or register
release has arrived. So a second completion of a done thread is either a
duplicate or unknown, and a second late completion of a quarantined
thread is either late or unknown, depending on that hidden moment. Both
kinds drop the completion without a record, change no state, and log
the same thread and domain, so software can treat them alike. A
completion whose handshake comes after the cycle in which the packet's
first record (or its drop) was taken on the record stream, and for a
quarantined thread also after its first late completion or register
release, always finds the thread free and is unknown.

An accepted completion whose outcome is malformed (see the outcome
rules in :doc:`interface`) is still accepted. Its packet is released in
order as one drop record with status ``REC_DROP_MALFORMED``, and
``ERR_MALFORMED`` is logged. Its re-tag is ignored, because the fields of
a malformed completion cannot be trusted, and the packet is released
from its own domain.

Watchdog
~~~~~~~~

Every thread has a watchdog that runs from its dispatch handshake to its
completion handshake, against ``WDOG_LIMIT`` (a cycle count of 20 bits,
where 0 disables it). Each thread keeps the value of a free-running
cycle counter at its dispatch, so threads time from their own dispatch
cycle rather than a shared tick, and all 256 are compared with the limit
in every cycle. With a constant limit L, a thread dispatched in cycle D
expires in cycle D + max(L, 3). For example, a thread dispatched in
cycle 100 with a limit of 40 expires in cycle 140.

The exact rule covers changes of the limit. Let L(x) be the limit in
effect in cycle x. A thread becomes due in the first cycle x with
x >= D + 3, L(x - 3) not 0 and x - D >= L(x - 3), as long as it has not
completed, expired or been dispatched again. Once due it stays due. In
every cycle the lowest-numbered due thread expires, and that cycle is
its expiry cycle. The end of a completed thread reaches the watchdog
three cycles after its completion handshake (the tracker sends it two
cycles after, and the watchdog registers it). If that end or a new
dispatch of the lowest due thread comes in the same cycle, no thread
expires in that cycle. It follows that lowering the limit never skips
an expiry, that threads which become due together after the limit is
lowered expire one per cycle in thread order, that a raised limit
applies to threads not yet due, and that setting the limit to 0 stops
new expiries but not those already due. A thread that stays
in flight for more than 2\ :sup:`20` cycles while the watchdog is
disabled becomes due as soon as a limit is set.

A thread stays a candidate until its end reaches the watchdog, so a
thread that completed in the cycle of its slot or up to two cycles
before still takes that slot. The tracker then drops the expiry,
because the completion came first (see Expiry meets completion), and no
other thread expires in that cycle. For example, threads 3 and 9 are both due and
thread 3 completes in cycle 100. Thread 3 takes the slot of cycle 100,
where its expiry is dropped, and thread 9 expires in cycle 101. Had
thread 3 completed in cycle 97, its end would reach the watchdog in
cycle 100, nothing would expire in that cycle, and thread 9 would again
expire in cycle 101.

On expiry the thread is quarantined and its packet becomes a
synthesized drop, whose handle and length come from the context RAM.
The thread passes its turn, its semaphores are revoked and its pending
request cancelled, and ``ERR_TIMEOUT`` is logged. The drop is released in
order like any other record, with status ``REC_DROP_TIMEOUT``. If the
successor of an expired head has completed without a re-tag when the
head expires, it is released within 16 cycles of the expiry under any
load, while the arbiter is ready and no older re-tag into its domain is
pending. To keep this bound, a re-tag into the domain of an expiry
waits for the inserter until the expiry has been released. Only this first successor is bounded, because the run of
finished packets behind a hung head can hold up to NUM_THREADS - 1 of
them, and they leave at one per cycle at best.

Expiry meets completion
~~~~~~~~~~~~~~~~~~~~~~~

The expiry and the completion intake meet in one state-update stage of
the tracker. An expiry in cycle E is applied only if the thread is still
running with the expiry's stamp and no completion of that thread with a
handshake in cycle E or earlier is in the pipeline. The completion
wins: it is accepted as usual, no drop is synthesized and nothing is
logged for the expiry. A completion with its handshake in cycle E + 1 or
later finds the thread quarantined and is late.

Revoke
~~~~~~

A flush revokes every entry of its domain that is still running. A
revoked thread passes its turn, loses its semaphores and pending
request, and is quarantined as for a timeout. Its record is a drop with
the flush status.

Revoke meets completion
~~~~~~~~~~~~~~~~~~~~~~~

The flush revokes a running entry in cycle R, the cycle in which the
release engine releases its drop. The revoke meets the completion
intake in the same state-update stage as an expiry does, and the
completion wins in the same way. The revoke is applied only if no
completion of that thread with a handshake in cycle R - 1 or earlier is
in the pipeline. Such a completion is accepted as usual and nothing is
logged for it. The entry still leaves as a flush drop in list order,
because the flush has already taken it, and the thread returns to the
pool as soon as that drop is handed to the arbiter. The drop's handle
and length are chosen when the flush takes the entry, at least two
cycles before R, so after a completion that close to R the drop carries
the values of the dispatch rather than those of the completion.

A completion with its handshake in cycle R or later finds the thread
quarantined. It is late, ``ERR_LATE`` is logged, and the thread returns
to the pool once its drop is out. For example, if the flush releases
thread 6 in cycle 100, a completion of thread 6 taken in cycle 99 is
accepted and thread 6 returns to the pool with its drop, while one
taken in cycle 100 is late.

Quarantine
~~~~~~~~~~

A thread that has expired or been revoked is quarantined. It carries two
flags: its drop has been released, and its late completion has arrived
or software has released it through ``QUAR_RELEASE``. It rejoins the
free pool only when both are set. Until its drop is out the thread is
still linked in its domain, so returning it earlier would let a new
dispatch take over its list entry. Until its late completion arrives,
its core may still be running the old packet. A register release of a
thread that is not quarantined is ignored. ``QUAR_STATUS`` and
``QUAR_COUNT`` show the quarantined threads.

Parity and flush
~~~~~~~~~~~~~~~~

Every tracker and semaphore RAM carries one parity bit per entry,
computed on write and checked on read. The tracker RAMs are the two
domain-table banks, the two record RAMs and the context RAM. The
semaphore table is kept in flops and every entry is checked in every
cycle. The semaphore unit's sequence RAM is checked when a grant reads
it.

A parity error in a domain's table entry, in the record of a domain's
head, or an inconsistent tail, flushes that domain. The tracker finds
the domain's head through the compare port and releases every entry of
the domain in list order as a drop with status ``REC_DROP_FLUSH``.
Entries still running are revoked. Dispatches and re-tags into the
domain wait until the flush is over, and the table entry is then
rewritten as empty. The flush takes release slots like any other domain,
so other domains keep moving. One domain is flushed at a time, and a
second flush waits for the first. The error kind of the cause is logged
when the flush starts, and ``ERR_FLUSH`` when the table entry has been
cleared. A further parity error in a domain that is already being
flushed is not logged again.

A done entry keeps the handle and length of its completion in its flush
drop, unless its record failed parity. A running or quarantined entry
gets the handle and length it was dispatched with. A running entry is
revoked as it is released, so its quarantine already has its drop and
waits only for the late completion or a register release.

A parity error in the context RAM while a synthesized drop is read sends
that drop with status ``REC_DROP_FLUSH`` and logs
``ERR_PARITY_CONTEXT``. The domain is not flushed, because its list is
intact.

Error log, counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every error event goes to three places. It is counted in the counter of
its kind (``CNT_ERR``), it sets the interrupt status bit of its kind,
and it is written to a 32-entry log that software reads through
``ERRLOG_DATA`` and ``ERRLOG_POP``. Up to two entries are written per
cycle, in a fixed order of their sources. An event that is not logged,
because the log is full or two others came first in its cycle, is still
counted and sets the sticky overflow flag. ``irq_o`` is high while any
enabled status bit is set. The error kinds and the entry
format are listed in :doc:`interface`.

Reset and initialization
------------------------

There is one clock domain and one reset. Asserting ``rst_ni`` resets
every unit at once, the register logic included. Its release is
synchronized over two clock edges, and the block leaves reset on the
second rising edge after ``rst_ni`` rises. A reset has these effects:

* Every packet in flight is forgotten, and no record is sent for it.
  The core cluster and the queue manager must be reset with the block.
* The free pool holds all 256 threads, the sequence number restarts at
  0, every semaphore is free with an empty queue, and the error log is
  empty.
* Every register returns to its reset value, counters included.

After reset the tracker initializes the domain table, both banks in
parallel, over 2,048 cycles. ``STATUS.INIT_DONE`` is set 2,050 cycles
after the block leaves reset.

No port accepts a transfer while the logic behind it is in reset or the
domain table is initializing. The stream ports, completion ports and
semaphore request and release channels keep their ready low, and the
dispatch bus, grant channel and record stream keep their valid low.
``apb_pready_o`` is low while the register logic is in reset and in
the first cycle after the block leaves reset.

An APB access whose setup phase falls before the block leaves reset is
held with wait states. ``apb_pready_o`` is low in the first cycle out of
reset, and the access completes in the second with reset values
(``STATUS`` reads 0 while the table initializes). This is the only case
in which the block inserts wait states. Registers accept every access
while the domain table initializes. A descriptor, completion or
semaphore message offered in the first cycle after reset is held by its
source, as the handshake requires, and taken once ``INIT_DONE`` is set.
A completion or semaphore message taken then finds no running thread. A
completion is logged as ``ERR_UNKNOWN``, a request is answered with
``GNT_ERR_THREAD`` and a release or skip is logged as ``ERR_SEM_STALE``.

Builds
------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - Ingress build
     - Egress build
   * - Queues
     - 64
     - 256
   * - Copies per packet
     - 1
     - 1 to 8
   * - ``OP_COPIES``
     - malformed
     - accepted
   * - Queue numbers 64 to 255
     - malformed
     - accepted
   * - Record RAM entry
     - 57 bits
     - 117 bits
   * - ``BUILD`` register
     - 0x0040_0100
     - 0x0100_0801

Both builds have the same ports and registers. The build is chosen by
the ``BUILD`` parameter of ``adc_top`` and has its own file list in
``rtl/``.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 20 30 14 18 18

   * - Memory
     - Entries x bits, before parity
     - Ports
     - Written by
     - Read by
   * - Domain table
     - 2 banks x 2,048 x 9 (tail 8, valid 1)
     - 1R1W each
     - dispatch, re-tag, flush, initialization
     - dispatch
   * - Record RAM
     - 2 x 128 x 57 (ingress) or 117 (egress)
     - 1R1W each
     - completion port
     - release engine
   * - Context RAM
     - 256 x 46 (handle 32, length 14)
     - 1R1W
     - dispatch
     - release engine
   * - Semaphore table
     - 64 x 26 (owner, queue head and tail, two valid bits)
     - flops
     - semaphore unit
     - semaphore unit
   * - Sequence RAM
     - 256 x 32 (sequence number of each thread's pending request)
     - 1R1W
     - semaphore request check
     - semaphore grant

Arrays over 4,096 bits are mapped onto the ASAP7 ``fakeregfile_128x64``
macros, packing several entries per word with the write mask, so every
tracker RAM is a macro. In the simulation model of the macro, a write on
a rising ``wclk`` with ``wen_in`` high stores the bits whose
``wmask_in`` bit is 1, a read on a rising ``rclk`` with ``ren_in`` high
registers the word on ``rdata_out``, which holds it until the next read,
and a read and a write of one word on the same edge return the old word.
The sequence RAM takes two macros, one entry per word, because an entry
of 33 bits with its parity does not fit twice in 64 bits. The semaphore
table is read in full every cycle and is kept in flops with its own
parity bit per entry.

Targets
-------

Each target is measured by a top-level test, and the measured figures
are reported in the README.

.. list-table::
   :header-rows: 1
   :widths: 20 50 12 18

   * - Target
     - Measured as
     - Limit
     - Make target
   * - Throughput
     - Records accepted per cycle over a long window with all 256 threads
       busy, random completion order, unicast outcomes, and
       ``m_enq_tready_i`` low on a random 10% of cycles. The same run
       with 10% re-tags and 10% drops reports its figure too.
     - 0.95 per cycle
     - ``make test``
   * - Enqueue latency
     - For every packet, the cycles from the completion handshake of its
       last predecessor (or its own, if later) to the handshake of its
       first record, at no backpressure with the release engine
       otherwise idle. The k-th finished packet of a chain released by
       one completion is measured against 4 + (k - 1).
     - 4 cycles
     - ``make test``
   * - Recovery after expiry
     - Cycles from a watchdog expiry to the beat of the first released
       successor, at no backpressure, for a single expiry, an expiry
       during a long chain in another domain, and a run of back-to-back
       expiries.
     - 16 cycles
     - ``make test``
   * - Correctness
     - Order violations, lost and duplicated packets, checked by the
       scoreboard against the reference model over one million packets
       with every outcome, hangs and backpressure.
     - 0
     - ``make test`` (shorter runs), ``make test-long``

Model checking
--------------

The ordering protocol was model-checked in Murphi before the tracker and
semaphore RTL was written, and ``make model`` runs the models. Both
passed before the retry of a lost mask candidate was added to the
pipeline model, and the run since then stopped at its time limit (see
the known issues). They run at the smallest size at which requests
collide.

The message model has three threads, one domain and one semaphore. It
covers the exchange between cores, tracker and semaphore unit:
dispatch, completion, expiry, semaphore requests, releases, skips and
grants, quarantine and register release, with every message carrying
its sequence number. A message that no state expects is an error. It
checks that no two running threads own one semaphore, that an ordered
grant goes only to a thread whose older domain mates have all passed,
that records leave in dispatch order, that every packet gives exactly
one record set before its thread is freed, and that every packet can
drain.

The pipeline model has three threads and two domains and follows the
tracker cycle by cycle with all its tables: the domain-table read and
later write with its forwarding and write buffer, the dispatch link,
the state update where completion and expiry meet, release selection
with its one-cycle query, chaining, the chain limit, the retry of a
lost mask candidate and expiry pairing,
the re-tag inserter with its hold, and the turn engine. It checks the
list structure (every packet in exactly one list, in stamp order, with
consistent head, tail and table entries), record order including the
re-tag rules, exactly-once delivery, that the turn is never ahead of an
older thread that has not passed and reaches every waiting thread, and
that a draining tracker releases a packet or frees a thread at least
every 16 cycles.

To stay small, both models leave out parity errors and the flush,
record contents and reset, which the directed tests cover. The message
model has no re-tag and lets a core have one request outstanding at a
time. The pipeline model has no semaphore unit (a skip is an input and
the turn flags are checked directly), puts both domains in one table
bank so that every re-tag write meets the dispatch writes, takes at most
two inputs per cycle, uses a chain limit of 1 and a stamp range of 6,
and does not check the latency targets. The state counts and run times
are given with the models, in Murphi models of the order tracker,
section Sizes and results.

The models found three cases that the plan did not settle. Each is now a
rule of this specification:

* A thread that requests a semaphore it already holds would wait behind
  its own lock until its watchdog expired. Such a request now gets
  ``GNT_ERR_REQUEST``, is logged as ``ERR_SEM_REQUEST`` and changes no
  queue, like a second pending request (test
  ``murphi_c1_double_request``).
* A thread that software releases from quarantine while its drop is
  still queued, and whose late completion then arrives, was left
  undefined. The late completion matches the thread's stamp and is
  counted as late with no other effect. The thread returns to the pool
  a single time, when its drop is released. If the thread has been
  dispatched again by then, the stamp no longer matches and the
  completion is unknown (test ``murphi_c2_late_after_release``).
* A head that the one-cycle query holds back (behind an older pending
  re-tag into its domain) was picked again in every cycle by a fixed
  priority pick, and the re-tag it waited for was never picked, so the
  tracker stopped. The release mask must be served round-robin with the
  pointer moving past a blocked pick. The tracker goes further and parks
  a held-back head outside the mask until a pending re-tag goes away.

Writing the pipeline model also settled rules that the plan leaves
open:

* A quarantined thread leaves for the pool in the cycle after both of its
  flags are set, judged from the flags alone, because the release and
  the state update can set one each in the same cycle.
* A stage that gives the turn to a thread (head move, turn step,
  insertion) raises a new turn event if that thread has passed or passes
  in the same cycle. Without the second case the turn stops at a thread
  that passes in the cycle it gets the turn.
* The dispatch link takes the new entry's turn from its predecessor's
  turn and passed flags as they stand in its check. A change to them in
  the check cycle or the write cycle is carried on by the predecessor's
  own turn event.
* A link that waits on a hold or on the write buffer keeps its tail up
  to date from every write to its domain.
* The link leaves out the threads that the release stage releases or
  moves in the cycle of its table write. The one-cycle query counts
  them, which can only hold a candidate back once or send a re-tag
  through the inserter.
* An expiry pairing runs the query on the successor's stamp. If it holds
  the successor back, the expired head goes through the mask on its own.
* Selection sees a thread as finished from the state update of the same
  cycle, which the four-cycle latency needs. The query uses the stored
  flags, which is safe because a re-tag applied in that cycle completed
  no earlier than the candidate.

Each rule of the design was also removed from a copy of a model to show
that the checker then fails, which confirms that the models can see
each hazard. The failing runs cover the link check against a release in
the link cycle, the tail update of a waiting link, the hold of the
re-tag target, the turn events on hand-over, the sequence number check
of semaphore messages, the query leaving out released threads, the
watchdog running until the completion handshake, the re-tag hold of
younger packets, the quarantine wait for the drop, and the round-robin
mask. The verification plan, section Model cases, pairs each of them
with its directed test. The two rules added with the delayed link write
were removed the same way. Without the compare port's view of a link
still waiting for its write, the pipeline model finds a head that is
not the oldest of its domain (``tb_trk link_retag``). Without the
write stage's check of a tail that leaves in the same cycle, it finds a
listed thread with no predecessor that is not a head
(``tb_trk link_head_gone``).

The pipeline model was written from the plan's timing. The RTL adds
one cycle to the mask path of the release engine (pick, then query and
RAM read, then commit) to meet the clock, gives each candidate source
its own short query for the successor, chains a successor that re-tags
only when it is released at once, and starts the hold of the re-tag
target one cycle after the
release that hands the packet over. These change when a packet leaves
but not the order, and the tracker chapter gives the RTL timing.

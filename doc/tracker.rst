Order tracker
=============

The order tracker (``adc_trk``) keeps every packet in flight in a list
per domain, takes the completions from both ports, and releases the
packets to the enqueue arbiter in list order at one per cycle. Its state
is a thread table in flops, a domain table of tails in two RAM banks,
one record RAM per completion port and a context RAM. Around that state
sit four pipelines (dispatch link, completion intake, release engine
and re-tag inserter), the turn engine for ordered semaphores, the flush
after a parity error, and quarantine.

This chapter is written for the engineer who maintains or verifies the
tracker. It gives every table field, every pipeline stage with its
cycle, and the rules on which the unit testbench and the reference
model rely.

Sub-modules
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ``adc_trk``
     - Wiring, the record and context RAMs, status outputs.
   * - ``adc_trk_pkg``
     - Internal types: thread table entry, events between sub-modules.
   * - ``adc_trk_tab``
     - Thread table flops and their next-state logic, derived masks
       (releasable, pending re-tag, epochs), counts.
   * - ``adc_trk_dom``
     - Domain table banks, the dispatch link pipeline with forwarding,
       the side-write buffer.
   * - ``adc_trk_dom_look``
     - Copies of the linking domain and the thread-table checks of every
       tail source of the link.
   * - ``adc_trk_dom_write``
     - Bank initialization and the write ports of both banks.
   * - ``adc_trk_cmp``
     - Completion intake of one port: classification, outcome check,
       record write. Instantiated twice.
   * - ``adc_trk_qry``
     - The one-cycle query. Instantiated for each direct source and the
       shared path in ``adc_trk_rel``, and for the successor of each
       source in ``adc_trk_chain``.
   * - ``adc_trk_cand``
     - Candidate registers of the release engine with the one-hot copies
       of their threads, their successor copies (thread in binary and
       one-hot, stamp and re-tag), the per-group copies of their valid
       bits, the copies of the retry flag and of the pick's expiry flag,
       and the loading of the direct registers.
   * - ``adc_trk_rel``
     - Release engine: queries of the candidates, the commit expected
       from flops, shared-path commit register, RAM reads.
   * - ``adc_trk_chain``
     - Chain lookup: each source's successor read through its one-hot
       copy, the short queries of the successors, the expiry pair, and
       the next state of the chain register.
   * - ``adc_trk_pick``
     - Loading of the shared path: expiry, flush step, the grouped
       round-robin pick of the releasable mask with its pointer, and its
       retry.
   * - ``adc_trk_slot``
     - Choice of the commit's slot: the source picked for each case of
       the shared path's and the chain's holds and record parity, and a
       copy of the source select for each group of its consumers.
   * - ``adc_trk_commit``
     - Commit of the release engine: release contents of every source,
       the offers to the enqueue stage, list update, parking, output
       skid buffer.
   * - ``adc_trk_rtg``
     - Compare port and re-tag inserter.
   * - ``adc_trk_turn``
     - Turn engine.
   * - ``adc_trk_flush``
     - Flush of one domain after a parity or tail error.

Data structures
---------------

Thread table
~~~~~~~~~~~~

Each of the 256 threads has one entry in flops, because the release
engine, the queries and the compare port read every entry in parallel.
An entry is 84 bits, so the table is about 21,500 flops.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``state``
     - 2
     - Free, running, done or quarantined (``thread_state_e``).
   * - ``linked``
     - 1
     - The entry is in a domain list. Set at link and at insertion,
       cleared when the packet is released or moves to the inserter.
   * - ``domain``
     - 12
     - Domain of the list that holds the entry.
   * - ``stamp``
     - 18
     - Low 18 bits of the dispatch sequence number.
   * - ``cls``
     - 2
     - Descriptor class, copied into the release.
   * - ``next``, ``next_valid``
     - 8 + 1
     - Successor in the list.
   * - ``succ_stamp``
     - 18
     - Stamp of the successor, written together with ``next``.
   * - ``head``, ``tail``
     - 1 + 1
     - First and last entry of the list.
   * - ``passed``, ``turn``
     - 1 + 1
     - The thread has passed its ordered turn, and it holds the turn.
   * - ``turn_pending``
     - 1
     - A turn step is owed for this entry (see Turn engine).
   * - ``retag``, ``retag_domain``
     - 1 + 12
     - The packet completed with a re-tag that has not yet taken effect.
   * - ``synth``
     - 1
     - The release is a drop built from the context RAM (expired or
       revoked thread).
   * - ``dropped``, ``freed``
     - 1 + 1
     - Quarantine flags: the drop has been released, and the late
       completion or a register release has arrived.
   * - ``parked``
     - 1
     - The query held this head back. It leaves the releasable mask until
       a pending re-tag goes away.

A thread is in flight while it is linked or sits in the re-tag inserter.
The entry is the only per-packet state that the release engine needs
besides the RAMs, and no field is ever found by following a pointer
through more than one entry in a cycle.

Domain table
~~~~~~~~~~~~

The domain table holds the tail of every domain. It is split by the low
bit of the domain into two banks of 2,048 entries, each an
``adc_ram_1r1w`` of 9 data bits (valid and tail thread) plus parity.
After reset a counter writes every entry of both banks as empty, one
entry per bank per cycle, and ``init_done_o`` rises 2,050 cycles after
reset, two cycles after the last write has been decided. The completion
ports and the link port are not ready before that.

Only the link pipeline reads the table. Three writers share the write
port of a bank: the link stage, the side port (re-tag inserter and
flush) and the initialization counter. The write port is registered, so
a write reaches the RAM one cycle after it is decided. This keeps the
late link decision away from the macro's write pins.

The link's write has no register of its own. A link that writes in L1
is in L2 in the next cycle, so the port takes the address and the tail
from the L2 registers whenever L2 holds a link of its bank. The port
registers hold only the side or initialization write, which is decided
from flops as if the link did not write, and L2 overrides it. The stall
of L1, which comes from the table's read data late in the cycle, then
only decides the load of the L2 registers and no longer reaches the
write port's address and data.

Record and context RAMs
~~~~~~~~~~~~~~~~~~~~~~~

Each completion port writes its own record RAM of 128 entries, indexed
by the low seven bits of the thread. The record is stored already
resolved, so that the release engine only copies it into the release.
The context RAM holds the handle and length of each thread from the
dispatch, for drops that the tracker builds itself.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 52

   * - RAM
     - Ingress entry
     - Egress entry
     - Layout, high bits first
   * - Record RAM, 2 x 128
     - 57 + 1
     - 117 + 1
     - queues (8 ingress, 64 egress), copies (4, egress only), status
       3, length 14, handle 32
   * - Context RAM, 256
     - 46 + 1
     - 46 + 1
     - length 14, handle 32
   * - Domain table, 2 x 2,048
     - 9 + 1
     - 9 + 1
     - valid 1, tail 8

The domain table and the egress record RAMs are above 4,096 bits and map
onto ``fakeregfile_128x64`` macros in synthesis. The ingress record RAMs
and the context RAM map too (7,424 and 12,032 bits). The parity bit of
every read is checked in the cycle the data is used.

Dispatch link
-------------

The dispatcher offers one link request per cycle on ``link_i``. The
link pipeline checks the request in L1 and writes it in L2, so the
write into the 256 thread-table entries starts at a register rather
than at the domain table's read data.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - L0
     - Handshake. The domain-table bank of the request's domain is read.
   * - L1
     - The tail is resolved and checked against the thread table, and
       the stall is decided. A link that goes on decides its write of
       the domain table and is registered for L2 with its tail, whether
       the tail is valid, and the tail's turn.
   * - L2
     - The new entry and its predecessor are written into the thread
       table, and the context RAM is written. L2 never stalls.
   * - L3
     - ``linked_valid_o`` pulses with the thread, and the table shows the
       new entry. The dispatcher presents the dispatch from the next
       cycle on, four cycles after the handshake.

The RAM returns old data when it is read in the cycle it is written,
and a write reaches the RAM one cycle after its decision. L1 therefore
resolves the tail from the newest of four places: the side-write buffer
(a re-tag or flush write that has not been decided yet), the write
decided in the previous cycle (in the registered port now), the write
that the port made in the previous cycle, and the RAM data. For example,
dispatches into domain 7 are taken in cycles 10 and 11. The first is in
L1 in cycle 11 and decides its write as tail, which the RAM takes in
cycle 12, and the table entry is written in its L2 in cycle 12. The
second is in L1 in cycle 12, finds the first in the registered write
port and links behind it in cycle 13.

The tail found is checked against the thread table. To keep the lookup
off the choice of the source, L1 checks the tail of each of the four
places in parallel and then picks the result of the newest one. The
three places that exist once per bank are checked in both banks, and
the bank of the linking domain only picks among the results, so the
bank select does not sit ahead of the 256-entry lookup. The write
decided in the previous cycle is split by its writer. When it is the
link now in L2, the domains of L1 and L2 are equal and the tail is the
thread in L2, whose check is known without a lookup (see below), so
only the other writers' registered write is looked up.

The choice of the source is made one cycle ahead and kept in a one-hot
register, together with whether the domains of L1 and L2 match. The
next L1 is either the request on the link port or the link that stays
in L1, so every domain compare of the choice is made for both, and the
fire of L0 and L1 only picks between the two results in front of the
register. The select then reaches the wide multiplexer of the checked
results from a flop, and the compares of 12-bit domains stay off the
stall. Only the side-write buffer ranks above the link in L2, so the
other places are chosen only while the domains of L1 and L2 differ, and
only the buffer's tail is compared with the thread in L2. This keeps
that compare off the RAM data. The linking domain is also held in eight
copies beside L1, each compared with an eighth of the thread table, so
that no single register drives all 256 compares. The data registers of
L2 load whenever L1 holds a link and only the valid bit of L2 waits for
the stall, which is safe because every reader of L2 qualifies it with
that bit.

The stall has an early part and a late one. The early part is a valid
L1 whose domain is held, and it comes from flops and the hold ports.
The late part is the tail check, a parity error or a corrupt tail,
which comes from the RAM read data through the thread-table lookup at
the end of the cycle. Every register behind the stall is therefore
computed twice from the early terms, once for a good tail and once for
a bad one, and the tail check only picks between the two results at the
last gate. With a bad tail L1 stalls whenever it holds a link, so L0
takes a request only into an empty L1. For example, the select register
takes the choice for a link that goes on or the choice for a link that
stays in L1, and both are ready long before the check. The check is
made per source from one mask that marks every thread linked in the
linking domain without the tail flag, so that it needs a single lookup.
It reaches its loads through separate copies, which synthesis keeps
apart: one for the select and valid registers, one for each bank's read
port, one for ``link_ready_o``, one for the flush request, and one for
each load enable of L1. L1 loads in four slices and the eight domain
copies each load on their own, so that no enable drives more than 22
flops.

The bank read port also takes the tail check as its last select. A
stalled L1 reads its own entry again and a free L1 passes the next
request's read. The enable and address for both outcomes are prepared
from the request and from flops. The tail is valid
when the thread is linked, belongs to the domain and has the tail flag.
A tail that is not linked in the domain has left it, so the new entry
becomes the head of an empty domain. A tail that is linked in the
domain but lacks the tail flag can only come from corruption. L1 then
raises ``ERR_TAIL`` and asks for a flush, as it does on a parity error
of the table entry (``ERR_PARITY_DOMAIN``).

In the example above the first entry is not in the thread table yet
while the second is in L1. A tail that is the thread in L2, in the same
domain, is therefore taken as linked in the domain with the tail flag,
and without the turn, because that is how L2 writes it. Nothing else
can change an entry in L2, because its thread does not run before the
dispatch, so this bypass is exact.

L2 writes the new entry as running and linked, with the tail flag. It
takes the tail found by L1 unless the tail has left since. A tail
released or moved to the inserter in the L1 cycle is already unlinked
in the table when L2 starts, and one that leaves in L2 itself shows in
the commit's unlink. When the tail stayed, the new entry gets the turn
if the tail had the turn and had passed in L1. Otherwise the new entry
is written as the head with the turn. The old tail gets the new entry
as its successor and loses the tail flag whenever it is still linked at
the start of L2, even if it leaves in L2 itself. No one reads the
successor of an entry that is not linked, and this way the commit's
unlink, which comes late in the cycle, only decides two bits of the new
entry. L2 does not compare the tail's domain again. A thread that was
linked in the domain in L1 and is still linked in L2 is still in that
domain. A thread changes its domain only through the inserter, which
writes it two cycles after it left its list at the earliest, and a
thread that left for the pool is linked again only through the
dispatcher and a new link.

L1 stalls, and ``link_ready_o`` is low, in these cases:

* The domain is held by the re-tag inserter or by a flush. L1 reads the
  table again in every stalled cycle, so it sees the write made when the
  hold ends.
* The table entry failed parity or the tail check, until the flush of
  the domain is over. The domain is empty then and the entry becomes its
  head.

``link_ready_o`` is also low before initialization is done, and for one
cycle when the side-write buffer has waited a cycle for its bank (see
below). The stall does not depend on the commit of the same cycle, so
neither ``link_ready_o`` nor the write port waits for the commit
decision.

Link in flight
~~~~~~~~~~~~~~

A link spends one cycle in L2 after its check, and the rest of the
tracker only sees the thread table. These are the cases where that
matters.

Commit and chain
   A tail whose successor is still in L2 is flagged as tail, so its
   commit moves no head and its successor lookup finds nothing. L2 then
   makes the new entry the head, as above. No chain is lost, because the
   new entry runs and could not be chained.

Turn
   L1 takes the new entry's turn from the tail's turn and passed flags.
   A change of them in L1 or L2 is carried on by the tail's turn step,
   which runs at least two cycles after the change (pick, then step),
   when the table holds the new entry as the tail's successor. A step
   that runs in L1 or L2 finds no successor and does nothing. It belongs
   to a change that L1 has already seen, so the new entry got the turn
   from L1. The tail keeps its own turn flag, as after every step, and
   because it has passed, the semaphore unit takes no ordered request
   from it.

Compare port
   The inserter's hold starts the cycle after the commit that hands the
   packet over, so a link into B can be in L1 in the hand-over cycle and
   in L2 while I0 matches B. The new entry is younger than the re-tagged
   packet X, so it is never X's predecessor, and I1 reads the
   predecessor's successor from the table, which holds the new entry by
   then. If B has no head in the table, though, I0 would find none and
   I1 would make X the head and tail of B beside the new entry. The
   compare port therefore also counts the link in L2 as B's head when it
   becomes the head (``flight_o``). This answer leaves out the commit of
   the same cycle, which is exact because B is held in I0 and none of
   its packets commits.

Flush
   A flush can start while a link of its domain is in L2. Its hold stops
   the next link in L1, and it searches for the head in the cycle after
   the hold starts at the earliest, when L2 has written the new entry,
   so the new entry is flushed with the rest of the domain.

Expiry of the linking thread
   The thread's state stays free until L2 writes the entry, and an
   expiry is applied only to a running thread with the expiry's stamp.
   The watchdog of the new packet starts at the dispatch handshake, so
   only a stale expiry of the thread's previous packet can arrive during
   L1 or L2, and it is ignored. An expiry of the tail leaves the tail
   linked and quarantined, so the link goes on normally, and no pair
   forms with the new entry while it runs.

Side writes
~~~~~~~~~~~

The re-tag inserter and the flush write the table through one side
port, the inserter first. A side write always enters a one-entry
buffer, which L1 reads as its newest source from the next cycle on. The
buffer is written into its bank in the first cycle in which L1 does not
write that bank. A link write to the same domain cancels the buffered
write, because the link's tail is younger. A buffered write that has
waited one cycle lowers ``link_ready_o`` for one cycle, so that L1 is
idle in the next cycle and the buffer drains. A side write therefore
reaches the RAM at most three cycles after it is made, and a second side
write waits while the buffer is full.

Completion intake
-----------------

Each port has its own intake (``adc_trk_cmp``). ``cmp0_ready_o`` and
``cmp1_ready_o`` are high whenever initialization is done. Intake never
stops.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - C0
     - Handshake. The completion is registered, together with the domain
       of its thread, read from the table through the thread field. The
       stamp is compared here, and the thread is registered a second
       time as a one-hot hit vector. A third copy holds the plain decode
       of the thread within its port, and the direct registers read the
       completing thread's entry through it.
   * - C1
     - Classification against the live thread table, outcome check,
       record RAM write, table update, direct selection and its query.
       The expiry registered in the previous cycle is applied in this
       same stage.
   * - C2
     - ``thread_end_o`` and ``err_o`` for the completion are valid, and
       the thread table shows the new state. A directly selected head is
       released in this cycle.

The classification follows the table in the specification. The port is
checked first (port 0 carries threads 0 to 127), then the stamp and
state. A completion of a quarantined thread with a matching stamp is
late and sets the ``freed`` flag. Both ports can write the table in the
same cycle without conflict, because each owns its half of the threads.

The stamp of an entry is only written by the link in L2, so C0 can
compare the completion's stamp one cycle early. When L2 writes the
completion's thread in the C0 cycle, the compare takes the stamp of the
link instead of the table's, which is what C1 would read. A completion
for the port's own thread whose stamp matches sets one bit of a hit
register with one bit per thread of the port (128). Every thread of the
port compares its own stamp with the completion's and ANDs the result
with its own bit of the decoded thread, and the match flag is the OR of
the hit bits. Reading the entry's stamp through the port's thread and
fanning a single match out to all 128 bits did not fit behind the input
delay of the port. The per-thread compares are kept as they are
written, because synthesis otherwise folds them back into one compare
behind a read of the table. The register holds the decode and compare
alone, and a flop of the handshake beside it gates the vector in C1, so
the handshake fans out from a flop. In C1 the state is
then read through that vector, so each entry finds out with one gate
whether it is accepted or late, and the accept of the port is an OR of
these bits. We do this because a decoder of the binary thread and a
selection of the entry would otherwise sit between the completion
register and the update of every entry. The state itself is still
read in C1, from the live table.

For example, a completion of thread 130 arrives on port 1 with the
stamp held in entry 130. C0 sets bit 2 of port 1's hit register. In C1
entry 130 is running, so its own accept bit is set, it becomes done in
the same cycle, and the record is written at address 2 of the port's
record RAM.

The outcome check turns a malformed completion into a drop with status
``REC_DROP_MALFORMED`` and the completion's handle and length, and the
re-tag of a malformed completion is ignored. A well-formed outcome is
stored as the status, copy count and queues that the enqueue arbiter
needs. A drop (``OP_DROP``) is stored with queue 0.

An accepted completion marks the thread done and passed, and stores the
re-tag flag and target. ``thread_end_o`` slot 0 or 1 carries
``END_COMPLETE`` in C2.

Expiry against completion
~~~~~~~~~~~~~~~~~~~~~~~~~

``expire_valid_i`` in cycle E is registered and applied in E + 1, which
is C1 of a completion whose handshake was in E. The expiry is applied
only if the thread is running with the expiry's stamp and neither C1
accepts a completion of it in this cycle. A completion with its handshake
before E has already made the thread done, and one with its handshake in
E wins in the shared stage. A completion whose handshake is in E + 1 or
later finds the thread quarantined and is late.

The expiry is checked the way a completion is. Its stamp is compared
in E, with the link in L2 taken as the newer stamp, and the state is
read in E + 1 through a one-hot copy of the expiry's thread. The race
with a completion does not wait for the completion's accept. Whenever
the expiry applies, its thread is running, so a completion in C1 for
the same thread is accepted exactly when its stamp matched in C0.

An applied expiry makes the thread quarantined, passed and ``synth``,
clears its quarantine flags, logs ``ERR_TIMEOUT`` and sends
``END_EXPIRE`` in ``thread_end_o`` slot 2. The thread stays linked, and
its drop is released in list order.

Release engine
--------------

The releasable mask holds every head that is linked, done or
quarantined with its drop still due, not parked and not already a
candidate. The engine commits at most one slot per cycle, and a slot
releases one packet, or two when an expired head is paired with its
successor.

Every release passes through three steps: a candidate is chosen, the
query runs on it and its RAM data is read, and the slot is committed.
The sources differ in when they know their candidate.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Source
     - Candidate known
     - Query and read
     - Commit
   * - Direct
     - C1 of its completion (head, or becoming head this cycle), if the
       port's direct register is free
     - C1, record from the completion
     - C2
   * - Chain
     - Commit of its predecessor
     - Same cycle, record RAM or context RAM
     - Next cycle
   * - Mask
     - Round-robin pick
     - Next cycle
     - Cycle after
   * - Expiry
     - Cycle after the expiry input (stage C1)
     - Next cycle, context RAM, successor from the record RAM
     - Cycle after
   * - Flush
     - Flush engine, in list order
     - Next cycle, record and context RAM
     - Cycle after

A completing head is taken directly only if its port's direct register
is empty or its candidate leaves in this cycle, and no insertion is
written into its domain in this cycle. Otherwise it goes to the mask,
which releases it two cycles later at the earliest.

For an expiry, the record of the head's successor is read whenever the
head has a successor, before the table says whether the pair can form.
The chain does not read in that cycle, so the read costs nothing, and
the data is used only if the pair forms.

Mask, expiry and flush share one path through a candidate register and
one query. A kept expiry has priority on that path, then an applied
expiry, then the flush, then the mask (see Progress bound for the keep). The shared path never waits. Its RAM read in the query stage
always goes ahead, and a chain whose read would need the same record
port or the context RAM in that cycle is not formed.

Commit
~~~~~~

In each cycle the engine commits the first candidate that is valid, not
held back by its query, not in a held domain, and whose RAM data came
without a parity error. The order is:

#. an expiry on the shared path, paired with its successor or not,
#. a retried shared-path candidate, or any shared-path candidate while
   a retry waits for its pick (see Progress bound below),
#. the chain, within its limit,
#. the mask or flush candidate while a flag is set,
#. the direct candidate of port 0, then that of port 1,
#. the mask or flush candidate,
#. the chain past its limit.

The flag is set in every cycle in which a shared-path candidate could
commit and did not, and it stays set until the shared path next commits,
however many cycles later. A candidate that could commit but loses the
slot leaves its register in that cycle. A chain or direct candidate then
waits in the mask, and a mask candidate is retried. A flush candidate is
offered again by the flush, and an expiry is kept (see Progress bound).

A commit of head H:

* presents the release on ``rel_o[0]`` (and the successor of a pair on
  ``rel_o[1]``), with the class from the table and the record from the
  completion register, the record RAM or the context RAM,
* clears H's head flag and linked flag and moves the head flag and the
  turn to H's successor,
* or, for a re-tag that goes to the inserter, does all of this except
  the release.

When the release is handed over (in the commit cycle unless
``rel_ready_i`` is low), H becomes free, or sets ``dropped`` if it is
quarantined. Drop releases carry queue 0 and a copy count of 1. A
record whose RAM read fails parity is not committed: the head stays in
place and its domain is flushed.

The successor of an expiry pair is the one record that is read for a
packet other than the head. If it fails parity, the pair does not form.
The expired head needs no record, so it is committed alone as
``REC_DROP_TIMEOUT`` with the handle and length of its context entry,
exactly as without the fault. The successor is then the head whose
record failed. It stays in place and its domain is flushed, with
``ERR_PARITY_RECORD`` and ``ERR_FLUSH`` logged in the successor's
thread, and the successor leaves as ``REC_DROP_FLUSH`` with the handle
and length of its context entry.

The successor S of the last packet of the slot is looked up in the same
cycle. If S is done (or quarantined with its drop due) and its query in
that cycle (see The query) neither holds it back nor sends it to the
inserter, S becomes the chain candidate for the next cycle. A chained
re-tag is released at once and counted like any other, and it is
refused at commit while its target domain is held, like a direct
candidate. The lookup starts from the commit expected from flops, in the
order above, and the chain is formed only when the actual commit is the
expected one, pair included. The expected commit is kept as one bit per
source and one for none. Every source reads its own successor's entry,
checks it and builds a next state of the chain register from it
(``adc_trk_chain``), and the expected commit selects one of them last.
With no commit expected, the chain register takes the entry of thread 0
with its valid bit clear. No chain is formed after a flush release, nor
while the shared path holds an expiry in its query stage, because that
expiry reads the context RAM and its successor's record in this cycle.
Nor is one formed when its read would collide with the read of the
shared path in this cycle. A successor that is not chained waits in the
mask.

To keep the lookup to one read of the thread table for each source,
every candidate register has a companion register with the candidate's
successor (thread and valid bit), the successor's stamp and its re-tag
flag and target. It is written when the candidate is loaded and
refreshed from the table in every cycle while the candidate waits. A
completion of the successor accepted in that cycle reaches the table one
cycle later, so its re-tag is taken from the completion instead. For a
shared-path candidate the register holds the successor of the pair when
a pair formed, but without its re-tag, which would take a third read of
the table in that cycle. The chain compares the copied re-tag flag with
the table and is not formed when they differ, so a re-tag successor
behind a pair goes through the mask. The stamp is taken from the pair's
entry before the pair's query has answered, to keep that query off the
path. When the query refuses the pair, the copy holds a stamp that is
not the successor's, so the commit register marks the refused pair
(``pair_refused``) and no chain is looked up from it. The successor is
then behind an older pending re-tag and could not chain anyway. The copy
is one cycle old, and the only successor it can miss is one linked
behind a tail candidate in the previous cycle. Such a successor is still
running and could not chain anyway. An insertion is the other event that
changes a successor, and it drops every candidate of its domain.
Assertions in ``adc_trk_cand`` check in simulation that a copy marked
valid matches the table, stamp included, and that a missed successor is
running, so the chain decisions are the same as with a direct read of
the table.

Each candidate register also keeps its thread as a one-hot vector next
to the binary thread. This holds for the two direct registers, the chain
register, the shared-path register, and the shared-path commit register
with the thread of its pair. The vectors build the busy mask that keeps
candidates out of the releasable mask, and they select each candidate's
entry from the thread table as an AND-OR over all entries. We do this
because a decoder of the binary thread would otherwise sit in front of
both and carry the load of every table lookup of that thread. The binary
thread is still used for compares and RAM addresses. The successor
thread of the direct, chain and shared-path commit registers is kept
the same way, so that the chain reads each source's successor without
a decoder. These vectors are reset to the decode of thread 0, like the
binary threads, and a register that holds no successor still decodes
its binary thread. An assertion checks for every valid candidate that
its vector equals the decode of its thread, and for every successor
vector in every cycle. The candidate registers and both kinds of copies
sit in their own module (``adc_trk_cand``), which also loads the direct
registers. The retry register keeps its thread one-hot as well.

The shared-path commit register's successor vector chooses between the
pair's successor and the expired head's on the pair query, which comes
late. The choice enters the upper half of a decode split in two halves,
whose lower half is decoded early, so that the query result drives a
few dozen gates rather than one per thread. The pair's bit of the busy
vector is built the same way from its enable. The expected commit reads
the retry flag from a copy of its own, kept apart from the retry
register so that synthesis does not merge them.

The round-robin pick of the mask (``adc_trk_pick``) is built for
depth. The thread table is split into groups of 16 threads
(``PICK_GROUP``), and each group picks its own lowest request and
selects that entry's candidate fields
while the choice among the groups is still settling. A group looks only
at its requests above the pointer if it has any, and at all of them
otherwise. The first group with a request above the pointer therefore
holds the lowest such request of the whole mask, and when there is
none every group holds its plain lowest request, so the pick is the
same as that of a single round-robin arbiter over all threads. That
arbiter (``adc_rr_arb``) is kept in simulation only, and an assertion
checks that both grants and both pointers agree in every cycle. The
lowest group is searched among the masked and among the plain group
requests at once, and whether any masked request exists only selects
between the two results.

The pointer is kept per group in ``adc_trk_pick``, in three registers:
the groups that lie wholly above it, the group of the last normal pick
(one-hot) and the threads above the picked thread within that group.
The mask of threads above the pointer is decoded from these in front of
the pick, where it is not on the late path. For example, after a normal
pick of thread 37 the registers hold groups 3 to 15, group 2, and bits
6 to 15 of the group, which decode to threads 38 to 255. The next value
is built from the group requests and the requests within the picked
group, so that it needs no prefix over all threads. The move of the
pointer is decided late, and it now reaches 48 registers rather than
256.

The busy mask keeps the threads of the candidate registers out of the
pick, and its valid bits would otherwise fan out to every thread in
front of it. The shared-path commit register and its pair therefore
enter through a registered vector that holds their threads while the
register is valid. For the direct, chain and shared-path registers,
``adc_trk_cand`` keeps one copy of the valid bit per group of the pick,
loaded from the same next state and marked so that synthesis does not
merge them. The flush step's offer is not looked up in the busy mask.
Its thread is compared with the binary thread of every candidate
register instead, which keeps a 256-way read off the flush decision.
Assertions check the vector and the copies against the registers and
the compare result against the mask.

The source of the slot is known late in the cycle, because it waits
for the parity check of the RAM data. Two decisions of the engine
depend on it. A completing or expiring thread may be taken as a
candidate when it becomes head through this slot, and a waiting
candidate leaves its register when this slot unlinks its thread. The
commit therefore offers the successor of every possible last thread
(shared-path candidate, its pair, chain and both direct candidates)
together with a select vector. Each thread is compared with these
successors and with the thread of every candidate register before the
source is known, and the source then only picks one compare result. Assertions check that both forms agree with
``head_o`` and ``unlink_o``.

The record parity of the shared-path and chain candidates settles last,
together with the holds of their domains. The slot choice
(``adc_trk_slot``) therefore picks the source in the order above for
each of the four cases of whether these two candidates may commit, from
the other terms alone, and the late terms only select one of the four
one-hot picks. A parity error counts only for a candidate that is
otherwise clear. The release of every source, flush and synthesized
drops included, and whether it goes to the inserter, are built before
the choice, so the release on ``rel_o[0]`` is an AND-OR of the source
selects with them. In a cycle without a commit, ``rel_o[0]`` is all
zeros. The source select would otherwise fan out to every bit of the
release, the thread masks, the direct registers and the enqueue stage
at the end of the cycle, so each group of about thirty of these loads
gets a copy of its own, kept apart in synthesis. The commit also hands
the first release of every source to the enqueue stage as an offer,
with the one-hot pick, and the enqueue stage works out its next count
and pointers for every offer and lets the pick choose last. Assertions
check the pick and every copy against the plain priority of the
sources, and the picked offer against the release on the port.

The commit's own table updates reach the thread table as one bit per
thread rather than as thread numbers. These are the threads that leave
their list, those whose re-tag flag is cleared with it, the new head,
and the threads whose release is handed over. Every source's thread is
already one-hot in a flop, and the successor of every source is decoded
from the table before the source is known, so each mask is an AND-OR of
the source selects with these vectors. The threads taken by each source
are formed once and shared by the unlink, the re-tag flag and the
retirement, so a select drives one gate per thread for these three and
one for the head. Behind the source choice an entry only combines its
own bits of the masks and updates its fields, with no compare of a
thread number and no wide multiplexer. The thread references of the
unlink and the head are still made for the domain table's link step, the
flush and the assertions above. Assertions check in every cycle that
each mask equals the decode of the thread reference it stands for, and
that the unpark flag, which is also built from the source selects,
equals its form from the winning candidate.

The chain limit is applied at commit, not when the chain is formed.
After 8 consecutive chained commits (``CHAIN_LIMIT``), each further
chain candidate commits only if no direct candidate and no shared-path
candidate other than an expiry could commit in this cycle. Otherwise it
loses, is dropped like any losing chain candidate, and its thread waits
in the mask. A retried shared-path candidate also ends a chain.

Progress bound
~~~~~~~~~~~~~~

Without a retry, a mask candidate that loses the slot would wait until
the round-robin pick came round to it again, and under full load the
same thread could lose on every pick. A mask candidate that could commit
but loses the slot is therefore kept in a one-entry retry register (its
thread, one-hot). The next pick takes only that thread and does not move
the round-robin pointer, and the candidate carries a retry bit to the
commit. A retry whose thread is no longer releasable at its pick is
cleared. The pick is made in every cycle without an applied or kept expiry
or a flush step, so a retry normally commits three cycles after it lost.

A retried candidate goes ahead of the chain and the direct candidates,
and so does every shared-path candidate while a retry waits for its
pick. Only an expiry and a full skid go before them, and an expiry
cannot sit in the shared path at the same time. A candidate therefore
loses at most once, and a new loss never finds the retry register full,
except behind a full skid. Such a loser is not kept and waits in the
mask.

The bound follows for a finished head H while ``rel_ready_i`` is high,
no older pending re-tag into its domain holds it back, its commit does
not wait for the inserter, and no flush runs:

#. H is in the mask one cycle after it becomes such a head. A direct or
   chain candidate commits or leaves in its first cycle, and a parked
   head is unparked in the cycle after its re-tag went away. The skid
   is empty from the second cycle.
#. A normal pick moves the pointer past its thread, so at most
   NUM_THREADS - 1 normal picks come before H's. Only a normal pick can
   lose, so at most NUM_THREADS + 1 retry picks (the two picks already
   in the shared path included) come before H's pick. H is picked
   within 2 x NUM_THREADS + 1 pick cycles.
#. H commits 2 cycles after its pick, or loses, is picked again in the
   cycle after and commits 3 cycles later, 5 cycles in all. The table
   shows the commit one cycle after it.

Three details fill gaps in these steps. An expiry or a flush step can
keep the retry register full for several cycles, because the retry is
picked only in a cycle without either, and each such cycle is already
left out or added. A retry that is cleared at its pick costs that pick
cycle and no normal pick. A pick that an insertion drops still moves the
pointer, but only past a thread of the written domain, and the inserted
packet was pending until then, so the count of a head in that domain
starts again anyway.

H therefore leaves its list within 2 x NUM_THREADS + 8 cycles (520 at
256 threads, 72 at 32), plus one cycle for every expiry input and one
for every cycle in which an expiry is kept, in that time. Neither kind
of cycle has a normal pick.
``CHAIN_LIMIT`` does not enter, because the chain can only take the slot
from a candidate that comes back ahead of it. The bound is loose. The
longest wait seen was 142 cycles in ``throughput`` (ingress, seed 81)
and 104 in ``random`` (egress, seed 12), where a head waited more than
264 cycles before the retry.

An expired head goes first at commit, with its paired successor, three
cycles after the expiry input, and nothing above delays it. An expiry
can still lose its slot to the inserter or to a full skid: its domain is
held at commit, an insertion is written into its domain in its pick
cycle or its query stage, or the skid is full. Such an expiry is kept
in the pick, which has two entries served oldest first. Each entry holds
the thread (one-hot) and its domain, and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Contents
   * - ``keep_valid_q[2]``
     - entry 0 is the oldest and is taken first
   * - ``keep_onehot_q[2]``
     - the expired thread, one-hot
   * - ``keep_domain_q[2]``
     - its domain when it was kept, for the written compare and the
       hand-over refusal

While entry 0 is valid, the pick takes it as the only request, the same
way as a retry. The candidate therefore comes from the table of that
cycle, and the successor is searched again in the query stage, so the
pair always uses the successor that the table holds then. For example,
when a re-tag X older than the successor S is linked between E and S in
the cycle E's expiry is dropped, the retake pairs E with X, and S leaves
after X. Entry 0 stays while an insertion is written into its domain,
and it is cleared if its thread is no longer a finished, unparked head
that no candidate register holds. An applied expiry that finds entry 0
valid joins the keep behind the entries already there, so a kept expiry
is never passed by a later one, and each expiry of a run commits at most
one cycle later than without the keep. An expiry held back by its query
is not kept, nor is one whose domain is being flushed, because the flush
takes its thread. A loss that finds both entries full goes to the mask.

From the cycle after an expiry is applied until it commits, is cleared
or is held back, no re-tag is handed to the inserter into its domain.
The hand-over compares its target with the domain of the expiry in the
query stage (a copy of it in the pick, loaded for every applied or kept
expiry) and with the domains in the keep, all from flops. An expiry at
commit needs no compare, because a hand-over can only fire in a cycle in
which that expiry does not commit, and then the inserter is busy with
its domain or the skid is full. A refused
direct candidate keeps its register and a refused shared-path candidate
goes back to the mask, as with a held target. Only a hand-over made by
the cycle in which the expiry is applied can then meet it, so an expiry
loses its slot at most twice. The successor that was finished without a
re-tag at the expiry therefore leaves within 16 cycles under any load,
with the same conditions on ``rel_ready_i`` and pending re-tags. A run
of finished successors can be NUM_THREADS - 1 long and leaves at one per
cycle at best, so only the first of them has this bound.

Two costs come with the rule. A direct candidate that loses takes three
cycles more through the mask, and a chain breaks more often while the
shared path reads. The throughput and latency targets are met (see the
README).

Output skid
~~~~~~~~~~~

``rel_valid_o`` does not wait for ``rel_ready_i``. A slot committed while
``rel_ready_i`` is low is kept in a two-release skid register, presented
unchanged until it is taken, and no slot is committed while the skid is
full. With ``rel_ready_i`` high the release leaves in its commit cycle.

Only the two valid bits of the skid wait for the commit decision. The
release and thread registers behind them take the contents of the slot
in every cycle in which the skid is empty, whether the slot commits or
not, and hold while it is full. They are read only while a valid bit is
set, so what they take in the other cycles is never seen. We do this
because the commit decision waits for the record parity check, and as a
load enable it had to reach well over a hundred flops. Assertions check
that the skid holds the slot that filled it until it is taken.

Latency
~~~~~~~

For a head P whose completion handshake is in cycle 0 and a finished
successor S:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Event
   * - 0
     - P's completion handshake.
   * - 1
     - C1: P becomes done and is selected directly. Its query runs.
   * - 2
     - P is released from the completion register. S is found done, its
       query runs and its record RAM is read.
   * - 3
     - P's beat is on the stream. S is released.
   * - 4
     - S's beat is on the stream.

S may have completed with a re-tag, in cycle 0 at the latest, and is
still released in cycle 3 when its query finds neither an older pending
re-tag into its target nor an older packet there. A successor whose
re-tag needs the inserter is not chained. It becomes releasable in
cycle 3 and is handed to the inserter in cycle 5 at the earliest.

A completion of a thread whose predecessor is committed in the same
cycle is also taken directly, because its predecessor's successor is
compared with it in C1.

The query
~~~~~~~~~

A packet of domain B must not be released while an older packet with a
re-tag to B is still on its way. The query answers this for a candidate
C with stamp s and effective domain E (the re-tag target if C re-tags,
its own domain otherwise). It returns two bits over every thread p in
flight and older than s:

* ``pending``: p is done with a re-tag to E that has not taken effect.
* ``older``: p is linked in domain E and has no pending re-tag of its
  own (used only when C re-tags).

A candidate without a re-tag is held back when ``pending`` is set and
released otherwise. A re-tag candidate goes to the inserter when either
bit is set and is released at once when neither is. It is never held
back, so its old domain does not wait for the order of its target. The
query stage registers this decision: ``blocked`` is ``pending`` of a
candidate without a re-tag, and ``older`` is the OR of both bits, which
the commit reads only for a re-tag. A re-tag to the packet's own domain
is handled as a re-tag. Its query normally finds no older packet, so it
is released at once and counted in ``retag_count_o``. With an older
re-tag into that domain pending, it goes through the inserter, which
places it at the head of its domain again, and it is parked there.

The query is a compare of 12 and 18 bits in every entry and a 256-input
OR. Its inputs come from flops and its result is registered, so it runs
in the cycle before the commit. There are three full copies: one per
direct source, whose inputs are the registered completion, and one for
the shared path.

The chain runs the query on the successor of every candidate register
in the lookup cycle, one more copy per register (four in all), on the
successor's own stamp and effective domain. Both come from the
register's successor copy (see Release engine), so every input of these
copies is a flop, and the expected commit only selects one result. The
pair uses the copy of the shared-path commit register, which the chain
does not need in that cycle because no chain is looked up while an
expiry is in the query stage. Its inputs are the expired head's domain
and successor stamp (``pair_stamp_q``), registered in the pick cycle
from the kept thread when the pick retakes a kept expiry, and from the
applied expiry's thread otherwise. The pair's query is split
into groups of eight threads. Each group switches its own key between
the pair and the chain on two copies of its own of the pick register's
expiry flag, one for the domain and one for the stamp, because every
key bit drives a compare in every entry, and the group results are
ORed. The expiry pair reads its successor's entry through two copies
of the pick's one-hot thread, one for the ready check and one for the
fields that the pair hands on. In every query the stamp compare takes
its borrow from a tree rather than a ripple. When ``pending`` is set, the successor is not chained or
paired and goes to the mask, where the full query decides again. A
re-tag successor is chained only if it would be released at once, so
``older`` stops it as well. The exception is a re-tag into its own
domain, because its only older linked packet is then the predecessor
that commits in this cycle. A re-tag successor that needs the inserter
takes the mask path. For example, with S in domain 7 behind the
committing head, a packet X younger than S that is done with a re-tag
to 7 no longer stops S, while an older one still does.

A predecessor that is released at once with a re-tag is still pending
in the table in its commit cycle, which is the lookup cycle. Each source
therefore leaves its own thread out of its copy's ``pending`` term when
its candidate is released at once: always for the chain register, and
for a direct or shared-path candidate when it re-tags and neither bit of
its registered query is set. A candidate that goes to the inserter stays
pending and is not left out. Because the chain forms only when the
predicted source commits, the thread left out is released in the same
cycle. For example, a head that completes with a re-tag to its own
domain is released in c + 2 and its finished successor chains in c + 3.
The pair leaves nothing out, because it does not wait for the commit of
the shared-path commit register.

The query reads the table flops, so a thread committed in the query
cycle is still counted. This can only hold a candidate back once, or
send a re-tag through the inserter when its last older packet of B
leaves in that cycle. The inserter then finds no predecessor and makes
the packet B's head.

A candidate is dropped from its register when another commit releases
its thread (a flush) or when an insertion is written into its domain. A
direct candidate held back by ``pending`` leaves its register in its
first cycle there and is parked. One that passed its query keeps its
register while it cannot commit (a held domain, a busy inserter, or an
expiry on its way to commit in its target, see Progress bound), because
its query result stays valid. The exception is a flush of its
own domain. The flush takes no thread that sits in a candidate
register, so a direct candidate of the flushed domain leaves its
register at once and the flush then finds it in the table. Every packet that can hold it
back completed before it did and was already pending when the query
ran. Chain and shared-path candidates hold RAM
data that the next read overwrites, so they are dropped when they lose.

Parking
~~~~~~~

A head held back by ``pending`` is parked: its ``parked`` flag takes it
out of the releasable mask so that the engine does not pick it again and
again. Only heads without a re-tag are parked. This includes a re-tagged
packet that the inserter placed at the head of its new domain while an
older re-tag into that domain is still pending. When that re-tag takes
effect, it lands in front of it by stamp or is released at once, and
either event unparks it. Every parked flag is cleared in the cycle a pending re-tag goes
away: a re-tag released at once by its commit, an insertion written in
I1, or a flush release of a packet with a pending re-tag. The hand-over
to the inserter clears nothing, because the packet stays pending there.
A head is not parked if such an event happens in its query cycle or in
the cycle it would commit, because the query may then be stale. It is
dropped from its register instead and picked again.

Re-tag
------

A re-tag is carried out when its packet X is committed as the head of
its old domain A. Either X is released at once (no older packet of B in
flight and no older re-tag into B pending) or it is handed to the
inserter, and in both cases A's head moves on and ``retag_count_o``
pulses once. The re-tag takes effect,
and X stops being pending for the query, when X is released at once or
when the inserter writes it into B in I1. X stays pending while it
waits in the inserter, so that younger packets of B are still held
back.

For example, G and X are in domain H, and P and Z in domain D. G runs,
and X completes with a re-tag to an empty domain T, so it stays pending
behind G. P, the head of D, then completes with a re-tag to T, and Z
completes after it. P's query finds X pending, so P goes to the
inserter and becomes T's head, and D's head moves on to Z, which is
released. P's own query in T finds X again and P is parked. When G
completes, X finds no older packet in T and is released at once, which
unparks P, and T releases P next.

Inserter and compare port
~~~~~~~~~~~~~~~~~~~~~~~~~

The inserter takes one packet at a time and holds domain B from I0 until
the write in I1, which is two cycles unless I1 waits. B is kept in four
registers. One feeds the compare port, which has a comparator for every
thread. The hold, the written notice and the side write each have a
register of their own. The commit and the release engine compare the
hold with the domains of all their candidates late in their cycle, and
the separate register keeps that compare away from the comparators of
the compare port and of the pick, which compares the written notice
with the domain of every thread. The three copies are marked to be kept
by synthesis, which would otherwise merge equal registers, and an
assertion checks that they agree.

The inserter accepts a new packet only while idle, because the commit
that hands it over is decided late in its cycle. Two insertions are
therefore at least three cycles apart.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - I0
     - Cycle after the commit. The compare port matches every linked
       entry of B against X's stamp and encodes two one-hot vectors: the
       predecessor (older than X, and its successor is not older or it
       is the tail) and B's head.
   * - I1
     - X is written into the list and the hold is released. A side
       write to the domain table is made when X becomes B's tail. In
       that case I1 waits, and B stays held, while the side-write
       buffer is full.

Because the successor stamp is stored in every entry, the predecessor
is found without reading through a next pointer. The three cases in I1
are these:

* A predecessor p is found. X takes p's successor and successor stamp,
  p points to X, and X inherits the tail flag from p.
* No predecessor, but B has a head h. X becomes B's head in front of h
  and is releasable at once.
* B is empty. X becomes head and tail of B.

X then belongs to B, is linked, and has its re-tag cleared. It gets the
turn if it becomes head or if p has the turn and has passed.

The predecessor and the head are registered at the end of I0 twice, as
binary threads and as the one-hot match vectors. I1 reads p's entry and
h's stamp through the vectors, as an AND-OR over all entries. A decoder
of the binary thread would otherwise sit in front of X's turn and tail
flags, which reach every entry of the table, and in front of the wait
for the side-write buffer. The binary threads name p and h in the
insertion event and give the flush its head.

While B is held, L1 stalls on links into B, commits of B's packets are
refused, and no other insertion starts into B. Candidates of B that
were chosen before the hold are dropped from their registers when the
insertion is written. A re-tag into a domain that is being flushed is
not handed to the inserter until the flush is over, so it stays at the
head of its old domain meanwhile.

Turn engine
-----------

A thread has its turn when every older thread of its domain has passed.
The head always has the turn, a linked entry gets it as described in
Dispatch link, and the turn engine moves it along the list.

When a thread that holds the turn passes (skip on ``pass_valid_i``,
accepted completion, expiry or revoke), its ``turn_pending`` flag is
set. Whenever a commit, a link or an insertion gives the turn to a
thread that has already passed, the flag is set too. A skip is applied
in the cycle of its input, unlike a completion or an expiry, which are
registered first. It sets ``passed`` of a thread that is running at the
start of that cycle. The turn engine picks one pending thread per cycle,
round-robin, and registers it with its stamp. In the next cycle it
checks that the thread is still linked with that stamp, still has the
turn, has passed and has a successor, gives the turn to the successor,
and sets the successor's ``turn_pending`` if that one has passed too. A
thread committed in the step cycle is not excluded. This is harmless,
because the commit moves the turn on in that cycle anyway. The flag of a
thread is cleared when it is picked and when its entry leaves the list,
so no step can act on a thread that was released and dispatched again.

The picked thread stays a one-hot vector, the grant of the round-robin
pick, and is never encoded. The grant clears the thread's flag in the
table, selects its stamp, and is registered for the step, which reads
the thread's entry through it as an AND-OR over all entries. This keeps
a decoder out of the path from the pending flags back into the table.

The pick is built in place rather than with ``adc_rr_arb``. It searches
for the lowest pending thread above the pointer and for the lowest
pending thread overall, and whether any thread is pending above the
pointer chooses between the two for every grant and pointer bit. That
choice is made in eight copies, one for each group of 32 threads, so
that no single net drives all 256 bits. In simulation ``adc_rr_arb``
runs beside it, and assertions check the grant and the pointer against
it.

``thr_turn_o`` is the turn flag of running threads and ``thr_passed_o``
the passed flag.

Flush
-----

A flush is started by a parity error on a domain-table entry or an
inconsistent tail (both seen in L1), or by a parity error on the record
of a head that is being committed. One domain is flushed at a time, and
a second request waits for the first to end. A commit refused because
of a record parity error simply leaves its head in place, so it asks
again later.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Step
     - Work
   * - Hold
     - The domain is held, exactly as the inserter holds B.
   * - Find
     - The compare port finds the domain's head.
   * - Release
     - The head is released through the shared path with status
       ``REC_DROP_FLUSH``, then its successor, and so on until the tail.
       A done entry takes its handle and length from its record, or
       from the context RAM if the record fails parity. A running or
       quarantined entry takes them from the context RAM.
   * - End
     - The table entry is written as empty through the side port, the
       hold is released and ``ERR_FLUSH`` is logged.

A running entry that the flush releases is revoked: it is quarantined
and passed, ``END_REVOKE`` is sent in ``thread_end_o`` slot 3, and its
drop sets ``dropped`` when it is handed over. Its late completion or a
register release then returns it to the pool. A completion that C1
accepts for the same thread in the commit cycle cancels the revoke, as
it cancels an expiry: the entry is done, its drop frees it, and the
revoke's thread end is suppressed one cycle later. Flush releases
compete for slots like mask candidates, so other domains keep moving.

Flush releases skip the query. A flush cannot wait for a pending re-tag
into its domain, because that re-tag in turn waits for the flush to end.
A packet re-tagged into a flushed domain can therefore leave after
younger flush drops of that domain. This is the only case in which the
re-tag hold does not apply, and it needs a parity error to happen.

A record parity error seen by a flush release does not start a second
flush. The release falls back to the context RAM and nothing more is
logged.

Quarantine
----------

A quarantined thread leaves for the pool only when both ``dropped`` and
``freed`` are set. ``dropped`` is set when its drop is handed to the
enqueue arbiter, which is later than the commit when ``rel_ready_i`` is
low. ``freed`` is set by a completion with its stamp (late) or by
``qrel_valid_i``. A register release is judged on the state at the start
of its cycle, so it is ignored for a thread that is not yet quarantined.
Either flag can come first, and both can come in one cycle. The state
becomes free in the cycle the second flag is set, and the thread's
``free_set_o`` bit is raised in the next cycle. The same one-cycle delay
applies to every thread that returns to the pool.

Error events
------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Slot
     - Events
   * - 0
     - Port 0 classification and ``ERR_MALFORMED``, in C2.
   * - 1
     - Port 1, the same.
   * - 2, 3
     - In this order: ``ERR_TIMEOUT`` in C2 of the expiry,
       ``ERR_PARITY_CONTEXT`` in the cycle after the drop's commit, and
       the flush events. Slot 2 takes the first and slot 3 the second.

The flush logs the cause (``ERR_PARITY_DOMAIN``, ``ERR_TAIL`` or
``ERR_PARITY_RECORD``) when it starts and ``ERR_FLUSH`` when the table
entry has been cleared. Its events wait for a free slot, and a second
flush cannot start before both are out. ``thread`` of both is the
thread of the cause (the linking thread for a table parity error, the
tail for a tail error, the head for a record error). A repeated parity
error of a domain that is already being flushed is not logged again.
``aux`` is the domain in every event.

Status outputs
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Meaning
   * - ``epoch_live_o``
     - Bit e is set while a thread in flight has stamp bits [17:15]
       equal to e. Registered.
   * - ``inflight_count_o``
     - Threads running or done. Counted in two pipelined stages, so it
       lags the table by two cycles.
   * - ``quar_count_o``, ``quar_mask_o``
     - Quarantined threads, with the same lag for the count.
   * - ``free_set_o``
     - Threads returned to the pool in this cycle. Decoded from the
       state register and a copy of the state one cycle older, so it
       leaves through one gate, not straight from a register.
   * - ``thr_running_o``, ``thr_stamp_o``
     - Running flag and stamp of every thread, straight from the table.

Assertions
----------

The tracker asserts the link, completion and release handshakes, the
known values of every valid output, and these invariants:

* No domain has two linked heads, and an entry has the tail flag exactly
  when it has no successor.
* Every linked entry is running, done or quarantined with its drop
  due. Its successor is linked in the same domain, is not a head, is
  younger, and carries the stamp stored as the successor stamp.
* A head holds the turn.
* Every commit is of a linked head that is done or quarantined (or an
  entry of the domain being flushed). The successor of a pair is the
  head's successor and is done. A committed thread is unlinked in the
  same cycle, so it cannot be committed again until it is linked again.
* ``free_set_o`` never returns a thread that is linked or not free.
* The compare port finds at most one predecessor and one head, and an
  inserted thread is not linked anywhere while it waits.
* A link in L1 whose domain has a link in L2 takes that link as its
  tail, and a tail still linked in L2 is in L2's domain.
* The flush never searches a domain while a link of that domain is in
  L2.
* The classification of a completion through the hit vector, and the
  expiry check through its one-hot thread, agree with a read of the
  live table through the binary thread.
* The successor copy that the chain or the pair reads (thread, stamp,
  re-tag flag and target, and ``pair_stamp_q``) equals the table's,
  every one-hot or flag copy equals its original in every cycle, and a
  re-tag left out of a chain's query is released in the cycle the chain
  forms.

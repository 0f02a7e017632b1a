Interface
=========

``adc_top`` has the same ports in both builds: three descriptor
streams, the dispatch bus, two completion ports, three semaphore
channels, the record stream to the queue manager, an APB4 register port
and an interrupt. The field positions below come from the packed structs
in ``adc_pkg``, where the first field declared is the most significant.
The behaviour behind the ports is described in the specification.

Conventions
-----------

Every port is synchronous to ``clk_i``. Inputs are sampled on the rising
edge and outputs change after it.

Every valid/ready channel (the three input streams, the dispatch bus,
both completion ports, the three semaphore channels and the record
stream) follows the AXI4 handshake rules. A source never waits for ready
before asserting valid, and once valid is asserted the payload is held
stable until the handshake. A transfer happens in the cycle in which
valid and ready are both high, and "the cycle of a handshake" below
always means that cycle. A ready may be asserted without a valid.

No output valid is asserted, and no input ready is asserted, while the
logic behind the port is in reset or the domain table is initializing.
The specification gives the reset sequence and the first cycle in which
each port can transfer.

The reserved bit of a record is driven as zero. The reserved bits of a
descriptor are passed to the thread unchanged and otherwise ignored.

Clock, reset and build
----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The one clock, near 480 MHz (2.08 ns).
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Its assertion resets the block at
       once and its release is synchronized inside the block over two
       clock edges.

The build is chosen by the parameter ``BUILD`` of ``adc_top``
(``BUILD_INGRESS`` or ``BUILD_EGRESS``), or by defining ``ADC_EGRESS``
when the default is used. The ports are the same in both builds. The
differences are in the values that are legal on them.

.. list-table::
   :header-rows: 1

   * - Build
     - Queues
     - Copies per packet
     - ``BUILD`` register
   * - Ingress
     - 64 (0 to 63)
     - 1
     - ``0x0040_0100``
   * - Egress
     - 256 (0 to 255)
     - 1 to 8
     - ``0x0100_0801``

Descriptor streams
------------------

Data, control and timer descriptors arrive on three AXI4-Stream slave
ports with one descriptor per beat. There is no TLAST, TKEEP or TUSER.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_data_tvalid_i``, ``s_data_tready_o``
     - in, out
     - 1, 1
     - Data descriptors.
   * - ``s_data_tdata_i``
     - in
     - 128
     - Descriptor (``desc_t``).
   * - ``s_ctrl_tvalid_i``, ``s_ctrl_tready_o``
     - in, out
     - 1, 1
     - Control descriptors.
   * - ``s_ctrl_tdata_i``
     - in
     - 128
     - Descriptor (``desc_t``).
   * - ``s_tmr_tvalid_i``, ``s_tmr_tready_o``
     - in, out
     - 1, 1
     - Timer events.
   * - ``s_tmr_tdata_i``
     - in
     - 128
     - Descriptor (``desc_t``).

The block reads only the domain, the length and the handle. The whole
128-bit word, reserved bits included, is passed unchanged to the thread
on the dispatch bus.

.. list-table:: Descriptor (``desc_t``, 128 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``opaque``
     - [127:64]
     - Passed to the thread unchanged.
   * - ``handle``
     - [63:32]
     - Packet handle (buffer address or index in the queue manager).
   * - ``reserved_hi``
     - [31:30]
     - Reserved.
   * - ``length``
     - [29:16]
     - Packet length in bytes, 0 to 16,383.
   * - ``reserved_lo``
     - [15:12]
     - Reserved.
   * - ``domain``
     - [11:0]
     - Flow-ordering domain, 0 to 4,095.

Each stream has a four-entry queue, so a port can accept up to four
descriptors while the dispatcher is stalled.

Dispatch bus
------------

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``dsp_valid_o``
     - out
     - 1
     - A dispatch is presented.
   * - ``dsp_ready_i``
     - in
     - 1
     - The core cluster takes it.
   * - ``dsp_data_o``
     - out
     - 170
     - Dispatch (``dispatch_t``).

.. list-table:: Dispatch (``dispatch_t``, 170 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``thread``
     - [169:162]
     - Thread ID, 0 to 255. Thread ``t`` runs on core ``t / 4``.
   * - ``cls``
     - [161:160]
     - Descriptor class (``class_e``): 0 data, 1 control, 2 timer.
   * - ``seq``
     - [159:128]
     - Dispatch sequence number, counting from 0 after reset by one per
       dispatch and wrapping at 2\ :sup:`32`.
   * - ``desc``
     - [127:0]
     - The descriptor as received (layout above).

The thread must echo ``seq`` in its completion and in every semaphore
request and release. The block compares only the low 18 bits (the
stamp) with its own copy.

Completion ports
----------------

Port 0 carries the completions of threads 0 to 127 and port 1 those of
threads 128 to 255. Each port accepts one completion per cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``cmp0_valid_i``, ``cmp1_valid_i``
     - in
     - 1
     - A completion is offered.
   * - ``cmp0_ready_o``, ``cmp1_ready_o``
     - out
     - 1
     - High in every cycle once the domain table is initialized, until
       the next reset. Completions are never backpressured.
   * - ``cmp0_data_i``, ``cmp1_data_i``
     - in
     - 169
     - Completion (``completion_t``).

.. list-table:: Completion (``completion_t``, 169 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``queues[7]`` to ``queues[0]``
     - [168:105]
     - Eight queue numbers of 8 bits. ``queues[i]`` is at
       [112 + 8i : 105 + 8i], so ``queues[0]`` is [112:105] and
       ``queues[7]`` is [168:161].
   * - ``copies``
     - [104:101]
     - Number of copies for ``OP_COPIES``, 1 to 8.
   * - ``length``
     - [100:87]
     - Final packet length.
   * - ``handle``
     - [86:55]
     - Final packet handle.
   * - ``retag_domain``
     - [54:43]
     - New domain when ``retag`` is set.
   * - ``retag``
     - [42]
     - The packet moves to ``retag_domain`` (see the specification,
       section Re-tag).
   * - ``op``
     - [41:40]
     - Outcome (``op_e``): 0 ``OP_ENQUEUE``, 1 ``OP_COPIES``,
       2 ``OP_DROP``, 3 ``OP_RESERVED``.
   * - ``seq``
     - [39:8]
     - The dispatch sequence number of the thread's packet.
   * - ``thread``
     - [7:0]
     - Thread ID.

The fields used depend on the outcome.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - ``op``
     - Fields used
     - Records produced
   * - ``OP_ENQUEUE``
     - ``queues[0]``, ``handle``, ``length``
     - One record with status ``REC_ENQUEUE`` to ``queues[0]``.
   * - ``OP_COPIES``
     - ``copies`` (n), ``queues[0]`` to ``queues[n-1]``, ``handle``,
       ``length``
     - n records with status ``REC_ENQUEUE``, copy ``i`` to
       ``queues[i]``, in copy order. Egress build only.
   * - ``OP_DROP``
     - ``handle``, ``length``
     - One record with status ``REC_DROP``.

Fields that an outcome does not use are ignored. A completion is
malformed, and produces one record with status ``REC_DROP_MALFORMED``
instead, when any of the following holds:

* ``op`` is ``OP_RESERVED``.
* ``op`` is ``OP_COPIES`` in the ingress build.
* ``op`` is ``OP_COPIES`` and ``copies`` is 0 or more than 8.
* A queue that the outcome uses is 64 or more in the ingress build.

The ``retag`` and ``retag_domain`` fields apply to every outcome that is
not malformed. The re-tag of a malformed completion is ignored. The
classification of a completion against the thread's state (accepted,
duplicate, late, unknown, wrong port) is given in the specification,
section Completion classification.

Semaphore channels
------------------

Three valid/ready channels connect the threads to the 64 semaphores.
Requests and releases are inputs and grants an output. The unit takes
at most one request and one release per cycle and sends at most one
grant per cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``sem_req_valid_i``, ``sem_req_ready_o``
     - in, out
     - 1, 1
     - Request.
   * - ``sem_req_data_i``
     - in
     - 47
     - Request (``sem_req_t``).
   * - ``sem_rel_valid_i``, ``sem_rel_ready_o``
     - in, out
     - 1, 1
     - Release or skip.
   * - ``sem_rel_data_i``
     - in
     - 47
     - Release (``sem_rel_t``).
   * - ``sem_gnt_valid_o``, ``sem_gnt_ready_i``
     - out, in
     - 1, 1
     - Grant. A grant is held until it is taken, and the unit sends no
       other grant meanwhile.
   * - ``sem_gnt_data_o``
     - out
     - 48
     - Grant (``sem_gnt_t``).

.. list-table:: Semaphore request (``sem_req_t``, 47 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``mode``
     - [46]
     - ``sem_mode_e``: 0 unordered (request order), 1 ordered (dispatch
       order within the thread's domain).
   * - ``sem``
     - [45:40]
     - Semaphore, 0 to 63.
   * - ``seq``
     - [39:8]
     - The dispatch sequence number of the thread's packet.
   * - ``thread``
     - [7:0]
     - Thread ID.

.. list-table:: Semaphore release (``sem_rel_t``, 47 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - [46]
     - ``sem_op_e``: 0 release the semaphore ``sem``, 1 skip (pass the
       ordered turn, ``sem`` ignored).
   * - ``sem``
     - [45:40]
     - Semaphore, 0 to 63.
   * - ``seq``
     - [39:8]
     - The dispatch sequence number of the thread's packet.
   * - ``thread``
     - [7:0]
     - Thread ID.

.. list-table:: Semaphore grant (``sem_gnt_t``, 48 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``status``
     - [47:46]
     - ``gnt_status_e``, below.
   * - ``sem``
     - [45:40]
     - Semaphore of the request.
   * - ``seq``
     - [39:8]
     - Echo of the request's ``seq``.
   * - ``thread``
     - [7:0]
     - Thread ID of the request.

.. list-table:: Grant status
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Meaning
   * - 0
     - ``GNT_OK``
     - The thread holds the semaphore until it releases it, completes or
       is timed out.
   * - 1
     - ``GNT_ERR_THREAD``
     - The thread is not running, or ``seq`` does not match its stamp.
       Nothing was queued.
   * - 2
     - ``GNT_ERR_PARITY``
     - The semaphore's entry failed its parity check and was reset. The
       request was taken out of its queue, or was checked in the cycle
       of the failure and never queued. The same code answers a request
       whose stored sequence number failed its parity check when its
       grant was made. The thread then does not hold the semaphore, and
       ``seq`` may be wrong.
   * - 3
     - ``GNT_ERR_REQUEST``
     - The thread already had a pending request, already held the
       semaphore, or made an ordered request after passing its turn
       (nothing was queued), or it skipped while its ordered request was
       still waiting for the turn (the request was cancelled).

A request, release or skip is judged against its thread's state in the
cycle of its handshake. A thread counts as ended from the second cycle
after its completion handshake or its expiry cycle. A message in that
cycle or later is from a thread that is not running (``GNT_ERR_THREAD``
or ``ERR_SEM_STALE``). A message in an earlier cycle is handled as from
a running thread, and a request that it leaves pending is then cancelled
by the end without a grant. A skip counts from its own handshake cycle,
so an ordered request of the same thread in that cycle or later gets
``GNT_ERR_REQUEST``. For example, a thread that completes in cycle 200
and requests a semaphore in cycle 201 has the request taken and then
cancelled, while a request in cycle 202 gets ``GNT_ERR_THREAD``.

A thread revoked by a flush counts as ended from the cycle of the beat
that carries its flush drop. The revoke itself comes at least one cycle
before that beat, and any number of cycles before it while
``m_enq_tready_i`` is low, in a cycle that the ports do not show. A
message taken after the flush has started and before that beat may
therefore find the thread running or ended. The outcomes allowed are
listed under Meeting points.

Every request yields exactly one grant unless its thread completes,
expires or is revoked while the request is pending, in which case the
request is cancelled and no grant is sent. A grant with ``GNT_OK`` to a
free semaphore with an empty queue is valid on the port five cycles
after the request handshake at the earliest. Grants to one thread leave
in the order of its requests, while grants to different threads may
interleave. The one exception is the error grant of a second request
for another semaphore. It can leave ahead of the grant of the thread's
first request while that one still waits, and ahead of the error grant
that a skip owes for the first request when the skip cancels it. It
can also leave ahead of the error grants of further requests for the
first request's semaphore, which always follow the grant of the first
request. The error grant of a rejected request is sent even if its
thread ends before it leaves. The rules for granting are in the
specification, section Ordered semaphores, and in :doc:`semaphores`.

A request is pending up to the cycle in which its grant or error grant
is made, and that grant is shown in the next cycle at the earliest. A
request of the same thread taken in that cycle or later is therefore
not a second pending request.

Grants around a thread end
~~~~~~~~~~~~~~~~~~~~~~~~~~

The semaphore unit sees the end of a thread two cycles after its
completion handshake or expiry cycle *e*, and applies it one cycle
later. A grant of the ended packet that the unit made in cycle *e* + 2
or earlier is delivered, and none is made from *e* + 3 on. This holds
for ``GNT_OK`` and for the error grants owed after a skip or a parity
reset. Error grants of rejected requests are never dropped.

A grant made in cycle *m* goes into a four-entry output buffer and is
shown on the grant channel in *m* + 1 if the channel holds no grant in
*m* or its grant is taken in *m*. Otherwise it waits behind the grants
ahead of it and is shown in the cycle after the last of them is taken.
Seen from the ports, a grant of a packet that ended in cycle *e* is
therefore first shown in *e* + 3 at the latest, or later only if
``sem_gnt_valid_o`` was high in every cycle from *e* + 3 until it is
shown and at most three other grants were on the channel in those
cycles. Once the channel has shown no grant in a cycle from *e* + 3 on,
no grant of the packet follows.

A request taken in cycle *c* for a free semaphore with an empty queue,
while no other request is open in the unit, has its grant made in
*c* + 4 and shown in *c* + 5. Its fate depends only on the offset of
the end, as the table shows. A held grant channel moves only the cycle
in which a delivered grant is shown.

.. list-table:: Request in cycle *c*, end in cycle *e*
   :header-rows: 1
   :widths: 22 78

   * - End
     - Outcome
   * - *e* <= *c* - 2
     - The request is judged after the end and gets ``GNT_ERR_THREAD``.
   * - *e* = *c* - 1
     - The request is accepted and cancelled at its append. No grant.
   * - *e* = *c*
     - The request is appended and cancelled in its queue. No grant.
   * - *e* = *c* + 1
     - The grant is selected in the cycle the unit sees the end and is
       dropped when it is performed. No grant.
   * - *e* = *c* + 2
     - The grant is made in the cycle the unit sees the end and is
       delivered, shown in *e* + 3. The semaphore is released
       (completion) or revoked (expiry) one cycle after the thread's
       other semaphores.
   * - *e* >= *c* + 3
     - The grant is made before the end and shown in *c* + 5. The
       semaphore is released or revoked with the thread's others.

The table holds for ordered requests too. The pass that a completion or
expiry makes reaches the semaphore unit together with the end, so an
ordered request with *e* = *c* - 1 is cancelled as the table says
rather than rejected as a request after passing.

For example, a thread requests semaphore 5 in cycle 100 and completes
in cycle 102. Its ``GNT_OK`` is shown in cycle 105, even though the
thread counts as ended from cycle 104, and ``CNT_SEM_AUTO_RELEASE``
counts the semaphore. Had it completed in cycle 101, no grant would
follow. If ``sem_gnt_ready_i`` is low from cycle 103 to 160, the grant
stays on the channel until 161, and a new packet dispatched on the same
thread meanwhile can request semaphore 5 and be granted behind it. The
core tells the two grants apart by ``seq``.

A request that the ended packet left in a semaphore's queue stays there
as a cancelled entry until the unit takes it out, in a cycle that the
ports do not show. A request of the thread's next packet waits until
that entry has left its queue. Until then the order of the new request
against other threads' requests for its semaphore is free.

A revoke by a flush reaches the unit no later than the first beat of the
flush drop on the record stream, which is the only cycle the ports
show. For a revoked thread the rule above therefore holds with that beat
in place of *e* + 2, as a bound: no grant of the packet is made after
the beat.

Record stream
-------------

Records to the queue manager go out on a 128-bit AXI4-Stream master
port with two 64-bit records per beat. There is no TLAST.

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_enq_tvalid_o``
     - out
     - 1
     - A beat is presented.
   * - ``m_enq_tready_i``
     - in
     - 1
     - The queue manager takes it. The beat is held while this is low.
   * - ``m_enq_tdata_o``
     - out
     - 128
     - Record 0 in [63:0], record 1 in [127:64].
   * - ``m_enq_tkeep_o``
     - out
     - 16
     - ``16'h00FF`` for a beat with one record (record 0 only),
       ``16'hFFFF`` for two. No other value is used.

Record 0 of a beat comes before record 1 in stream order. When a beat
has one record, [127:64] is zero.

.. list-table:: Record (``record_t``, 64 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``reserved``
     - [63]
     - Zero.
   * - ``status``
     - [62:60]
     - ``rec_status_e``, below.
   * - ``last``
     - [59]
     - Set on the last record of a packet.
   * - ``copy``
     - [58:56]
     - Copy index, 0 to 7.
   * - ``cls``
     - [55:54]
     - Descriptor class of the packet, as dispatched.
   * - ``queue``
     - [53:46]
     - Queue, 0 in every drop record.
   * - ``length``
     - [45:32]
     - Packet length.
   * - ``handle``
     - [31:0]
     - Packet handle.

.. list-table:: Record status
   :header-rows: 1
   :widths: 8 26 66

   * - Code
     - Name
     - Meaning
   * - 0
     - ``REC_ENQUEUE``
     - Enqueue to ``queue``. Handle and length from the completion.
   * - 1
     - ``REC_DROP``
     - Dropped by the thread. Handle and length from the completion.
   * - 2
     - ``REC_DROP_TIMEOUT``
     - Synthesized drop after a watchdog expiry. Handle and length as
       dispatched.
   * - 3
     - ``REC_DROP_FLUSH``
     - Drop by the flush of a domain after a parity error. Handle and
       length from the completion for a packet that had completed and
       whose record is intact, otherwise as dispatched.
   * - 4
     - ``REC_DROP_MALFORMED``
     - The completion was malformed. Handle and length from the
       completion.

A packet with one record (an enqueue or any drop) has ``copy`` 0 and
``last`` 1. A packet with n copies has n records with ``copy`` 0 to
n-1, in that order, and ``last`` set on copy n-1 only. Codes 5 to 7 are
never sent.

APB
---

The register interface is an APB4 slave synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel_i``
     - in
     - 1
     - Select.
   * - ``apb_penable_i``
     - in
     - 1
     - Access phase.
   * - ``apb_pwrite_i``
     - in
     - 1
     - Write when high.
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address. Only word addresses are mapped.
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb_i``
     - in
     - 4
     - Byte strobes, honoured on every RW, RW1C and W1C field.
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored.
   * - ``apb_pready_o``
     - out
     - 1
     - High in the access phase of every access. Low while the register
       logic is in reset and in the first cycle after it, so an access
       whose setup phase falls before the block leaves reset completes
       in the second cycle out of reset.
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data.
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error on an access to an unmapped address.

Every access completes with zero wait states, except one that finds
``apb_pready_o`` low in reset (see the specification, section Reset).
The setup phase lasts exactly one cycle, as APB4 requires. The block
decodes the address and the direction in that cycle and takes the next
cycle as the access phase, which its protocol assertions check. A
master that holds the setup phase longer is outside the protocol, and
a write can then take effect twice.
An access to an unmapped address, or to an address whose bits [1:0] are
not zero, completes with ``apb_pslverr_o`` high, read data 0, and no
effect. A write to a read-only register or field is ignored without an
error. A write takes effect at the end of its access phase, so the new
value is seen by the block from the next cycle. The one exception is
``ERRLOG_POP``, whose pop reaches the error log in the cycle after the
access phase and takes effect at the end of that cycle. The write-only
registers (``QUAR_RELEASE`` and ``ERRLOG_POP``) act on any write,
whatever the strobes.

A read returns the value that its register shows in the setup phase.
The read data is registered at the end of the setup phase and held on
``apb_prdata_o`` through the access phase, so a change made in the
setup phase itself, or later, is not seen. A register shows a change
from the cycle after the one in which it is made. For example, a
dispatch handshake in cycle 100 moves ``CNT_DISPATCH_DATA`` in cycle
101. A read with its setup phase in cycle 102 (access phase in 103)
returns the new count, and one with its setup phase in 101 returns the
old count. Likewise a write whose access phase is in cycle 200 is seen
by a read whose setup phase is in 201, the earliest one that can
follow it. The error log is the one exception, because it leaves an
entry out from the cycle in which its pop acts (see ``ERRLOG_POP``).

Registers
---------

Offsets are in bytes. Every register is 32 bits wide and unlisted bits
read as zero.

The sizes can be reduced for verification (``rtl/adc_reduced.f`` gives
32 threads, 256 domains and 8 semaphores). The register map keeps its
layout in such a build. Bits of ``THREAD_EN`` and ``QUAR_STATUS`` for
threads that do not exist read 0 and ignore writes, and ``THREAD`` and
``AUX`` fields are zero-extended. The port structures keep their field
order at the build's widths, so every field above a narrowed thread,
domain or semaphore field moves down and the structure is narrower. For
example, the descriptor takes the low 124 bits of the 128-bit stream
word. Completion port 0 carries the lower half of the threads (0 to 15)
and port 1 the upper half.

.. list-table::
   :header-rows: 1
   :widths: 12 22 9 43 14

   * - Offset
     - Name
     - Access
     - Fields
     - Reset
   * - 0x000
     - ``CTRL``
     - RW
     - [0] ``DISPATCH_EN``
     - 0x0000_0001
   * - 0x004
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE``
     - 0x0000_0000
   * - 0x008
     - ``THREADS``
     - RO
     - [8:0] ``IN_FLIGHT``, [24:16] ``FREE``
     - 0x0100_0000
   * - 0x00C
     - ``QUAR_COUNT``
     - RO
     - [8:0] ``COUNT``
     - 0x0000_0000
   * - 0x010
     - ``STARVE_LIMIT``
     - RW
     - [7:0] ``LIMIT``
     - 0x0000_0008
   * - 0x014
     - ``WDOG_LIMIT``
     - RW
     - [19:0] ``LIMIT``
     - 0x0001_0000
   * - 0x018
     - ``QUAR_RELEASE``
     - WO
     - [7:0] ``THREAD``
     - 0x0000_0000
   * - 0x01C
     - ``BUILD``
     - RO
     - [0] ``EGRESS``, [15:8] ``MAX_COPIES``, [31:16] ``QUEUES``
     - per build
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - [15:0] ``ERR``, [16] ``LOG_OVERFLOW``
     - 0x0000_0000
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - [15:0] ``ERR``, [16] ``LOG_OVERFLOW``
     - 0x0000_0000
   * - 0x028
     - ``ERRLOG_DATA``
     - RO
     - [31:28] ``KIND``, [23:16] ``THREAD``, [15:0] ``AUX``
     - 0x0000_0000
   * - 0x02C
     - ``ERRLOG_POP``
     - WO
     - any write
     - 0x0000_0000
   * - 0x030
     - ``ERRLOG_STATUS``
     - RO, W1C
     - [5:0] ``COUNT`` (RO), [8] ``OVERFLOW`` (W1C)
     - 0x0000_0000
   * - 0x040 + 4k
     - ``THREAD_EN[k]``, k = 0 to 7
     - RW
     - [31:0] enable of threads 32k to 32k + 31
     - 0xFFFF_FFFF
   * - 0x060 + 4k
     - ``QUAR_STATUS[k]``, k = 0 to 7
     - RO
     - [31:0] threads 32k to 32k + 31 quarantined
     - 0x0000_0000
   * - 0x100
     - ``CNT_DISPATCH_DATA``
     - RW
     - [31:0] data dispatches
     - 0x0000_0000
   * - 0x104
     - ``CNT_DISPATCH_CTRL``
     - RW
     - [31:0] control dispatches
     - 0x0000_0000
   * - 0x108
     - ``CNT_DISPATCH_TIMER``
     - RW
     - [31:0] timer dispatches
     - 0x0000_0000
   * - 0x110
     - ``CNT_REC_ENQUEUE``
     - RW
     - [31:0] records with status ``REC_ENQUEUE``
     - 0x0000_0000
   * - 0x114
     - ``CNT_REC_DROP``
     - RW
     - [31:0] records with status ``REC_DROP``
     - 0x0000_0000
   * - 0x118
     - ``CNT_REC_TIMEOUT``
     - RW
     - [31:0] records with status ``REC_DROP_TIMEOUT``
     - 0x0000_0000
   * - 0x11C
     - ``CNT_REC_FLUSH``
     - RW
     - [31:0] records with status ``REC_DROP_FLUSH``
     - 0x0000_0000
   * - 0x120
     - ``CNT_REC_MALFORMED``
     - RW
     - [31:0] records with status ``REC_DROP_MALFORMED``
     - 0x0000_0000
   * - 0x130
     - ``CNT_RETAG``
     - RW
     - [31:0] re-tags that took effect
     - 0x0000_0000
   * - 0x134
     - ``CNT_SEM_GRANT``
     - RW
     - [31:0] grants with status ``GNT_OK``
     - 0x0000_0000
   * - 0x138
     - ``CNT_SEM_AUTO_RELEASE``
     - RW
     - [31:0] semaphores released by a completion
     - 0x0000_0000
   * - 0x140 + 4k
     - ``CNT_ERR[k]``, k = 0 to 15
     - RW
     - [31:0] events of error kind k
     - 0x0000_0000

Every other offset is unmapped: 0x034 to 0x03C, 0x080 to 0x0FC, 0x10C,
0x124 to 0x12C, 0x13C and 0x180 to 0xFFC.

The ``BUILD`` register reads 0x0040_0100 in the ingress build
(``EGRESS`` 0, ``MAX_COPIES`` 1, ``QUEUES`` 64) and 0x0100_0801 in the
egress build (``EGRESS`` 1, ``MAX_COPIES`` 8, ``QUEUES`` 256).

``THREADS`` and ``QUAR_COUNT`` show live counts. ``IN_FLIGHT`` counts
the threads that are running or done, ``FREE`` the threads in the free
pool whether enabled or not, and ``COUNT`` the quarantined threads. The
counts follow the port events with a lag. An expiry in cycle E shows in
``IN_FLIGHT`` and ``COUNT`` from E + 4. A ``QUAR_RELEASE`` write with
its access phase in cycle w, for a thread whose drop has already been
released, shows in ``COUNT`` and ``FREE`` from w + 4. The reset column
gives their value after reset with no traffic.

Register fields
~~~~~~~~~~~~~~~

``CTRL.DISPATCH_EN``
   When cleared, the dispatcher takes no further descriptor. Descriptors
   it has already taken are still linked and presented on the dispatch
   bus, and completions, releases and semaphores carry on.

``STATUS.INIT_DONE``
   Set when the domain table has been initialized after reset. The
   descriptor streams, completion ports and semaphore channels accept
   nothing before it is set.

``STARVE_LIMIT.LIMIT``
   A waiting data descriptor is dispatched next once this many control
   or timer descriptors have been dispatched since it became the head of
   the data queue. The count starts again at every data dispatch, so each
   waiting data descriptor waits for its own count. With 0 a waiting
   data descriptor always goes next.

``WDOG_LIMIT.LIMIT``
   Watchdog limit in cycles. A thread whose dispatch handshake is in
   cycle D expires in cycle D + ``LIMIT`` unless its completion
   handshake comes first. Limits of 1 and 2 act as 3. 0 disables the
   watchdog. A new value can make threads due from the fourth cycle
   after the access phase of the write. The reset value is 65,536
   cycles, about 136 µs. The specification gives the rule when the
   limit changes.

``QUAR_RELEASE.THREAD``
   A write releases the quarantined thread ``THREAD`` on behalf of
   software, as if its late completion had arrived. A write for a
   thread that is not quarantined is ignored. Reads return 0.

``IRQ_STATUS``
   Bit k (0 to 15) is set by any event of error kind k. Bit 16 is set
   when ``ERRLOG_STATUS.OVERFLOW`` goes from 0 to 1, so after clearing
   it software must also clear ``OVERFLOW`` to be told of the next
   overflow. Writing 1 clears a bit. A bit is set one cycle after its
   event, and a set in the same cycle as the clearing write wins. For an
   event in cycle E that overflows the log, a read finds ``OVERFLOW``
   from E + 1, the event's own bit from E + 2 and bit 16 from E + 3.

``IRQ_ENABLE``
   Bit k enables ``IRQ_STATUS`` bit k onto ``irq_o``.

``ERRLOG_DATA``
   The oldest entry of the 32-entry error log, or 0 when the log is
   empty. Reading does not remove it.

``ERRLOG_POP``
   Any write removes the oldest entry. Reads return 0. The pop is
   registered and acts in the cycle after the access phase, and has no
   effect if the log is empty in that cycle, so it removes an entry
   logged in the access phase of the write to an empty log. The log already leaves the popped entry out
   of ``ERRLOG_DATA`` and ``COUNT`` in that cycle, and the next transfer
   cannot take its read data earlier, so a read right after a pop always
   returns the next entry (or 0 when the pop emptied the log).

``ERRLOG_STATUS``
   ``COUNT`` is the number of entries, 0 to 32. An entry is visible in
   ``ERRLOG_DATA`` and ``COUNT`` from the cycle after its event.
   ``OVERFLOW`` is set when an error event could not be logged, because
   the log was full or because more than two events came in one cycle.
   It stays set until a 1 is written to it. An overflow in the access
   phase of the clearing write sets it again. The event wins, as it
   does in ``IRQ_STATUS``.

``THREAD_EN[k]``
   Bit i enables thread 32k + i for dispatch. A cleared bit stops the
   thread from being dispatched from the second cycle after the access
   phase of the write, and its core's count in the load balancing drops
   from the third. A set bit makes the thread eligible from the third
   cycle. A disabled thread that is in flight finishes normally and then
   stays in the free pool without being chosen.

``QUAR_STATUS[k]``
   Bit i is set while thread 32k + i is quarantined.

Counters
   Every counter is 32 bits, wraps, and can be written. A counter moves
   one cycle after the event it counts, and ``CNT_SEM_GRANT`` moves two
   cycles after its grant handshake. The dispatch counters count
   dispatch handshakes per class. The record counters count records in
   the beats handshaken on the record stream, so a beat with two records
   adds up to two. ``CNT_SEM_GRANT`` counts grant handshakes with status
   ``GNT_OK``. ``CNT_ERR[k]`` counts events of error kind k, including
   those that found the log full.

Error log entry and error kinds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A log entry (``err_log_t``) has ``KIND`` in [31:28], zero in [27:24],
``THREAD`` in [23:16] and ``AUX`` in [15:0]. ``AUX`` holds the domain
for tracker errors and the semaphore for semaphore errors.

For a completion event (kinds 0 to 4) ``THREAD`` is the thread named in
the completion and ``AUX`` is the domain that the tracker holds for that
thread. This is the domain of its latest dispatch, or the re-tag target
once the packet has been moved into it, and 0 for a thread not
dispatched since reset. A thread that has just returned to the pool can
already hold the domain of its next dispatch, which is linked a few
cycles before it is presented on the dispatch bus. The tracker's other
events carry the thread of their packet and its domain. A flush logs
its cause and ``ERR_FLUSH`` with the thread of the cause (the linking
thread for a domain-table error, the tail for a tail error, the head for
a record error). ``ERR_PARITY_SEM`` has ``THREAD`` 0, and the other
semaphore events carry the thread of the message or of the revoked
owner.

.. list-table::
   :header-rows: 1
   :widths: 7 24 14 55

   * - Kind
     - Name
     - ``AUX``
     - Event
   * - 0
     - ``ERR_DUPLICATE``
     - domain
     - A second completion of a thread that is done.
   * - 1
     - ``ERR_LATE``
     - domain
     - A completion of a quarantined thread.
   * - 2
     - ``ERR_UNKNOWN``
     - domain
     - A completion of a free thread or with a stamp that does not
       match.
   * - 3
     - ``ERR_WRONG_PORT``
     - domain
     - A completion on the port that does not carry its thread.
   * - 4
     - ``ERR_MALFORMED``
     - domain
     - A malformed outcome, sent as a ``REC_DROP_MALFORMED`` record.
   * - 5
     - ``ERR_TIMEOUT``
     - domain
     - A watchdog expiry.
   * - 6
     - ``ERR_PARITY_DOMAIN``
     - domain
     - Parity error on a domain-table entry.
   * - 7
     - ``ERR_PARITY_RECORD``
     - domain
     - Parity error on a record RAM entry.
   * - 8
     - ``ERR_PARITY_CONTEXT``
     - domain
     - Parity error on a context RAM entry.
   * - 9
     - ``ERR_TAIL``
     - domain
     - A domain-table tail that is still in its domain but is not the
       tail.
   * - 10
     - ``ERR_PARITY_SEM``
     - semaphore
     - Parity error on a semaphore entry, or on the stored sequence
       number of a request for the semaphore. ``THREAD`` is 0.
   * - 11
     - ``ERR_SEM_THREAD``
     - semaphore
     - A request from a thread that is not running or with a stale
       stamp.
   * - 12
     - ``ERR_SEM_STALE``
     - semaphore
     - A release or skip from a thread that is not running or with a
       stale stamp, ignored.
   * - 13
     - ``ERR_SEM_REQUEST``
     - semaphore
     - A second pending request, a request for a semaphore already
       held, an ordered request after passing, a skip that cancels a
       waiting ordered request, or a release of a semaphore that is not
       held. For the skip, ``AUX`` is the semaphore of the cancelled
       request.
   * - 14
     - ``ERR_SEM_REVOKE``
     - semaphore
     - A semaphore revoked from a thread on expiry or flush.
   * - 15
     - ``ERR_FLUSH``
     - domain
     - A domain flushed after a parity or tail error.

Error event timing
~~~~~~~~~~~~~~~~~~

Every error event has a cycle, which we call its event cycle. The entry
is written to the log in that cycle, so a read whose setup phase is in
the next cycle or later finds it in ``ERRLOG_DATA`` and ``COUNT``. The
event moves ``CNT_ERR`` and sets its ``IRQ_STATUS`` bit in the next
cycle, so reads find those one cycle later than the entry, and
``irq_o`` (with the bit enabled) rises two cycles after the event. For the events that a port
transfer or the watchdog causes, the event cycle is fixed, as the table
gives. The others come from inside the block (parity, tail checks,
flushes and revokes) and have no fixed cycle against the ports.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Kinds
     - Cause in cycle C
     - Event cycle, source
   * - 0 to 4 (``ERR_DUPLICATE``, ``ERR_LATE``, ``ERR_UNKNOWN``,
       ``ERR_WRONG_PORT``, ``ERR_MALFORMED``)
     - Completion handshake on port p
     - C + 2, completion port p
   * - 5 (``ERR_TIMEOUT``)
     - Expiry cycle of the thread (specification, section Watchdog)
     - C + 2, tracker
   * - 11 (``ERR_SEM_THREAD``), and 13 (``ERR_SEM_REQUEST``) of a
       request
     - Request handshake
     - C + 2, semaphore requests
   * - 12 (``ERR_SEM_STALE``), and 13 (``ERR_SEM_REQUEST``) of a
       release or skip
     - Release or skip handshake
     - C + 2, semaphore releases
   * - 6 to 10, 14 and 15
     - No port transfer
     - Free

A request from a thread that has held error grants and no pending
request waits in the check register until those grants have been made
(:doc:`semaphores`, Backpressure and progress). Its ``ERR_SEM_THREAD`` or
``ERR_SEM_REQUEST`` event therefore comes later than C + 2, in the cycle
after it is checked, and has no fixed cycle against the ports.

The events of one cycle take the free places of the log in source
order, two at most (see Meeting points for the order). An event that
finds no place is counted in ``CNT_ERR`` and sets its ``IRQ_STATUS``
bit and ``OVERFLOW``, but is not logged.

For example, with 31 entries in the log, a wrong-port completion on
port 1 and a request of a thread that is not running are both taken in
cycle 100, and a thread expires in cycle 100 as well. The three events
fall in cycle 102. The completion takes the last place, the timeout and
the request are dropped and counted, ``OVERFLOW`` is set, and
``COUNT`` reads 32 from cycle 103.

Interrupt
---------

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``irq_o``
     - out
     - 1
     - Level, active high, from a flop. High while any bit of
       ``IRQ_STATUS`` is set together with its bit in ``IRQ_ENABLE``,
       and it changes in the same cycle as those registers.

Software finds the cause in ``IRQ_STATUS``, reads the details from the
error log, and clears the status bits it has handled. Because an event
sets its bit again in the cycle it occurs, a clear never loses an event.

Meeting points
--------------

The table lists every case in which two requests meet on one address or
resource in one cycle, or close enough to interact, with the outcome or
the statement that the order between them is free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two completions in one cycle, one on each port
     - Both are taken. If their threads are in different domains the
       order of their records is free. In one domain the records follow
       dispatch order whatever the order of the completions.
   * - Completion of a thread in the cycle its predecessor is released
     - The thread is selected for release directly from the completion,
       so the four-cycle latency holds.
   * - Second completion of a done thread, or second late completion of
       a quarantined thread
     - Dropped. It is logged as ``ERR_DUPLICATE`` (``ERR_LATE``) while
       the tracker still holds the thread and as ``ERR_UNKNOWN`` once
       the thread is back in the pool. The order is free, because the
       ports do not show when the thread returns (see the specification,
       section Completion classification).
   * - Two completions of one thread in one cycle (one on the wrong port)
     - The one on the wrong port is logged as ``ERR_WRONG_PORT`` and
       dropped. The other is classified as if it were alone.
   * - Completion and watchdog expiry of one thread
     - A completion whose handshake is in or before the expiry cycle
       wins. It is accepted, no timeout drop is made and no
       ``ERR_TIMEOUT`` is logged. A completion whose handshake is after
       the expiry cycle is late.
   * - Two threads reaching the limit in one cycle (limit lowered)
     - They expire one per cycle, lowest thread first.
   * - Dispatch into a domain and release of that domain's only entry
     - The dispatch is linked correctly in either order, and its record
       comes after the released one. If the tail leaves in the cycle the
       new entry is linked, the new entry becomes the head.
   * - Back-to-back dispatches into one domain
     - Linked in dispatch order at one per cycle.
   * - Descriptors waiting on several streams
     - Control first, then timer, then data, except that a data
       descriptor goes next once ``STARVE_LIMIT`` others have been
       dispatched since it became the head of the data queue. The order
       within one stream is kept.
   * - ``m_enq_tready_i`` held low
     - The beat is held. Releases collect in the arbiter's queue, and
       the release engine stops only when the queue cannot take two more.
       Completions, dispatches and semaphores carry on, and the watchdog
       keeps running.
   * - Re-tag into a domain receiving dispatches
     - The domain is held while the re-tagged packet is inserted, and
       dispatches into it wait (at most two cycles per insertion). The
       re-tagged packet is older than every such dispatch, so its record
       comes first.
   * - Two re-tags into one domain
     - Inserted one after the other, each at the place given by its
       stamp.
   * - Release of a domain's head and a re-tag into that domain
     - The head waits while the domain is held, then both are ordered
       by stamp.
   * - Dispatch or re-tag into a domain being flushed
     - Waits until the flush is over, then the domain starts empty.
   * - Semaphore request and release of one semaphore in one cycle,
       different threads
     - Both are taken. The release frees the semaphore, and the request
       joins the queue in the same cycle and is granted by a later
       decision, behind any earlier waiter.
   * - Semaphore request and release of one semaphore in one cycle, by
       its owner
     - The request is checked before the release, so it finds the
       semaphore held and gets ``GNT_ERR_REQUEST``. The release is
       applied.
   * - Skip and ordered request of one thread checked in one cycle
     - The skip counts first, so the request gets ``GNT_ERR_REQUEST``.
       Taking the request first would let it wait for a turn that the
       skip has already handed on.
   * - Request for a semaphore that the thread already holds
     - ``GNT_ERR_REQUEST``, logged as ``ERR_SEM_REQUEST``. The thread
       keeps the semaphore and no queue changes.
   * - Skip while an ordered request of the thread waits for its turn
     - The request is cancelled with ``GNT_ERR_REQUEST`` and the skip is
       reported. A request already queued stays queued.
   * - Semaphore request or release and completion or expiry of its
       thread
     - A request with its handshake two or more cycles after the
       completion handshake or expiry cycle gets ``GNT_ERR_THREAD``, and
       such a release or skip is logged as ``ERR_SEM_STALE``. An earlier
       message is handled as from a running thread. A pending request is
       cancelled without a grant. A skip taken in the cycle after the
       completion handshake or expiry cycle is applied as from a running
       thread that has not passed, and can cancel a waiting ordered
       request, which is logged as ``ERR_SEM_REQUEST`` and gets no
       grant.
   * - Semaphore release, skip or request of a running thread whose
       domain is being flushed
     - From the cycle of the beat that carries the thread's flush drop,
       a release or skip is logged as ``ERR_SEM_STALE`` and a request
       gets ``GNT_ERR_THREAD``. Between the start of the flush and that
       beat the outcome is free, because the revoke falls in a cycle
       that the ports do not show. A release then either frees the
       semaphore and logs nothing, or is logged as ``ERR_SEM_STALE``
       and the semaphore, still held, is revoked with
       ``ERR_SEM_REVOKE``. Either way the semaphore is freed exactly
       once. A skip is applied or logged as ``ERR_SEM_STALE``, and a
       request is taken and later cancelled, or gets ``GNT_ERR_THREAD``.
       Once a semaphore that the thread held is granted to another
       thread without a release, the revoke has been applied. Every
       later message of the thread is then stale and a later completion
       is late.
   * - Completion of a running thread whose domain is being flushed
     - A completion with its handshake in the cycle of the beat that
       carries the thread's flush drop, or later, is late. Between the
       start of the flush and that beat the outcome is free, for the
       same reason. As the completion comes later it is:

       #. accepted, and the packet leaves with its own records, when
          its domain releases it before the flush reaches it,
       #. accepted, and the flush drop carries the completion's handle
          and length,
       #. accepted, and the flush drop carries the handle and length of
          the dispatch,
       #. late, and the flush drop carries the handle and length of the
          dispatch.

       An accepted completion logs nothing and its semaphores count as
       automatic releases (``CNT_SEM_AUTO_RELEASE``). A late one logs
       ``ERR_LATE``, and each semaphore that the thread held is logged
       as ``ERR_SEM_REVOKE``. The thread returns to the pool in every
       case, because a late completion frees a revoked thread. For
       example, while ``m_enq_tready_i`` is low the drop's beat waits
       but the revoke does not, so a completion taken then can be late
       although the drop has not left.
   * - Grant and the end of its thread
     - A grant made before the end is applied is still delivered, and
       the semaphore is then released (completion) or revoked (expiry,
       revoke) with the thread's others. A later one is not made. The
       cycles are given under Grants around a thread end.
   * - Expiry of a domain's head whose finished successor fails parity
       on its record
     - The pair does not form. The head leaves alone as
       ``REC_DROP_TIMEOUT`` with its dispatched handle and length, as
       it would without the fault, and only ``ERR_TIMEOUT`` is logged
       for it. The domain is then flushed from the successor:
       ``ERR_PARITY_RECORD`` and ``ERR_FLUSH`` carry the successor's
       thread, and the successor and every packet behind it leave as
       ``REC_DROP_FLUSH``, the successor with its dispatched handle and
       length.
   * - Parity failure of a semaphore and any operation on it
     - The semaphore is reset. A request checked in that cycle gets
       ``GNT_ERR_PARITY``, a release of it is dropped without a log, and
       the former owner is not told. Queued waiters get
       ``GNT_ERR_PARITY``.
   * - APB write to a counter in the cycle it increments
     - The written value wins and that cycle's increment is lost. The
       increment lands one cycle after the event it counts, or two
       cycles after the grant handshake for ``CNT_SEM_GRANT``.
   * - APB write 1 to an ``IRQ_STATUS`` bit in the cycle an event sets it
     - The bit stays set.
   * - ``ERRLOG_POP`` acting in a cycle that logs new events
     - Both happen. The pop acts in the cycle after the access phase of
       its write, removes the oldest entry and frees its place for the
       new entries of that cycle, so a full log with a pop still takes
       one new entry. An event in the access phase of the pop itself
       meets the full log and sets ``OVERFLOW``.
   * - More than two error events in one cycle
     - The first two in source order are logged: completion events of
       port 0, then of port 1, then the tracker's timeout, context
       parity and flush events, then the semaphore unit's request events
       and its release, skip, revoke and parity events. The others are
       counted and set ``OVERFLOW``.
   * - ``QUAR_RELEASE`` and a late completion of the same thread
     - Either one, or both in one cycle, sets the thread's release flag.
       The thread returns to the pool only once its drop has also been
       released. While the thread is still quarantined, the second one
       is again a late completion or has no effect. Once the thread has
       returned to the pool, a late completion is unknown (the thread
       is free or carries a new stamp) and a register release is
       ignored.
   * - ``QUAR_RELEASE`` written around the expiry of its thread
     - A write reaches the tracker in the cycle after its access phase.
       A release that reaches the tracker before the expiry has been
       applied, or in the same cycle, finds the thread running and is
       ignored, so a write whose access phase is in the expiry cycle or
       earlier has no effect. The thread then waits for its late
       completion or another register release.
   * - ``QUAR_RELEASE`` before the thread's drop is released
     - Only the flag is set. The thread stays out of the pool until its
       drop is released.
   * - ``THREAD_EN`` change against a thread in flight
     - The thread is not affected until it returns to the pool. A
       thread that is disabled while the dispatcher offers it is
       withdrawn from the second cycle after the access phase of the
       write, and that cycle dispatches nothing. An enable takes effect
       one cycle later than a disable, because the dispatcher picks
       one cycle ahead.
   * - ``CTRL.DISPATCH_EN`` cleared against a dispatch in progress
     - Every descriptor that the dispatcher has already taken is still
       linked and presented. No further descriptor is taken.
   * - ``WDOG_LIMIT`` lowered below the elapsed time of running threads
     - Each such thread becomes due in the fourth cycle after the access
       phase of the write, and they expire one per cycle, lowest thread
       first. No expiry is skipped.
   * - ``WDOG_LIMIT`` set to 0, then to a limit again
     - No thread becomes due while it is 0, but threads already due
       still expire. Threads keep their dispatch cycle and are checked
       against the new limit when it is set. A thread that has run for
       more than 2\ :sup:`20` cycles meanwhile becomes due as soon as a
       limit is set.
   * - Parity error on a domain's head entry while completions arrive
     - The domain is flushed in list order. A completion of an entry
       that is still running is accepted or late as given above for a
       domain being flushed.

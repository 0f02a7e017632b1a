Verification plan
=================

The block is verified against one transaction-level reference model
that is written from the specification alone. The top-level testbench
drives every port of ``adc_top`` with behavioral models of the
descriptor source, the core cluster and the queue manager, and a
scoreboard compares every record with the model's prediction. Units
whose corner cases are hard to reach from the top get a testbench of
their own. Expected values always come from the model or from an
independent implementation in the testbench, never from the design.

Every test is self-checking and runs on a fixed seed. At the end of its
traffic it drains the block and checks that every packet has left, that
every semaphore request has been answered, and that the status
registers and counters match the model. It then prints one result line
(``TEST name PASS`` or ``TEST name FAIL`` with the first error) and one
``MEASURE name value`` line for each figure it measures. Assertions in
the RTL are on in every run. Tests run from random initial state (every
flop and memory not under reset starts random), so that a dependence on
initial values shows up.

Testbench architecture
----------------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Function
   * - Descriptor source
     - Drives the three descriptor streams with random classes, domains
       (uniform, a range, or a hot domain with a given share) and
       lengths. Each handle names its packet, so a record can be traced
       back to its dispatch.
   * - Core cluster
     - Takes dispatches with random ready, and runs every thread for a
       random number of cycles. A thread may request and release
       semaphores in either mode, skip, enqueue, drop, send copies,
       re-tag, rewrite its handle and length, send a malformed outcome,
       or hang. A hung thread either never completes or completes late.
       It can also send duplicate, unknown, stale and wrong-port
       completions on purpose.
   * - Queue manager
     - Takes the record stream with ``m_enq_tready_i`` low on a random
       share of cycles, and splits beats into records by ``TKEEP``.
   * - APB agent
     - Reads and writes registers, pops the error log, and releases
       quarantined threads that the core cluster has marked as hung for
       good.
   * - Reference model
     - Keeps each domain's list of packets in flight, applies
       completions, expiries, re-tags, flushes and quarantine as the
       specification states, and predicts for each record the packet,
       queue, copy, status, handle and length, and the set of records
       that must precede it. It also predicts every error event and
       counter.
   * - Scoreboard
     - Matches each record against the model. It flags a record the
       model does not expect, a record that breaks an ordering rule, a
       record with wrong fields, and a packet with missing or extra
       records at the end of the test.
   * - Semaphore checker
     - Checks that no semaphore is granted to two threads at once, that
       an ordered grant never overtakes an older thread of its domain
       that has not passed, that every request gets exactly one grant
       or is cancelled by its thread's end, and that every error grant
       has the status the specification gives.
   * - Latency and throughput monitors
     - Time every packet from the completion of its last predecessor to
       its first record, every recovery from expiry to the first
       successor's record, and records per cycle over a window, and
       report them against the targets.
   * - Head-bound monitor
     - Times every packet from the latest cycle in which the ports allow
       it to be the finished head of its list to its first record, and
       fails the test when the wait is above the release bound of the
       specification. It runs in every top-level test.
   * - Progress watchdog
     - Fails the test when no record, grant or dispatch happens for a
       set number of cycles while work is pending.

The model decides timing only where the specification does. Where the
order of two records is free (different domains, or a re-tag hold that
the rules do not require), the scoreboard accepts either order.

The watchdog is the one place where the model needs cycle timing. It
applies the specification's rule cycle by cycle. Every thread is armed
from its dispatch handshake until its end reaches the watchdog (three
cycles after the completion handshake), becomes due against the limit
in effect three cycles earlier, and the lowest due thread takes the
slot of each cycle. The model therefore knows every expiry cycle, also
under a backlog of expired threads and while a new limit takes effect,
and decides between completion and expiry by the rule that a completion
with its handshake in or before the expiry cycle wins.

The semaphore checker judges every request, release and skip against
its thread's state in the cycle of its handshake, with the thread ended
from the second cycle after its completion handshake or expiry cycle,
as the interface document gives it. Each message therefore has one
expected answer and one expected log entry or none. The exception is a
thread of a domain being flushed, whose revoke the ports do not show.
From the test's fault injection until the beat of the thread's flush
drop, a release or completion has two allowed outcomes, and the model
keeps the events of the second (``ERR_SEM_STALE`` with the semaphore's
``ERR_SEM_REVOKE``, or ``ERR_LATE`` with the thread's revokes) as one
group. Once the log has been read, a group must have reached it whole
or not at all, and its events then count as exact. A late completion
must also have left a flush drop with the dispatched handle and length,
and an accepted one counts its semaphores as automatic releases.

Around a thread end the checker applies the interface's rule for
grants. A grant of an ended packet must have been made by the second
cycle after the completion handshake or expiry, and the checker reads
from the grant channel whether it can have been. A grant shown later
is accepted only if the channel held a grant in every cycle since then
and at most three others were ahead of it. A request taken on an idle
unit (unordered, its semaphore free for 16 cycles, no other request open
and none cancelled in the last 300 cycles) is predicted exactly: its
grant is made four cycles after the handshake, is dropped or delivered
by the rule, and a delivered grant must be shown in the cycle after it
is made or after the grant ahead of it is taken. An error grant of
another request taken up to two cycles later can take the select slot,
so such a request loses the exact prediction.

A request is a second pending request only if the grant of its thread's
earlier request was made after the handshake. The channel shows that
grant one cycle after it is made at the earliest, and later while it is
held, so a request taken while the earlier grant may already have been
made has two readings. The checker tells them apart by the ports'
timing. Such a grant is made four cycles after its request and three
cycles after its semaphore is freed by another owner at the earliest.
When the earlier grant is shown by the cycle after the request, the
request was not a second one, and when no grant made by the request's
cycle could have been shown so late, it was. Otherwise the request's own
answer decides, and a request that draws no answer was a second one only
if the earlier grant never came. Until then its ``ERR_SEM_REQUEST`` is
expected as optional. Under either reading a request is judged by its
thread's state at the handshake, however long it waits in the check
register, so ``GNT_ERR_THREAD`` to a thread that was running then fails
every test, unless the request was taken in a flush window.

A request from a thread that has held error grants and no pending
request waits in the check register until those grants have been made,
and it is pending until that final check. A release or skip taken in
the cycle of its handshake counts before it. The unit takes no release
or skip during the wait, so one offered then counts after the request.
An end of the thread during the wait cancels the request with no grant
and no log entry, even when the handshake refused it. The
``ERR_SEM_REQUEST`` of such a refused request is therefore optional
until its error grant is shown or its thread ends unanswered. Once a
held error grant of the thread is shown that cannot have been made
before the end reached the unit, any grant for the request fails the
test. In a cycle where the grant port shows no grant while a held error
grant counted before the handshake is still to come, the request is
known to wait, and a release or skip taken between its handshake and
that cycle fails the test unless the thread had ended by then.

The ports do not show the ordered turn, so a skip after an ordered
request may either cancel it with ``GNT_ERR_REQUEST`` or leave it
queued. For a request that waits for its thread's held error grants
the checker narrows this down. If the thread surely had its turn at the
handshake, a skip offered during the wait, which is taken after the
final check, must not cancel the request. This is taken to be
the case when every older thread of the domain has passed, and neither
a pass in the domain, the first record of a re-tag into it nor the
thread's dispatch falls in the last 3 x NUM_THREADS + 8 cycles. No
re-tag into the domain may be open, no flush of it under way, and no
request of the thread cancelled in the last 300 cycles, whose node could
still be linked and hold the join in ``READY``. If an older thread of the domain had not
passed three cycles before the skip, the skip must cancel the request.
An error grant for a request that may have been a second one is always
accepted. A ``GNT_ERR_REQUEST`` is matched to a refused request, a
possible second request or an ordered request followed by a skip before
any other request of the same thread and semaphore, because an
accepted request cancelled by its thread's end may seem to have had its
grant made in time when the grant channel is held.

Every test except ``regs``, the error log tests and the register race
tests reads the error log while it runs. The
APB agent polls ``ERRLOG_STATUS`` whenever it is otherwise idle, then
reads and pops each entry. Each entry must match an event that the model
expects, by kind, thread and ``AUX``, and at the end of the test every
expected event must have been read. Two cases are given a set instead of
one value. A second completion of a done or quarantined thread may be
logged under either of two kinds (the specification leaves this free
until the packet's record has left), and ``AUX`` of a completion event
for a thread that has just returned to the pool may be the domain of any
descriptor waiting for dispatch, because the thread can already be
linked to it. The agent reads one entry per four cycles, so tests with
more error events than that overflow the log.

The model tags every event that has a port cause with its source
(completion port 0 or 1, the watchdog, semaphore requests or releases)
and the cycle of the cause, and the event cycle follows from the
interface's table of error event timing, two cycles later for every
such source. From these and the agent's own pops the model keeps the
log cycle by cycle, so each ``ERRLOG_STATUS`` and ``ERRLOG_DATA`` read
of the agent is checked exactly, and at the end the events that were
never read must be exactly those the log dropped. The first event
without a fixed cycle, or one that may not happen, ends this check for
the rest of the test, and ``MEASURE log_prediction`` tells which. From
then on the events that found the log full are checked only through
the counters, which the model predicts exactly for every kind. The
directed tests ``errlog_full`` and ``errlog_mix`` stop the reader and
predict every kept and every dropped entry.

The register tests use a second model, of the register block cycle by
cycle. A write acts in its access phase and is visible from the next
cycle, except a write to ``ERRLOG_POP``, which acts in the cycle after
its access phase and frees its place for the entries logged in that
cycle. An error event of cycle E is written to the log in E, and sets
its ``IRQ_STATUS`` bit and moves its counter in E + 1. A counted
handshake of cycle H moves its counter in H + 1. ``irq_o`` is compared
with the model in every cycle. A read must return exactly what the
model shows in its setup phase, with a pop that acts in that cycle
already applied to the log. The tests first check the event cycle of a
wrong-port completion on each port and of a request of a thread that is
not running against the rise of ``irq_o`` (two cycles after the event),
twice each, and every later event must then raise ``irq_o``, set its
bit and fill its log place in the cycles the model gives.

Release bound at the ports
--------------------------

The specification bounds the time a finished head stays in its list
(section Release engine), but the ports show neither the cycle in which
a packet becomes a finished head nor the cycle in which it leaves its
list. The head-bound monitor (``dv/tb/adc_tb_bound.svh``) therefore
starts each packet's wait at the latest cycle the ports allow and ends
it at the packet's first record, so it can only measure a wait shorter
than the true one. For a packet P of domain A with effective domain E
(its re-tag target, or A itself) the start is the latest of these
cycles:

* the cycle after P's completion handshake, or after its expiry cycle,
* the latest first record of any packet dispatched into A or E,
* the latest first record of a packet older than P re-tagged into A or
  E,
* the latest flush drop of A or E, which restarts the wait.

Younger packets in these sets can only move the start later. If a
packet of A older than P is still open when P's record is taken, it has
left A by a re-tag in a cycle the ports do not show, and P is not
measured.

The wait counts the cycles after the start, up to and including the
record, in which ``m_enq_tready_i`` is high, less one for every applied
expiry and one for every record with a copy number above 0, which holds
the arbiter. It must not exceed ``HEAD_BOUND`` (2 x NUM_THREADS + 8,
the specification's figure, set in that one constant) plus 8 cycles.
Two of these are the path from the completion to the record of an idle
release, and six are the beats of unicast records that can wait ahead
of it in the arbiter's queue, skid and output beat.

A re-tag that goes through the inserter leaves A without a record. When
the packet right behind it in A is done without a re-tag and its record
comes first, that record shows that the re-tag has left. The monitor
then measures from the later of the two starts and allows twice the
bound, one for the re-tag to leave and one for the packet behind it.
The re-tag's start also takes the records of older re-tags into its
target, because a pending one holds it back, and the pair is not
measured while such an older re-tag has no record yet. A test of the
re-tag rule (``retag_web``) sets the monitor's ``retag_moves`` switch,
and the pair is then measured in that case too, because such a re-tag
head moves on into its target and waits there.

The same reasoning covers a re-tag of P into E while an older packet of
E is still open when P's record is taken. That packet has finished with
a re-tag of its own and left E by it, or the model reports an order
violation. P is then measured from the latest completion of those older
packets (and the records of older re-tags into their targets) and is
allowed twice the bound.

For example, head H of domain 40 completes in cycle 1,000 and no older
packet of 40 or older re-tag into 40 is open. Its record is taken in
cycle 1,120, ``m_enq_tready_i`` was low in 30 of the cycles from 1,002
to 1,120 and one expiry was applied. The wait is 119 - 30 - 1 = 88
cycles. ``MEASURE head_wait_max`` gives the longest wait of each test
and ``MEASURE retag_leave_wait_max`` the longest of the second kind.

Port digest
~~~~~~~~~~~

Every top-level test also prints ``MEASURE port_digest`` at its end, a
64-bit digest of every output port of ``adc_top`` in every cycle in which the reset input is high. The
environment folds the ports in as it samples them, four time units
after the clock edge, once the testbench has driven the inputs of the
cycle. The digest checks nothing by itself. Two versions of the RTL that agree at every output port in
every cycle of a test give the same digest for its seed on one
simulator, so it shows whether a change that is meant to keep the ports
cycle for cycle (a retimed commit, a restructured module) really does.

A payload is taken only in the cycles in which it carries data, because
its value in the other cycles is free and a design may register it
differently without any effect at the ports. Every ready, valid,
``apb_pready_o`` and ``irq_o`` are taken in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Output
     - Taken
   * - ``m_enq_tdata_o``, ``m_enq_tkeep_o``
     - While ``m_enq_tvalid_o`` is high
   * - ``dsp_data_o``
     - While ``dsp_valid_o`` is high
   * - ``sem_gnt_data_o``
     - While ``sem_gnt_valid_o`` is high
   * - ``apb_prdata_o``, ``apb_pslverr_o``
     - In the access phase while ``apb_pready_o`` is high (``PSEL``,
       ``PENABLE`` and ``PREADY`` high), for reads and writes
   * - Every other output
     - Every cycle

The ports of a cycle are folded in 64 bits at a time, each word by an
exclusive or, a multiply and a right shift by 33. The shift matters,
because with a multiply alone a changed bit only reaches the digest's
bits above it, and two changes of the top bit of a word cancel. An
unknown bit in a taken value changes the digest, so X and 0 are told
apart. Cycles in reset are left out, also those of a reset in the middle
of a test. The digest is printed whether the test passes or fails, and a
test that stops without its result line prints none.

``dv/tb/compare_digests.py`` takes two run folders of ``make test-one``
(the ``OUT`` given to it), two files of its printed output, or two
single test logs. It prints ``equal``, ``different`` or ``missing`` for
every top-level test and exits with 1 if any test is different or is
missing its digest in either run. For example, with the list run once
on each version into ``$OUT_A`` and ``$OUT_B``::

   python3 dv/tb/compare_digests.py $OUT_A $OUT_B

Unit testbenches
----------------

Each unit testbench drives its unit's ports directly, carries its own
model of the unit written from this specification and the unit's
chapter, and runs its tests one after the other from one reset or
selected by name. The tracker and the semaphore unit are the hardest
units and get the most tests.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bench
     - Tests and what they cover
   * - ``tb_trk``
     - ``init`` (table initialization and ready), ``one_domain_256``,
       ``random`` (every outcome and backpressure), ``latency`` (direct
       release and chains), ``link_release_race``,
       ``expire_vs_completion``, ``expiry_latency`` (alone, during a
       chain, back to back), ``quarantine`` (both flags in either order,
       drop held by backpressure, register release of a thread that is
       not quarantined), ``bad_completions``, ``retag`` (the worked
       example of the specification, a flow moved under load, random
       re-tags with hangs), ``chain_limit``, ``parity_head``,
       ``parity_domain``, ``parity_context``, ``turn`` (turn and passed
       flags against the model after random skips), ``reset_traffic``,
       ``retry_insert`` (a random mix of re-tags behind heads that
       compete for the slot, then directed rounds in which a re-tag
       commits in the cycle an older head of its target would commit,
       so that the head loses and the insertion is written at the
       retry's pick, query or commit, each round checked to reach its
       stage), ``expiry_keep_overflow`` (expiries that lose their slot
       in consecutive cycles behind a full skid until both keep entries
       are full, every head ahead of its successor within the release
       bound once the port opens).
   * - ``tb_sem``
     - ``accept`` (closed channels, then a stale request in the first
       cycle), ``unordered_fifo``, ``ordered_turn`` (dispatch order
       whatever the request order), ``request_errors`` (several ordered
       semaphores in one turn, the rules after passing, a second pending
       request, a skip against a waiting request), ``stale``,
       ``end_cancel`` (waiters at head, middle and tail, release and
       revoke), ``parity``, ``backpressure`` (a stalled grant channel),
       ``random_basic``, ``random_ends``, ``random_contention``,
       ``reset_traffic``, and by name ``second_many`` (six threads with
       4 to 40 second requests each and the owner's nested request,
       then with grant backpressure and an expiry while grants are
       held), ``grant_waits`` (a ``GNT_OK`` that gives up its slot for
       an older error grant of its thread behind a full output buffer)
       and ``held_full`` (a held count filled to its end with the
       watchdog off, 5.2 million cycles).
   * - ``tb_err``
     - ``expiry_cycle``, ``end_near_expiry``, ``back_to_back``,
       ``limit_lowered``, ``limit_raised``, ``limit_zero``,
       ``redispatch``, ``aged_and_wrap``, ``log_order``, ``log_full``,
       ``counts``, ``random``.
   * - ``tb_enq``
     - Records and copy expansion, packing, ``TKEEP``, counts, output
       hold, cut-through latency, a full release queue, throughput under
       backpressure, reset in mid-traffic and the first cycle after it.
   * - ``tb_regs``
     - ``PREADY`` in reset and the first cycle after it, reset values,
       zero wait states, access types, W1C, interrupt, ``PSLVERR``,
       counters and a counter write in the cycle it increments, carries
       into every byte of every counter, outputs, reset in mid-traffic.
       The register list is also checked against the C register header.
   * - ``tb_dsp``
     - Core balancing and thread choice against an independent model,
       one dispatch per cycle, pool exhaustion, random backpressure, the
       credit limit, thread and dispatch enables, the stamp-span guard,
       reset under traffic.
   * - ``tb_inq``
     - Class priority, the starvation bound at limits 0, 2, 8 and 255 and
       when it changes, full queues, one descriptor per cycle, intake
       closed before initialization, reset under traffic.
   * - ``tb_ram``
     - Every RAM shape of the design against an independent model of its
       placement in the macros, read of the address being written (old
       data), and parity injection.

Top-level tests
---------------

Each top-level test runs on a fixed seed in the build or builds given in
its test list. The testbench and the model take every size from
``adc_pkg``, so the same tests run in the reduced builds
(``ingress_reduced`` and ``egress_reduced``, 32 threads, 256 domains and
8 semaphores). The list runs ``smoke``, ``random``, ``latency``,
``chains``, ``one_domain_256`` (all 32 threads in one domain),
``load_balance`` and ``regs`` there, which take a few seconds each. The first group exercises the normal data path and
measures the targets, and the second the errors, semaphores and resets.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it covers
   * - ``smoke``
     - A few hundred unicast packets with no errors.
   * - ``random``
     - Every outcome, re-tags, copies (egress), semaphores and 10%
       backpressure, checked end to end.
   * - ``one_domain_256``
     - All traffic in one domain with all 256 threads in flight and
       back-to-back dispatches.
   * - ``link_release_race``
     - A dispatch into a domain whose only entry completes from three
       cycles before to fourteen cycles after the new entry's link, with
       and without a re-tag of the old entry.
   * - ``chains``
     - Chains of 3 to 24 finished packets behind a late head, which must
       leave at one record per cycle.
   * - ``copies``
     - Mostly multicast outcomes with re-tags, drops and 40%
       backpressure. The ingress build runs the same traffic as
       unicast.
   * - ``malformed``
     - Every malformed outcome mixed with good ones, and junk in the
       fields that an outcome does not use.
   * - ``backpressure``
     - Random ready and valid on every channel: record stream, dispatch
       bus, descriptor streams, completions and grants.
   * - ``throughput``
     - Records per cycle with 256 threads busy and 10% backpressure,
       against 0.95.
   * - ``throughput_retag``
     - The same run with 10% re-tags and 10% drops, reported beside it.
   * - ``latency``
     - The enqueue latency of lone packets with every outcome and of
       chains, against the four-cycle target.
   * - ``expire_vs_completion``
     - A completion one cycle before, in, and one cycle after the expiry
       cycle of its thread.
   * - ``expiry_latency``
     - Recovery after a single expiry, an expiry during a long chain in
       another domain, and back-to-back expiries, against 16 cycles.
   * - ``wdog_limit_lower``
     - The limit lowered, raised, disabled and restored in mid-traffic.
   * - ``hang_random``
     - Random hangs with late completions and register releases.
   * - ``bad_completions``
     - Duplicate, unknown, stale, late and wrong-port completions mixed
       with good traffic.
   * - ``quar_late_backpressure``
     - A late completion while the expired head's drop waits behind
       backpressure.
   * - ``quar_sw_release``
     - A register release while the drop waits behind backpressure.
   * - ``retag_flow_busy``
     - A whole flow moved from A to B while B takes its own dispatches.
   * - ``retag_hold``
     - An older packet re-tagged into B holding back a younger packet of
       B.
   * - ``chain_limit``
     - A long chain giving way to another releasable head.
   * - ``sem_ordered``
     - Random ordered and unordered semaphores with skips, checked by
       the semaphore checker.
   * - ``sem_ordered_reuse``
     - The same with fast thread reuse.
   * - ``sem_ordered_multi``
     - Several ordered semaphores in one turn, then an ordered request
       after passing.
   * - ``sem_protocol``
     - A second pending request, and messages with a stale sequence
       number after the thread is reused.
   * - ``murphi_c1_double_request``
     - A second request for a semaphore the thread already holds (first
       Murphi counterexample).
   * - ``murphi_c2_late_after_release``
     - A register release and then a late completion while the drop
       waits behind backpressure (second Murphi counterexample).
   * - ``sem_after_expiry``
     - Requests and releases from a thread that has already expired.
   * - ``sem_timeout_holding``
     - Expiry while holding an ordered semaphore, and while waiting for
       one.
   * - ``sem_turn_link``
     - A new thread makes an ordered request in the cycle after its
       dispatch, while the head of its domain passes from ten cycles
       before that dispatch to three after it, which takes in the link's
       check and write cycles. The head either completes holding the
       semaphore or releases it and skips. The grant must be ``GNT_OK``,
       must not overtake the head, and must come within 24 cycles of the
       later of the request and the pass, which a turn left behind would
       only meet through the watchdog.
   * - ``sem_four_ends``
     - Completions on both ports, an expiry and a flush revoke whose
       thread ends reach the semaphore unit in one cycle. The four
       threads hold or wait for semaphores with waiters behind them. The
       flush is swept over 13 cycles around the expiry, and the test
       fails unless one cycle shows all four end slots valid at the
       semaphore unit's ``thread_end_i``. Every trial must count two
       revokes.
   * - ``sem_latency``
     - Grant cycles on an idle engine, from the semaphore chapter's
       timing: a request to a free semaphore is granted on the port 5
       cycles after its handshake and the next waiter 4 cycles after a
       release, in both modes and from both completion ports. Also a
       request and a release of one semaphore in one cycle (with and
       without an earlier waiter, and by the owner, which must get
       ``GNT_ERR_REQUEST``), and a release of one semaphore swept around
       a request of another, where two candidates that meet in one cycle
       are taken in round-robin order, once each way round.
   * - ``sem_ordered_mix``
     - Threads of three domains ask for two semaphores in order, in
       shuffled order, beside unordered threads of other domains, and
       some complete with a re-tag into another domain of the set. Each
       domain's ordered grants of a semaphore must follow its dispatch
       order exactly.
   * - ``sem_unordered_mix``
     - Unordered requests from both completion ports on three
       semaphores with 40% grant backpressure and a 200-cycle stall of
       the grant port. Grants must follow each semaphore's request
       handshakes exactly, and the stall must hold neither input
       channel.
   * - ``sem_ends``
     - Expiry and flush of a holder with a younger thread of its domain
       waiting for the turn, and of a waiter queued behind another
       domain's holder. The waiter behind a cancelled one is granted 4
       cycles after the holder's release, the cancelled waiters are never
       granted, and each round revokes exactly two semaphores.
   * - ``grant_end_sweep``
     - A request on an idle unit with its thread's completion or expiry
       swept from three cycles before to six cycles after it, with the
       grant channel ready, held low over the grant, or held behind a
       stalled grant of another thread. The checker predicts every
       outcome of the table in the interface document (Grants around a
       thread end) and the cycle of every delivered grant, and the test
       fails if an offset is not reached or a request is not predicted
       exactly.
   * - ``grant_end_reuse``
     - The ended thread is dispatched again at once (only it and a
       holder are enabled). The old grant, made in the end cycle, is held
       on the channel while the new packet requests the same semaphore
       or another one, and must leave first with the old ``seq``. An old
       request queued behind the holder, and one dropped at the perform
       stage, are never granted, and the new packet is granted in each
       case.
   * - ``reset_traffic``
     - Reset under full traffic, then a register access, a descriptor
       and a completion in the first cycle after reset.
   * - ``reset_every_port``
     - Three resets, each with at least half the threads busy and every
       port active in the 16 cycles before it: the three descriptor
       streams, the dispatch bus, both completion ports, the semaphore
       request, release and grant channels, the record stream and APB
       writes of ``STARVE_LIMIT`` and ``IRQ_ENABLE``. The reset values of
       the registers, counters and error log are read while the domain
       table initializes.
   * - ``regs``
     - Register map, counters against the model, interrupt and error log
       from the top.
   * - ``errlog_full``
     - 43 wrong-port completions with the log reader stopped, spaced so
       that the log takes them in handshake order. The first 32 entries,
       then two more after two pops, must read back in order, and the
       other nine must be dropped, counted and flagged in ``OVERFLOW``
       and ``IRQ_STATUS``.
   * - ``errlog_mix``
     - About 150 error events of eight kinds in 300 cycles, with the log
       reader stopped: wrong-port and unknown completions, requests and
       releases of threads that are not running, releases of semaphores
       that are not held, malformed completions, expiries and late
       completions. Their cycles are random, so several often fall in
       one cycle. Pops, status and data reads and ``IRQ_STATUS`` clears
       come at random in between, and ``irq_o`` is compared in every
       cycle. Every kept entry is then read back and compared, and the
       number of dropped events found from ``CNT_ERR``, ``COUNT`` and
       the pops must equal the model's.
   * - ``apb_regs``
     - The reset value of every word up to 0x1FC and a few above, then
       every mapped word written with random data and byte strobes and
       read back, back to back and with idle cycles, unaligned and
       unmapped reads and writes (``PSLVERR``, read data 0, no effect),
       and 600 random transfers. The reduced build checks the
       ``THREAD_EN`` bits of threads that do not exist. Traffic then
       checks the counters after they are written back to 0, and a
       ``QUAR_RELEASE`` write without strobes releases an expired
       thread, which the same write at an unaligned address does not.
   * - ``reg_races``
     - ``irq_o`` against ``IRQ_ENABLE`` and ``IRQ_STATUS`` writes with
       partial strobes, a clear of ``IRQ_STATUS`` with a new event of its
       bit two cycles before to two cycles after it, and writes and
       reads of ``CNT_ERR``, ``CNT_DISPATCH_CTRL`` and
       ``CNT_REC_ENQUEUE`` over the same range around their increment.
       The dispatch and record handshakes are placed by holding their
       ready low.
   * - ``errlog_pops``
     - ``OVERFLOW`` set by a full log, ``IRQ_STATUS`` bit 16 raised only
       when it rises, and cleared only by a 1 in its byte lane. Pops of
       a full, a partly full and an empty log with one or two events one
       cycle before or one or two cycles after the access phase of the
       pop, back-to-back ``ERRLOG_DATA`` and ``ERRLOG_POP``, and pops of
       an empty log. Two wrong-port completions and a request of a
       thread that is not running, all logged in one cycle, with 10 and
       31 entries in the log. Every entry is read back and compared.
   * - ``errlog_pop_race``
     - The same trials with the events logged in the cycle of the pop's
       access phase, and one cycle either side. Under the rule that the
       pop acts in the next cycle, one event into a full log is dropped
       and sets ``OVERFLOW``, and of two events neither is kept.
   * - ``apb_setup_hold``
     - Transfers whose setup phase is held for up to six cycles. Each
       must act once, in its access phase, with no wait state.
   * - ``parity_domain``
     - A domain-table parity error found by a dispatch into a domain with
       three running entries, which are flushed in list order.
   * - ``parity_head``
     - A record parity error on a domain's head, with running entries
       behind it, flushing the domain.
   * - ``pair_record_parity``
     - An expired head whose finished successor has a broken record, on
       an open stream, with a finished or running tail. The model
       expects the head's timeout drop with its descriptor, flush drops
       from the successor on, and ``ERR_PARITY_RECORD`` and
       ``ERR_FLUSH`` in the successor's thread.
   * - ``parity_context``
     - A context parity error on an expired head. Its drop leaves with
       the flush status, its successor follows, the domain is not
       flushed, and ``ERR_PARITY_CONTEXT`` and ``ERR_TIMEOUT`` raise the
       interrupt.
   * - ``parity_sem``
     - A parity error on a held semaphore with a waiter. The waiter gets
       ``GNT_ERR_PARITY``, ``ERR_PARITY_SEM`` raises the interrupt, and
       the semaphore is granted to a new request afterwards while random
       semaphore traffic continues on the others.
   * - ``parity_seq``
     - A parity error on the stored sequence number of an ordered request
       that waits for its turn behind a running packet of its domain.
       Once the turn comes and the holder releases, the grant goes out as
       ``GNT_ERR_PARITY`` to that thread with its own number,
       ``ERR_PARITY_SEM`` raises the interrupt, and the waiter queued
       behind it gets the semaphore. Then the same error on a request
       that a skip cancels while it waits, whose owed grant goes out as
       ``GNT_ERR_PARITY`` in place of ``GNT_ERR_REQUEST``.
   * - ``tail_error``
     - A domain-table entry rewritten with good parity to name the
       running head, then a finished middle entry, of a domain with three
       entries. The next dispatch into the domain logs ``ERR_TAIL`` and
       ``ERR_FLUSH`` with the named thread, the three entries leave as
       flush drops in list order, and the dispatch follows them as the
       new head.
   * - ``flush_empty``
     - A domain-table parity error in a domain whose packets have all
       left, and in one not used since reset. The flush finds no head,
       and the dispatch that found the error leaves normally.
   * - ``flush_release_window``
     - A holder of a semaphore, with a waiter of another domain behind
       it, is flushed by a domain-table parity error. A first trial
       measures the cycles from the trigger to the holder's drop, and
       the next 13 release the semaphore from ten cycles before that
       beat to two after it. Two more release it while the record
       stream is held not ready and the drop waits, once after the
       waiter has taken the semaphore by the revoke and once with no
       waiter, where only the log tells the outcome. A release in or
       after the beat must be stale and revoked, one before it either
       applied or stale and revoked, and the test fails unless one
       release lands in the beat's cycle and both stalled ones land
       before their beats.
   * - ``flush_completion_window``
     - The same trials with a completion in place of the release, which
       rewrites the handle and length so that the drop shows whose
       values it carries. A completion in or after the beat must be
       late, and one before it any of the four outcomes of the
       interface, with the log, the drop and the automatic release
       count agreeing.
   * - ``rel_parity_held``
     - A record parity error on a domain's new head, read when the
       late head in front of it leaves, or on a packet further down the
       chain. A filler chain in another domain and the ready pattern
       keep the enqueue arbiter's queue full: ready is low for 30
       cycles, then in runs of one, two, three or eleven cycles. The bad
       packet leaves as a flush drop with its dispatched handle and
       length, the finished packets behind it with those of their
       completions, and the running tail last, all in list order. The
       domain then takes new packets, which leave normally. Each
       pattern must show the parity event once in a cycle with the
       stream held, and the runs of eleven once with the skid full.
   * - ``rel_parity_copies``
     - The same with outcomes of two to eight copies (egress).
   * - ``rel_parity_pair``
     - An expired head whose finished successor has a broken record,
       with the queue filled before the expiry and a ready pattern
       after it. The head leaves alone as a timeout drop with its
       descriptor, and the successor and every packet behind it leave
       as flush drops. With a running successor whose record entry is
       broken, the record read for the pair must not count: no parity
       error and no flush.
   * - ``rel_patterns``
     - Chains of 3 to 24 finished packets, a lone head beside a chain
       of 48 (28 at reduced size), the four cases of ``retag_hold`` and,
       in the egress build, chains and lone packets of one to eight
       copies, each under the ready patterns above and a random one.
       Besides the scoreboard, at most 25 chain packets may leave
       between the lone head's completion and its record (8 in the
       arbiter's queue, 2 in the skid, 2 in the output beat,
       ``CHAIN_LIMIT`` chained commits and 5 while the head goes through
       the mask), and a re-tagged packet must leave after the head of
       its old domain and the older packets of its new one.
   * - ``rel_load_10``, ``rel_load_50``
     - First 24 lone packets with every outcome, each of whose first
       record must be valid exactly three cycles after its completion
       while ready is low around it and the stream is otherwise empty.
       Then unicast traffic in 1,024 domains with every thread busy,
       random completion order, and ready low on a random 10% or 50% of
       cycles. At 10% the full builds must reach 0.95 records per cycle.
       The specification gives no figure at 50% and no enqueue latency
       under backpressure, so the rate at 50% and the latencies are
       only reported.
   * - ``long``
     - Every outcome, hangs, bad completions, semaphores and
       backpressure. ``make test`` runs it with 20,000 packets in the
       egress build, and ``make test-long`` with one million packets in
       each build, outside the per-landing runs.
   * - ``bound_retag_stream``
     - First a head alone in its domain completes while the record
       stream is held and lone packets of 16 other domains fill the
       arbiter, and eight younger re-tags into its domain complete
       before the stream is let go. Then a head alone in another domain
       completes while packets of other domains, all younger than it,
       complete exactly one every 4 cycles (3 to 6 for one seed in
       four) with a re-tag into its domain, until 128 cycles past the
       bound. The head-bound monitor judges both heads and every
       re-tag, and the test reports the heads' waits.
   * - ``bound_inserter_race``
     - 24 to 48 rival domains each hold a re-tag head into one of eight
       targets whose older holder keeps running, so every re-tag goes
       through the inserter. A new re-tag joins a rival every 3 or 4
       cycles and new holders take over every 96 to 160 cycles, beside
       background traffic. Two heads of interest, in a domain numbered
       below the rivals and one above, re-tag into targets of their own.
       Each reaches the mask when an older plain packet of its domain
       completes, and a plain packet waits behind it. The test reports
       the wait of each pair (section Release bound at the ports). It
       starts with the same held head as ``bound_retag_stream``, so that
       each passing test reaches both cover points of the bound.
   * - ``sem_err_grant_order``
     - Thread C holds semaphore 1. From cycle c, one request per cycle,
       thread A asks for 1 twice and thread B asks for 2 and then for 3
       while 2 is pending. B is granted 2, releases it in c + 13 and
       asks for 3 again in c + 14. B's ``GNT_ERR_REQUEST`` must leave
       before its later ``GNT_OK`` while C still holds 1, and once C lets
       go each thread's grants must come exactly in request order (A's
       error grant after its ``GNT_OK``).
   * - ``sem_err_grant_progress``
     - With the watchdog off, three threads each queue behind the owner
       of semaphore 1 and then ask for it again. The owner then asks for
       semaphore 2 before letting 1 go, and that request must be taken
       and granted within 3,000 cycles. The waiters then take 1 in turn,
       each with its ``GNT_OK`` ahead of its error grant.
   * - ``sem_err_grant_progress_many``
     - The same with eight waiting threads, more than the error grant
       buffer has entries.
   * - ``expiry_successor_retag``
     - Head E and finished successor S in domain 130, X in domain 131
       (younger than S) and 64 lone packets (29 at reduced size). The
       limit is set to 4 with every packet older than that, so E on
       thread 0 expires first, in cycle x. X completes with a re-tag
       into 130 in one of x - 3 to x + 4, and the lone packets complete
       two per cycle from X's completion on, many of them after their
       own expiry. S must leave within 16 cycles of x and ahead of X.
   * - ``retag_successor_latency``
     - Head H and successor S alone in the engine. S completes first with
       a re-tag to an empty domain or to its own, 1 to 20 cycles before
       H completes in cycle c. H must leave by c + 4 and S by c + 5, in
       that order.
   * - ``retag_parked_hold``
     - G and X in domain H, then P and Z in domain D, with the watchdog
       off. G keeps running, X completes with a re-tag to the empty
       domain T, P (the head of D) completes 10 or 12 cycles later with a
       re-tag to T, and Z 1 to 6 cycles after that with none. Z must
       leave within 2 x NUM_THREADS + 8 cycles of its completion (plus
       the eight cycles of the record path) and before G. Once G
       completes, T must release X and then P.
   * - ``quar_release_range``
     - Reduced builds. Threads 0, 5 and 31 expire and stay quarantined.
       ``QUAR_RELEASE`` is written with 32, 37 and 255, each naming a
       thread the build does not have whose low bits name a quarantined
       one. ``QUAR_STATUS`` and ``QUAR_COUNT`` must not change, and a
       descriptor that only those threads may take must wait. Writes of
       0 and 31 and a late completion of thread 5 then release them.
   * - ``retag_web``
     - 8 to 16 neighbouring domains, four of which take most re-tags
       and pass some on to the next of them, with re-tags to the own
       domain. Heads of the targets run 200 to 2,600 cycles or hang under
       a watchdog limit of 2,000, completions come in bursts on both
       ports, and the record stream is held on 10% of cycles. From a
       third of the run on, each target's threads take their own
       semaphore in ordered mode. The model checks every record, the
       head-bound monitor also judges the packet behind a re-tag head
       whose target has an older pending re-tag, and every ordered grant
       must come within 4 x NUM_THREADS + 64 cycles of the last pass of
       the requester's older domain mates.
   * - ``expiry_retag_race``
     - Ten rounds, each with 6 to 10 domains (2 or 3 at reduced size)
       holding a hung head and a finished successor, hung heads
       elsewhere to fill the threads, and movers that re-tag into those
       domains. Older movers are lone or wait behind a hung head of
       their own domain, and younger movers are dispatched last. The
       limit is then lowered so that every thread but the younger movers
       is due at once, and the movers complete from four cycles before
       to six after their target head's expiry, which the test predicts
       from the watchdog rule. A successor without a re-tag must leave
       within 16 cycles of the expiry unless an older re-tag into its
       domain may be pending then. The test reports the maximum.
   * - ``second_many``, ``second_many_wdog_off``
     - Owner C takes semaphore S, six (reduced) or eight waiters queue
       on S and send 4 to 40 second requests each, interleaved at
       random, and C then asks for S2 before releasing S. Every request
       must be taken within 2 cycles of being presented unless it waits
       for its own thread's held error grants, C's request must be
       granted within 7 cycles of its handshake, and each waiter must
       get its ``GNT_OK`` and then exactly one ``GNT_ERR_REQUEST`` per
       second request. Run with the watchdog at its reset limit and off.
   * - ``second_many_mix``
     - The same pressure beside ordered and unordered traffic of other
       threads, second requests for other semaphores, releases of
       semaphores not held and requests with a stale number. Error
       grants that are not held must show within 15 cycles.
   * - ``second_many_end``
     - Waiters with many held error grants expire or complete while
       their first request waits, then send requests with their old
       number. Every rejected request must draw its error grant after
       the held ones and every cancelled request none. The log events
       of requests that wait for held error grants are matched by kind,
       thread and semaphore without a fixed cycle (interface, Error
       event timing).
   * - ``second_wait_end``
     - Threads C, X, A1 and A2 in four domains, with the watchdog off
       and unordered requests. C holds semaphore 1, and X queues behind
       it and asks for 1 again, so X's error grant is held. The grant
       channel is then held not ready while A1 and A2 take semaphores 2
       and 3 and C releases 1 in c - 10, so X's ``GNT_OK`` for 1 is made
       in c - 7 as the third grant in the output buffer, and the held
       error grant cannot be made. X asks for semaphore 4 in cycle c and
       completes in c, c + 2 or c + 5, and the channel is ready again
       from c + 30. X was running at that handshake, so its request for
       4 must be cancelled without a grant. X must draw only its
       ``GNT_OK`` and ``GNT_ERR_REQUEST`` for 1, the four grants must
       leave in the order they were made, ``CNT_ERR`` of
       ``ERR_SEM_THREAD`` must not move, and ``IRQ_STATUS`` must show
       only ``ERR_SEM_REQUEST`` of X's second request.
   * - ``second_wait_judged``
     - Six rounds in which a request waits in the check register for
       its thread's held error grant and is judged by its handshake. The
       first four use the set-up of ``second_wait_end`` with a request
       that is refused in cycle c, while the port is held until c + 30.
       X holds semaphore 5 and asks for it again. Its release of 5 is
       offered in c + 3 (round 1) or taken in c (round 4), and the
       request must draw ``GNT_ERR_REQUEST`` and its ``ERR_SEM_REQUEST``.
       In round 1 the release must not be taken before c + 31. In round
       2 X completes in c + 3 instead, and in round 3 X skips before the
       round, asks for 4 in ordered mode and completes in c + 3. The end
       falls in the wait, so in these two rounds the request must draw no
       grant and no event. In the last two rounds thread P queues for 1
       behind C, asks again, and completes while three grants of other
       threads fill the held grant channel. Thread enables send the next
       packet Q to P's thread. Q asks for 4 in ordered mode in cycle c
       and offers a skip in c + 3, which must not be taken before the
       port opens. Alone in its domain and asking 3 x NUM_THREADS + 16
       cycles after its dispatch, Q had its turn and must get ``GNT_OK``
       (round 5). Behind an older thread that keeps running, the skip
       must cancel the request with ``GNT_ERR_REQUEST`` (round 6).
       ``CNT_ERR`` of ``ERR_SEM_REQUEST`` must grow by exactly the
       refused and cancelled requests that were answered and the held
       second requests.
   * - ``retag_chain_latency``
     - 48 chains of a head and 1 to 10 finished successors in an idle
       engine, about half of the successors re-tagged to an empty domain
       or to their own. The head's completion frees them all, and the
       k-th packet must leave within 4 + (k - 1) cycles of it.

Parity errors are injected in the tracker and semaphore unit
testbenches (``tb_trk parity_head``, ``parity_domain``,
``parity_context`` and ``tb_sem parity``), where a bit of a stored entry
can be flipped directly, and in the top-level ``parity`` tests,
``tail_error`` and ``flush_empty``, which flip a bit of the RAM or flop
array through its instance path while random traffic runs in other
domains. ``tail_error`` rewrites a whole domain-table entry instead and
flips its parity bit once for every data bit it changes, so the entry
still passes its check whichever sense of parity the RAM wrapper uses.

The ``rel_`` tests drive ``m_enq_tready_i`` from windows set by the test
on top of the queue manager's random ready. They read the tracker's
``rel_valid_o`` and ``rel_ready_i`` to see the skid full, and the error
unit's tracker events to find the cycle of a record parity error, the
same ports that the coverage sampler reads.

Model cases
-----------

Every case that the Murphi models found, and every hazard they showed
by failing once a rule was removed, has a directed test with the
stimulus the model gave. The specification, section Model checking,
describes the cases.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Stimulus
     - Test
   * - Request for a semaphore already held
     - One thread requests S twice back to back.
     - ``tb_top murphi_c1_double_request``
   * - Late completion after a register release
     - Drop held by backpressure, register release, then the late
       completion.
     - ``tb_top murphi_c2_late_after_release``
   * - Held-back head starving the mask
     - A head on the lowest thread held back by an older re-tag into its
       domain that waits behind a running packet.
     - not yet written
   * - Link against a release in the link cycle
     - The only entry of a domain completes around the link of a new
       one.
     - ``tb_top link_release_race``, ``tb_trk link_release_race``
   * - Waiting link keeping its tail, and the re-tag hold
     - A dispatch into B in the cycle after a re-tag into B's tail.
     - ``tb_top retag_flow_busy`` and ``tb_trk retag`` reach it at
       random; no directed test yet
   * - Turn event when the head moves to a passed thread
     - Three threads, the second skips, then the first completes, and
       the third asks for an ordered semaphore.
     - ``tb_trk turn`` reaches it at random; no directed test yet
   * - Turn handed to a thread that passes in the same cycle
     - The second thread skips in the cycle the expired head's drop is
       released.
     - not yet written
   * - Sequence number check of semaphore messages
     - A stale request from a timed-out packet after its thread is
       reused.
     - ``tb_top sem_protocol``, ``tb_sem stale``
   * - Query leaving out the threads released in its cycle
     - A re-tag into B completing in the cycle before B's expired head
       is released, with a new dispatch into B.
     - not yet written
   * - Watchdog running until the completion handshake
     - Completion one cycle before, in and after the expiry cycle.
     - ``tb_top expire_vs_completion``, ``tb_trk expire_vs_completion``
   * - Re-tag hold of younger packets
     - An older packet re-tagged into B while a younger packet of B
       expires.
     - ``tb_top retag_hold``, ``tb_trk retag``
   * - Quarantine waiting for the drop
     - Late completion while the drop is held by backpressure.
     - ``tb_top quar_late_backpressure``, ``tb_trk quarantine``

Cover points
------------

The cover points below are collected in the top-level runs and must all
be hit. Cover properties in the RTL collect the ones that are internal
to a unit.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Area
     - Cover points
   * - Completion intake
     - Completions on both ports in one cycle. Each classification
       (accepted, duplicate, late, unknown, wrong port). Each malformed
       case. A completion in the cycle before, in, and after its
       thread's expiry.
   * - Dispatch
     - 256 threads in flight in one domain. Back-to-back dispatches into
       one domain. A tail that leaves in the linking cycle. A bank
       conflict between a dispatch and a re-tag write. The epoch stall.
       Each class winning, and the data starvation bound.
   * - Release
     - A chain of 8 ended by ``CHAIN_LIMIT``. An expiry preempting a
       chain. An expired head paired with its successor. Two releases in
       one cycle. A finished head waiting while two or more younger
       re-tags into its domain complete. A re-tag head leaving its domain
       while two or more other re-tags need the inserter.
   * - Re-tag
     - A re-tag released at once. A re-tag through the inserter landing
       at the head, in the middle and at the tail of the target. A
       candidate held by a pending re-tag. A dispatch waiting on a held
       domain. A re-tag to the packet's own domain.
   * - Turns and semaphores
     - An ordered request waiting for its turn. The turn handed to a
       passed thread by release, link and insertion. Every grant status.
       An automatic release on completion. A revoke on expiry and on
       flush. A pending request cancelled. A request and a release in
       one cycle. A holder's release before the revoke of a flush, in
       its cycle, between it and the drop's beat, and after that beat.
   * - Errors
     - A parity error in each RAM. A flush with running entries. A
       completion of a flushed thread three or more cycles before its
       revoke, two, one and no cycle before it, one after it and later.
       A
       quarantined thread rejoining with the drop first, the late
       completion first, and by register release. A full log. More than
       two events in one cycle.
   * - Output
     - A beat with two records. Copies split across beats. Eight copies.
       Cut-through into an empty output. The release queue full under
       backpressure.
   * - Registers and reset
     - A counter written in the cycle it increments. A clear of an
       ``IRQ_STATUS`` bit in the cycle it is set. An APB access in the
       first cycle after reset. Reset with traffic on every port.

Targets and how they are measured
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Target
     - Measurement
     - Test
   * - 0.95 records per cycle
     - Records handshaken per cycle over a run of 24,000 packets in
       1,024 domains, from the point where one eighth of them have been
       dispatched until the source has issued the last one. Threads run
       for 20 to 400 cycles, so all 256 are busy and complete in random
       order. Outcomes are unicast and ``m_enq_tready_i`` is low on a
       random 10% of cycles. The test also reports the average number of
       busy threads.
     - ``throughput``
   * - Enqueue within 4 cycles
     - For every packet, cycles from the completion handshake of its
       last predecessor (or its own, if later) to the handshake of its
       first record, at no backpressure with the release engine
       otherwise idle. The k-th packet of a chain is held to
       4 + (k - 1). The maximum is reported.
     - ``latency``
   * - Successors within 16 cycles of expiry
     - Cycles from the expiry to the record of the first released
       successor, for the three cases of the specification. The maximum
       is reported.
     - ``expiry_latency``
   * - No order violation, loss or duplicate
     - Scoreboard errors over one million packets.
     - ``long``
   * - Finished head within 2 x NUM_THREADS + 8 cycles
     - The head-bound monitor's wait of every packet (section Release
       bound at the ports). The maximum is reported.
     - every top-level test, ``bound_retag_stream``,
       ``bound_inserter_race``

The figures are reported by the tests that ``make test`` runs, except
the million-packet run, and are given in the README.

Coverage
--------

``make coverage`` measures line, branch and functional coverage under
Verilator, because the team simulator counts no coverage. It builds
every unit testbench of ``dv/unit/tests.txt`` and the top-level
testbench with line and user coverage, runs that list and
``dv/tb/tests_verilator.txt``, and merges the coverage files of each
build (ingress and egress) into one figure per build. Only ``rtl/``
counts toward the line and branch figures, and the testbench files are
built without line coverage (``dv/cov/testbench.vlt``). The simulation
model of the register-file macro is compiled through the RAM unit's own
file list, so the same rule leaves it out. Both builds are judged at
full size. Some unit tests of ``dv/unit/tests.txt`` also run at the
reduced size (``ingress_reduced`` and ``egress_reduced``). Their runs
are merged into a figure of their own, which is shown for information
and has no goal, and they count toward the RTL cover properties. They
have no covergroups.

Verilator inlines every test task, and every register check in it, into
the one coroutine of the testbench's initial block, which took the C++
compiler many minutes. The top-level tests are therefore compiled in
four parts (``main``, ``errors``, ``sems`` and ``stress``, listed in
``dv/tb/adc_tb_parts.svh``), one image per part and build, and each
line of ``dv/tb/tests_verilator.txt`` names its part in the top field
(``tb_top:sems sem_ordered egress 161 4000``). The parts are small
enough for ``-O1``. The ``random`` test (ingress, seed 11) took 1.7 s
of CPU time in its part image, against 10.4 s in the unoptimized single
image. Without a part define the testbench compiles every test, as the
team simulator does.

Verilator also unrolls every loop of up to 64 iterations by default. In
a testbench whose functions are all inlined, a loop over the threads or
cores then becomes dozens of copies of its body, and the tracker's unit
testbench at the reduced size (32 threads) produced 42 MB of C++, with
a 12 MB coroutine, and took about 20 minutes to compile. Every Verilator build, for the tests
and for coverage, therefore passes ``--unroll-count 8`` (``VL_UNROLL``), which
brought the same testbench to 7 MB and the dispatcher's unit testbench
at full size from 40 MB to 4 MB. Loops that are not unrolled run as C++
loops with the same coverage points, and the egress figures of the run
below equal those of the last run before the change.

``dv/cov/report.py`` writes ``build/coverage/report.txt``, with one
table per build of lines and branches by file, every covergroup bin and
RTL cover property with its hit count, and the uncovered lines in
``build/coverage/BUILD/missed.txt`` beside sources annotated with their
counts. The stage fails when a build or a test fails, when a listed run
left no log with its pass line or no coverage file, when a line of a
coverage file cannot be parsed, when a full-size build has no coverage
file at all, when it is below 90% of lines or 90% of branches, when a
cover point is unhit, or when an exclusion matches nothing.

A test listed in ``dv/known_fails.txt`` may fail without failing the
stage. Its coverage file counts when the run wrote one, which Verilator
does only when the simulation ends normally. A run stopped by a failed
assertion leaves no file, and the report then names the run and goes on
without it.

Exclusions are listed in ``dv/cov/exclusions.txt``, one a line with its
reason. A file exclusion removes an RTL file from the line and branch
figures, and a cover exclusion allows a cover point to stay unhit in one
build or in both. A hard-to-reach branch of the design is never
excluded, so it needs a test.

Cover points
~~~~~~~~~~~~

The covergroups are in ``dv/tb/adc_tb_cov.svh`` and are sampled once a
cycle, after the environment, by a passive sampler that drives nothing.
``dv/cov/cover_points.txt`` names the bins that record the plan's cover
points, and only those bins, together with the RTL cover properties,
must be hit. An RTL cover property counts when either build hits it,
since most units are built alike. The other bins are shown for
information. Verilator ignores
``binsof``, so the crosses are plain.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Cover point
     - Bins
     - Sampled from
   * - Each outcome by class
     - ``cg_outcome.outcome_by_class``: enqueue, drop, re-tag and
       copies 1 to 8, by class
     - The completion handshake, with the class and outcome the
       reference model decoded for the accepted completion
   * - Completion and expiry in one cycle
     - ``cg_expiry_race.cp_offset``: completion one cycle before, in
       and after the expiry
     - The completion handshakes and the tracker's ``expire_valid_i``
       and ``expire_thread_i``
   * - Timeout while holding an ordered semaphore
     - ``cg_timeout_sem``: ordered or unordered, holding or waiting
     - The semaphore checker's owners and pending requests of the
       thread when its expiry reaches the tracker (``expire_valid_i``),
       sampled when the error unit sees its ``ERR_TIMEOUT``
   * - Parity error in a domain's head entry
     - ``cg_head_parity.cp_hit.record_parity_at_head``
     - ``ERR_PARITY_RECORD`` events of the tracker whose thread is the
       model's oldest open packet of the domain in the event
   * - All threads in one domain
     - ``cg_domain_load.cp_threads.all``
     - The model's open packets of the domain at each dispatch
   * - Chain limit reached
     - ``cg_release.cp_run.limit_reached`` and
       ``cg_chain_yield``
     - The tracker's ``rel_valid_o`` and ``rel_o``, mapped to packets
       by their handles
   * - Expired head paired with its successor
     - ``cg_release.cp_pair.expiry_pair``
     - Both release slots valid with a ``REC_DROP_TIMEOUT`` first
   * - Each error kind of the log, and more than two in one cycle
     - ``cg_error``, ``cg_error_burst``
     - The error unit's ``trk_err_i`` and ``sem_err_i``
   * - Error events meeting a full log
     - ``cg_log_meet.cp_meet``: tracker and semaphore events in one
       cycle with too few places, two events for the last place, a pop
       of a full log in a cycle with an event
     - The register model of ``errlog_mix``, sampled once at the end of
       the test for each case it met
   * - Reset under full traffic
     - ``cg_reset.reset_by_load.every_port_x_heavy``
     - A reset after initialization, with every port active in the 64
       cycles before it and at least half the threads in flight
   * - Each semaphore mode with a waiter queue of two or more
     - ``cg_sem_waiters.waiters_by_mode``
     - Every cycle, for each semaphore, the semaphore checker's pending
       requests that expect a grant and have joined the queue (an
       ordered one once every older packet of its domain has passed),
       sampled once for each mode among them
   * - Every grant status, completions on both ports in one cycle
     - ``cg_grant``, ``cg_ports``
     - The grant and completion handshakes
   * - A request against its thread's end, and an old grant meeting
       the new packet
     - ``cg_grant_end.offset_by_port``: cancelled at the append or in
       its queue, dropped at the perform stage, made in or before the
       end cycle, each with the channel free or held by other grants.
       ``cg_stale_grant.cp_newer.old_packet``
     - The requests that the semaphore checker predicted exactly, with
       the offset of the completion or expiry, and the grant handshakes
       of a packet whose thread runs a newer one
   * - Record parity on the successor of an expired head
     - ``cg_pair_parity.cp_hit.successor_record``
     - ``ERR_PARITY_RECORD`` events within 12 cycles of the expiry input
       of a head of the same domain, in another thread
   * - A release or completion of a thread against the revoke of its
       flush
     - ``cg_flush_window.cp_release``: before the revoke, in its cycle,
       between it and the drop's beat, and from the beat;
       ``cg_flush_window.cp_completion``: three or more cycles before,
       two, one, none, one after and later
     - Release and completion handshakes of a thread of a domain that
       the test has faulted, against the cycle in which the tracker's
       ``rel_o`` hands its ``REC_DROP_FLUSH`` to the arbiter, which is
       the revoke cycle of the specification
   * - A finished head behind younger re-tags, and a re-tag head beside
       a busy inserter
     - ``cg_head_bound.cp_younger_retags.two_or_more``,
       ``cg_head_bound.cp_inserter_busy.twice_or_more``
     - The head-bound monitor: completions of younger re-tags into the
       head's effective domain during its wait, and completions of other
       re-tags whose target had an older packet open, from four cycles
       before a re-tag head became finished to the record that showed it
       had left

Two of these are inferred by the testbench rather than read from a
design signal. The tracker has no port that tells a chained commit, so
a run of releases of one domain in consecutive cycles stands for a
chain, and a run longer than ``CHAIN_LIMIT`` that ends while the next
packet of its domain is already done stands for a chain that gave way.
A direct release of a head that completes just as its predecessor
leaves also extends such a run. The waiter count comes from the
semaphore checker, not from the semaphore table. A request joins its
queue a few cycles after its handshake or its turn, and leaves it when
its grant is shown, so the count can be one longer than the design's
queue for those cycles.

Results
~~~~~~~

The figures below come from one run of ``make coverage`` at ``JOBS=4``
on the current RTL, over 49 runs in the ingress build and 48 in the
egress build (units and top level together), with 4 and 1 runs at the
reduced sizes. The listed known failure ``tb_trk retry_insert`` (egress,
seed 5) left no coverage file and is not counted. The report was run a
second time over the same runs after it learned to match a known
failure listed without its simulator, which is the only change between
the two.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Build
     - Lines
     - Branches
   * - Ingress
     - 98.9% (2,499 of 2,527)
     - 96.9% (2,813 of 2,902)
   * - Egress
     - 99.4% (2,487 of 2,502)
     - 98.2% (2,068 of 2,105)
   * - Ingress, reduced (information)
     - 98.9% (1,941 of 1,963)
     - 98.1% (785 of 800)
   * - Egress, reduced (information)
     - 99.1% (1,155 of 1,166)
     - 97.7% (418 of 428)

No RTL file is excluded. Every cover point in ``dv/cov/cover_points.txt``
and every RTL cover property is hit, except copies 1 to 8 in the ingress
build, which has no multicast outcome (``dv/cov/exclusions.txt``).

The run took 21 minutes of wall time and 95 minutes of CPU time while
the formal proofs ran on the same 8 cores, and it has not been timed
alone. Every Verilator build keeps loops of more than 8 iterations as
loops. The slowest images were the top level's ``errors`` part (about
14 minutes each build) and the tracker's unit testbench (about 7
minutes).

Beyond simulation
-----------------

``make formal`` checks at small sizes the properties that simulation
misses most easily, as described in Formal proofs below.

``make mutants`` applies 30 one-line faults to copies of the RTL, drawn
once by a script over the units, half of them in control logic, and runs
each against the test named for it in the mutant table. The table is
kept with the tests and was fixed before any mutant was run. A mutant
that survives gets a new test or is shown equivalent, and at most two
are waived, each with a reason. A unit's mutants join the runs when its
own tests first pass.

The Murphi models of the ordering protocol are run by ``make model``,
outside the per-landing runs. The specification, section Model
checking, gives what they cover and what they found.

Formal proofs
-------------

The tracker and the semaphore unit are checked one at a time with
SymbiYosys, in the harnesses ``formal/sby/fv_trk.sv`` and
``formal/sby/fv_sem.sv``. Each harness drives the unit's inputs freely
within the rules of its neighbours, which it states as assumptions, and
keeps a small model of the ports (which threads are in the pool or in
flight, who holds each semaphore) in helper flops. The same properties
are written a second time as concurrent assertions in
``dv/tb/adc_tb_props.sv``, which binds them into ``adc_trk`` and
``adc_sem``. The top-level testbench, ``tb_trk`` and ``tb_sem`` compile
that file, so the assertions run in every simulation of the top level on
both simulators.

The checks read the ports and one internal array, the tracker's thread
table ``table_q``. A release is told apart at the port by the handle,
whose low bits the harness sets to the thread. In simulation the handles
are free, so the assertions find the committed thread as the table entry
that left its list without moving to the re-tag inserter.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Property
     - Statement
   * - Order
     - A packet is committed only when no older packet is linked in its
       effective domain (the re-tag target if it re-tags, otherwise its
       domain) without a re-tag of its own, and no older packet that
       finished in an earlier cycle waits with a re-tag into that
       domain. Flush drops are exempt. This is the re-tag hold rule of
       the specification, section Ordering rules, so two completions of
       one cycle may leave in either order.
   * - Nothing lost or duplicated
     - A release names a thread in flight, the two slots of a pair name
       different threads, a thread is reported linked once per dispatch,
       ``free_set_o`` returns only released threads, a pool thread is free
       in the table, and every free thread is in the pool, returning or
       being linked.
   * - Exclusive ownership
     - A ``GNT_OK`` never goes out for a semaphore that an earlier
       ``GNT_OK`` still holds, until that holder's release or the end of
       its thread. An ordered ``GNT_OK`` goes only to a thread that was
       seen with ``thr_turn_i`` since its request, and a running thread
       with the turn has no older running thread in its domain that has
       not passed. Together these give the ordered-grant rule, because a
       thread that has passed stays passed while it runs.
   * - Progress
     - A finished head is committed within ``PROGRESS_BOUND`` cycles
       while ``rel_ready_i`` stays high, no older packet's re-tag into
       its effective domain is pending, its commit does not wait for the
       re-tag inserter and no flush runs. In the proof a cycle with an
       expiry input is not counted, and the bound is 8 in one domain and
       16 (2 x 4 + 8, with 4 threads in use) in four domains. In
       simulation it is 2 x ``NUM_THREADS`` + 8, where cycles with an
       applied expiry and cycles while a flush runs are not counted. The
       done successor of a head whose expiry the tracker applies is
       committed within 16 cycles of the expiry input while
       ``rel_ready_i`` is high and no older re-tag into its domain is
       pending. An expiry input that loses to a completion of the same
       thread is not applied and is not checked.

The proofs are bounded. The tracker runs at two sizes, both with 4
domains, so that its domain table is ready 5 cycles after reset. With 2
cores of 2 threads, the fewest it builds with, the tasks in the free
environment reach the reuse of a thread: the first packet is committed
in step 10, its thread returns to the pool in step 11 and is dispatched
again in step 12. The same tasks also run with 4 cores of 4 threads to
the earlier depths of 10 and 11, because only the larger size has more
than four packets in flight. The semaphore unit runs with 2 cores of 2
threads and 2 semaphores, and a thread can end and be granted a
semaphore for its next packet in step 8. A task of depth N checks the
steps 0 to N-1 after reset. A bounded response can first be broken a
whole bound after it starts counting, so each such task runs at least to
that step, and a cover task shows that the start is reached in time. For
example, an expiry arms the check in step 12 at the earliest and the
successor bound can first be broken in step 28, so the expiry task runs
to depth 29.

The tasks marked free drive the unit's inputs as freely as its
neighbours allow. The narrowed ones add assumptions that cut the
search: the output is always ready, one completion port and no register
release are used, completions name running threads and data fields are
zero, and some tasks use only 4 of the 16 threads or one domain. A cover
reached under these assumptions is also reachable without them.

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - Task
     - Property
     - Inputs
     - Depth
   * - ``trk order``
     - Order
     - free, 4 threads
     - 14
   * - ``trk loss``
     - Nothing lost or duplicated
     - free, 4 threads
     - 15
   * - ``trk turn``
     - Exclusive ownership (turn)
     - free, 4 threads
     - 14
   * - ``trk order_wide``
     - Order
     - free
     - 11
   * - ``trk loss_wide``
     - Nothing lost or duplicated
     - free
     - 11
   * - ``trk turn_wide``
     - Exclusive ownership (turn)
     - free
     - 10
   * - ``trk retag``
     - Order, with the re-tag hold
     - narrowed, 4 threads
     - 14
   * - ``trk progress``
     - Progress of a finished head
     - narrowed, one domain
     - 21
   * - ``trk progress_domains``
     - Progress of a finished head
     - narrowed, 4 threads
     - 30
   * - ``trk expiry``
     - Progress after an expiry
     - narrowed, one domain, 4 threads
     - 29
   * - ``sem owner``
     - Exclusive ownership (grants)
     - free
     - 11

The cover tasks ``trk cover`` (depth 16, at 4 threads), ``trk
cover_wide`` (14), ``trk cover_retag`` (14), ``trk cover_response`` (15)
and ``sem cover`` (12) reach the antecedent of every assertion above,
and ``trk cover`` also reaches a thread dispatched again after its
return to the pool. Engines, results and the first step of each
cover are in ``formal/sby/README.rst``. A task that fails, times out or
stays undecided fails ``make formal``, except a failure listed in
``dv/known_fails.txt``.

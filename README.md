# Ansan-DCU

Ansan-DCU is the packet dispatch and completion engine of a run-to-completion network
processor with 64 cores of four threads. It hands each packet, control and timer descriptor to
one of 256 threads, one per cycle, and sends one record per packet (or per copy) to the queue
manager in dispatch order within each of 4,096 flow domains, even when threads finish out of
order, hang or fail. It also grants 64 semaphores in request order or in the dispatch order of a
domain. The RTL is SystemVerilog for ASAP7 at one clock near 480 MHz (2.08 ns), in two builds
selected by the top-level parameter `BUILD`: ingress (64 fabric queues, one copy) and egress
(256 port queues, up to eight copies). The last release is 1.0 (`HISTORY.md`). The main line
carries the changes that `HISTORY.md` lists as unreleased, and on them neither build meets the
clock in full-size synthesis yet (Measured results).

```
             s_data  s_ctrl  s_tmr          (AXI4-Stream descriptors)
                |       |      |
             +--v-------v------v--+
             |  adc_inq           |  FIFOs, control > timer > data, starvation bound
             +---------+----------+
                       |
             +---------v----------+        dsp_*  (dispatch bus)
             |  adc_dsp           +------------------------------> cores
             |  free pool, load   |
             |  balancing, seq    |<-- free threads --+
             +---------+----------+                   |
                 link  |                              |
             +---------v----------+   cmp0_*, cmp1_*  |
             |  adc_trk           |<--------------------------- cores
             |  thread and domain |                   |
             |  tables, release   +-------------------+
             |  engine, re-tag,   |<----+ expiry     +----------+
             |  turn, flush       |     +------------+ adc_err  | watchdog, error log
             +----+---------+-----+     thread ends  +----------+
          releases|         | turn, stamps
             +----v-----+ +-v--------+   sem_req_*, sem_rel_*, sem_gnt_*
             | adc_enq  | | adc_sem  |<-------------------------> cores
             +----+-----+ +----------+
                  |  m_enq_* (two 64-bit records per beat)
                  v
            queue manager             adc_regs: APB4 registers, counters, irq_o
```

## Features

- One dispatch per cycle to the enabled core with the most free threads, picked one cycle ahead,
  32-bit dispatch sequence numbers and a stamp-span guard.
- Per-domain in-flight lists with a two-bank domain table, tail forwarding and a link check, and
  a thread-table write one stage after the check, so back-to-back dispatches into one domain
  link at one per cycle.
- Two completion ports (threads 0 to 127 and 128 to 255), classification of duplicate, late,
  unknown, wrong-port and malformed completions.
- Release engine at one packet per cycle with chaining (of re-tagged successors too, when they
  are released at once), a chain limit, a kept expiry, a direct path from the
  completion pipeline and expiry preemption; re-tag into another domain ordered by dispatch
  stamp; copies (egress build) in copy order.
- 64 ordered or unordered semaphores with one pending request per thread, sequence-number checks
  on every message (the numbers are kept in a RAM with parity), automatic release on completion
  and revoke on expiry.
- Per-thread watchdog timed from each thread's own dispatch, synthesized drops, quarantine with a
  two-condition rejoin, parity on every RAM and the semaphore table, in-order flush of a domain.
- APB4 registers, 32-bit counters, an error log and a level interrupt. The C register header is
  `sw/adc_regs.h`.

The specification, interface, tracker and semaphore chapters, verification plan, design review
and known issues are in `doc/` (reStructuredText, start at `doc/index.rst`).

## Sizes

The sizes are build parameters of the one RTL: cores, threads per core, domains and semaphores
come from the defines `ADC_NUM_CORES`, `ADC_THREADS_PER_CORE`, `ADC_NUM_DOMAINS` and
`ADC_NUM_SEMS`, whose defaults in `rtl/adc_pkg.sv` are the full size that ships (64, 4, 4,096,
64). Every width derived from them follows. `rtl/adc_reduced.f` holds the reduced configuration
(8 cores of 4 threads, 256 domains, 8 semaphores), which keeps every feature, both completion
ports and the expiry pair. It is linted in `make lint`, runs its own top-level and unit tests in
`make test` (builds `ingress_reduced` and `egress_reduced` in the test lists), and is the
configuration that `make pnr` lays out. The formal proofs run at still smaller sizes through the
same defines (`formal/sby/README.rst`). The register map keeps its offsets and field positions
in every configuration (`sw/adc_regs.h`, interface document, section Registers).

## Measured results

Each figure below was measured by the make target named beside it, on the team simulator with
the seeds listed in `dv/tb/tests.txt` and `dv/tb/tests_long.txt`, on the current RTL of the main
line (`HISTORY.md`, Unreleased).

| Target | Required | Measured | Make target (test) |
|---|---|---|---|
| Records per cycle, 256 threads busy, random completion order, 10% TREADY low | at least 0.95 | 0.9998 | `make test` (throughput) |
| Same with 10% re-tags and 10% drops (egress build) | reported | 0.9929 | `make test` (throughput_retag) |
| Enqueue latency after the last predecessor's completion | at most 4 cycles | 3 (maximum; also 3 in the reduced configuration, and for re-tagged successors of a chain, each counted against 4 + (k - 1)) | `make test` (latency, retag_chain_latency) |
| Successors released after a watchdog expiry | within 16 cycles | 12 (maximum); 6 with younger re-tags into the domain around the expiry, 4 in the directed case | `make test` (expiry_latency, expiry_retag_race, expiry_successor_retag) |
| Order violations, losses and duplicates | zero over one million packets | zero over 1,000,000 packets in each build (1,666,952 records egress, 1,000,000 ingress) | `make test-long` (long) |

`make test` runs the same long test with 20,000 packets. `make test-long` is not part of CI.

Synthesis and timing of the full-size design, from `make synth` (run as its two parts
`make synth-ingress` and `make synth-egress`; slow corner RVT SS, fast corner FF, 2.08 ns), on the
current RTL, under the complete constraint file `syn/adc.sdc`: a setup uncertainty of 50 ps and
a hold uncertainty of 10 ps on top of the 5% late derate of synthesis, the cell library's
transition limit of 320 ps on every net, a driving cell on every data input and a load on every
output, each with its reason in the file. Synthesis aims at 88% of the period and sizes every
buffer tree it builds (`tools/README.rst`).

| Build | Setup, slow corner | Setup, fast corner | Hold, fast corner (before layout) | Cells | Flops | Macros | Area |
|---|---|---|---|---|---|---|---|
| ingress | +112.4 ps | +850.3 ps | -1.1 ps | 630,720 | 70,713 | 14 | 93,150 um2 |
| egress | +193.8 ps | +818.6 ps | -2.9 ps | 634,031 | 71,582 | 16 | 94,392 um2 |

Both builds meet 2.08 ns at both corners with more than the 100 ps by which one synthesis moves
a path after unrelated changes. The worst group of the ingress build is the tracker candidate
stage's slow-path flags loaded from its pair lookup, and that of the egress build the semaphore
error grant buffer's valid flags from the thread ends. A second synthesis of the same RTL with
another seed of the synthesis search (`make synth-ingress` and `make synth-egress` with seed 3
set in a copy of the synthesis script) gave +172.4 ps (ingress) and +56.8 ps (egress) at the
slow corner. The egress figure of that run, the semaphore queue table's pointer writes from the
unlink stage's thread, is less than 100 ps and is listed as a missed target. The groups within 250 ps are listed in `doc/known_issues.rst` (Timing edge). Hold before layout
misses by a few picoseconds on flop-to-macro write data of the record RAMs, which synthesis does
not repair and the layout does (`tools/README.rst`).

## Verification results

| Check | Result | Make target |
|---|---|---|
| Unit and top-level tests, team simulator and Verilator | every listed test passes but the known failures of `dv/known_fails.txt` (337 passed; the two runs of `apb_setup_hold` and the two of `bound_retag_stream` fail as listed); 197 top-level runs. Of the 194 that existed before the latest semaphore change, 179 print the same port digest as before it (`dv/tb/compare_digests.py`). The 15 others (`second_many`, `second_many_end`, `second_many_mix`, `second_many_wdog_off` and `second_wait_end`) are the runs with held error grants. In them the release channel now closes while such a thread's request is checked, and the digest takes `sem_rel_ready_o` in every cycle. Their other ports were not compared on their own | `make test` |
| Line and branch coverage, Verilator | ingress 99.2% of lines, 98.0% of branches; egress 99.4% of lines, 98.2% of branches (goal 90%); every cover point of the plan and every RTL cover property hit or excluded with its reason (no RTL cover property is excluded); 179 runs pass and the two listed `bound_retag_stream` runs fail as expected | `make coverage` |
| Formal proofs (bounded, sizes, depths and engines in `formal/sby/README.rst`) | 16 of 16 tasks pass. In the full environment (both completion ports, register release) at 2 cores of 2 threads: order to 14 steps, loss to 15, turn to 14, past the first thread that is released, returned to the pool and dispatched again (cover in step 12, linked again in step 15); at 16 threads order and loss to 11, turn to 10. Narrowed environment: re-tag hold to 14, head progress to 21 in one domain and 30 in four, expiry bound to 29; four reachability covers. Semaphore ownership to 11 with a grant to a thread's next packet covered in step 8, cover to 12. Slowest task 134 s (`progress_domains`) in a CI run with `JOBS=8` | `make formal` |
| Planted faults | 30 rows: 26 killed, 2 proved equivalent with eqy (m10, m34), 2 waived (m02, m44, equivalent by inspection, with their reasons in the table) | `make mutants` |
| Ordering protocol models | message model: 3,882,889 states, no error, 63 s; pipeline model with the re-tag move, the kept expiry, the stamped short queries and the refused pair: 4,163,939 states, no error, 229 s (limit 1,200 s), on a shared machine (what the model leaves out is in `formal/murphi/README.rst`) | `make model` |
| Lines of logic (neither blank nor comments) | RTL 10,924 in 44 files (largest `adc_trk_dom.sv` 589, `adc_sem.sv` 583 and `adc_trk_commit.sv` 576); top-level testbench 12,344; unit testbenches 9,859; formal harnesses 766; Murphi models 2,041; scripts 1,281 | `make lines` |

## Layout

The full design is about 630,000 cells, well past the 40,000 cells at which the layout runs
whole, so `make pnr` lays out the reduced configuration of `rtl/adc_reduced.f` (8 cores of 4
threads, 256 domains, 8 semaphores) for each build. It still holds about 122,000 (ingress) and
132,000 (egress) cells after synthesis. None of its arrays is past 4,096 bits, so the RAM
wrapper keeps them all in flops and the layout places no memory macro. The layout runs the
stock OpenROAD flow scripts on ASAP7 from one configuration, `pnr/config.mk`, with the
synthesis constraints `syn/adc.sdc` as they are, and is timed after extraction at the slow (WC,
RVT SS) and fast (BC, RVT FF) corners.

Results of the layout on the current RTL and constraints, run as `make pnr-BUILD` and printed by
`pnr/figures.py`. Cells and area are counted after layout, without tap and fill cells, and
slack is in ps.

| Build | Cells | Area | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Router DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|
| ingress | 144,970 | 19,854 um2 | 56.3% | +263.2 | +51.7 | +887.2 | +12.0 | 0 | 0 |
| egress | 156,784 | 21,626 um2 | 56.4% | +193.4 | +43.7 | +855.4 | +10.6 | 0 | 0 |

The routed netlist of each build is proved equal to its RTL by `make lec-BUILD` (part of `make
pnr`), on the current RTL, in two checks that chain. The routed netlist is first proved equal to
the synthesized one with every register paired, and the synthesized netlist is then proved
against the RTL with the stage records of synthesis as hints. The second check lets registers
differ from the RTL's, because synthesis drops constant bits and merges copies, and it replaces
the checker's guard against pulses on clocks and clears by a proof that the netlist's clocks and
clears are plain. Both checks of both builds ended with exit code 0, with the layouts of the table above. What the chained claim leaves out is listed in `doc/known_issues.rst`,
and `tools/README.rst` has the details.

`make gate` passes for both builds on the current RTL. Started from X, the synthesized reduced
netlist leaves reset with all 13 control outputs known in each of the 1,001 cycles checked, and
it passes the `smoke` test against the reference model (64 records in each build). `make pnr` and `make gate` are not part of CI.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds at full and reduced size, and the RTL's Verible formatting (`rtl/verible_format.flags`) |
| `make elab` | Synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make test` | Every unit and top-level test on the team simulator, and the unit tests on Verilator; prints `N passed, N failed` |
| `make coverage` | Line, branch and cover-point coverage under Verilator over the unit tests and the top-level tests of `dv/tb/tests_verilator.txt`, per build, against 90% and the exclusions of `dv/cov/exclusions.txt` |
| `make formal` | The bounded proofs of `formal/sby/` on the tracker and the semaphore unit at small sizes |
| `make test-long` | One million packets per build |
| `make model` | The Murphi models of the ordering protocol (needs the `rumur` package; outside CI) |
| `make mutants` | The planted-fault table in `dv/mutants/mutants.tsv` against its tests |
| `make synth` | Full-size synthesis and timing of both builds |
| `make pnr` | Layout of the reduced configuration of both builds, then the equivalence check of each routed netlist (outside CI) |
| `make gate` | The synthesized reduced netlists in the simulator: reset check from X and the smoke test (outside CI) |
| `make lines` | Lines of logic of the RTL, testbenches, formal harnesses, models and scripts |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make mutants`, `make test`, the register
header check, `make formal` and `make coverage`, and closes with the test tally. Tests listed in
`dv/known_fails.txt` run but do not fail CI. The tools and the steps they run are listed in
`tools/README.rst`.

## State of the main line

The last release is 1.0 (`HISTORY.md`). The main line since then mends five defects seen at the
ports (semaphore error grants held behind another thread's, the successor of an expired head
and a re-tagged successor left late, a re-tag head that held its old domain for its target's
order, and `QUAR_RELEASE` with a thread number the build does not have) and a semaphore request
that waits for held error grants and was judged by its thread's state at its final check rather
than at its handshake, with tests for each. It
counts a thread's held error grants in 20 bits so that second requests cannot close the request
channel while the watchdog runs, and carries timing changes that keep every port cycle as it
was. Both builds meet 2.08 ns at both corners in full-size synthesis with more than 100 ps to
spare, though a second seed of synthesis leaves the egress build +56.8 ps, and the reduced configuration is laid out, routed and proved equal to its RTL. Every
figure above is measured on this RTL. What it does not do is listed with reasons in
`doc/known_issues.rst`. In short: the egress build keeps less than 100 ps under a second seed of
synthesis, a finished
head held by a stream of younger re-tags into its domain waits past the release bound,
with the watchdog off more than a million second requests of one thread can still close the
request channel, a flush's head search can be held off by a stream of insertions, the short
queries and timing copies cost about 156,000 cells since 1.0, the layout covers the reduced
configuration only, the routed netlists are proved equal to the RTL in two chained checks whose
second claim is weaker than a register-by-register proof, and the formal proofs and models are
bounded.

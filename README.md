# Ansan-DCU

Ansan-DCU is the packet dispatch and completion engine of a run-to-completion network
processor with 64 cores of four threads. It hands each packet, control and timer descriptor to
one of 256 threads, one per cycle, and sends one record per packet (or per copy) to the queue
manager in dispatch order within each of 4,096 flow domains, even when threads finish out of
order, hang or fail. It also grants 64 semaphores in request order or in the dispatch order of a
domain. The RTL is SystemVerilog for ASAP7 at one clock near 480 MHz (2.08 ns), in two builds
selected by the top-level parameter `BUILD`: ingress (64 fabric queues, one copy) and egress
(256 port queues, up to eight copies). This is release 1.0 (`HISTORY.md`).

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
- Release engine at one packet per cycle with chaining, a chain limit, a direct path from the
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
the seeds listed in `dv/tb/tests.txt` and `dv/tb/tests_long.txt`, on the release RTL. The last
changes rebuilt logic within its cycles for timing (semaphore thread state, release engine pick,
domain table link, enqueue intake, semaphore grant picker). Every one of the 148 top-level tests
of `make test` prints the same digest of all output ports in every cycle
(`dv/tb/compare_digests.py`) on the release RTL as on the RTL before these changes, with the same
testbench.

| Target | Required | Measured | Make target (test) |
|---|---|---|---|
| Records per cycle, 256 threads busy, random completion order, 10% TREADY low | at least 0.95 | 0.9996 | `make test` (throughput) |
| Same with 10% re-tags and 10% drops (egress build) | reported | 0.9934 | `make test` (throughput_retag) |
| Enqueue latency after the last predecessor's completion | at most 4 cycles | 3 (maximum; also 3 in the reduced configuration) | `make test` (latency) |
| Successors released after a watchdog expiry | within 16 cycles | 13 (maximum) | `make test` (expiry_latency) |
| Order violations, losses and duplicates | zero over one million packets | zero over 1,000,000 packets in each build (1,668,855 records egress, 1,000,000 ingress) | `make test-long` (long) |

`make test` runs the same long test with 20,000 packets. `make test-long` is not part of CI.

Synthesis and timing of the full-size design, from `make synth` (run as its two parts
`make synth-ingress` and `make synth-egress`; slow corner RVT SS, fast corner FF, 2.08 ns), on the
release RTL, under the complete constraint file `syn/adc.sdc`: a setup
uncertainty of 50 ps and a hold uncertainty of 10 ps on top of the 5% late derate of synthesis,
a driving cell on every data input and a load on every output, each with its reason in the file.

| Build | Setup, slow corner | Setup, fast corner | Hold, fast corner (before layout) | Cells | Flops | Macros | Area |
|---|---|---|---|---|---|---|---|
| ingress | +21.8 ps | +860.9 ps | -1.9 ps | 474,722 | 61,677 | 14 | 71,845 um2 |
| egress | +42.4 ps | +837.3 ps | -2.9 ps | 478,521 | 62,554 | 16 | 73,195 um2 |

Both builds meet the clock at both corners. The margin is thin: a few path groups are within
50 ps (the domain table's read enables, the chain valid of the release engine, the enqueue's
count), and one synthesis moves a group by 100 ps and more after changes elsewhere, so they are
listed in `doc/known_issues.rst` (Timing edge). Hold before layout misses by a few picoseconds on
flop-to-macro write data of the record RAMs, which synthesis does not repair and the layout does
(`tools/README.rst`).

## Verification results

| Check | Result | Make target |
|---|---|---|
| Unit and top-level tests, team simulator and Verilator | every listed test passes but the known failures of `dv/known_fails.txt` (204 passed, and the two runs of `apb_setup_hold` fail as listed); 148 top-level runs, on the release RTL | `make test` |
| Line and branch coverage, Verilator | ingress 99.2% of lines, 97.7% of branches; egress 99.6% of lines, 98.4% of branches (goal 90%), on the release RTL; every cover point of the plan and every RTL cover property hit or excluded with its reason; 120 runs pass | `make coverage` |
| Formal proofs (bounded, sizes, depths and engines in `formal/sby/README.rst`) | 16 of 16 tasks pass. In the full environment (both completion ports, register release) at 2 cores of 2 threads: order to 14 steps, loss to 15, turn to 14, past the first thread that is released, returned to the pool and dispatched again (cover in step 12, linked again in step 15); at 16 threads order and loss to 11, turn to 10. Narrowed environment: re-tag hold to 14, head progress to 21 in one domain and 30 in four, expiry bound to 29; four reachability covers. Semaphore ownership to 11 with a grant to a thread's next packet covered in step 8, cover to 12. Slowest task 193 s (`loss`) in a CI run with `JOBS=8` on the release RTL | `make formal` |
| Planted faults | 29 rows: 26 killed, 2 proved equivalent with eqy (m10, m34), 1 waived (m02) | `make mutants` |
| Ordering protocol models | message model: 3,882,889 states, no error, 320 s; pipeline model with the retry: 3,757,722 states, no error, 298 s (limit 1,200 s), on a shared machine, on the release RTL (see `formal/murphi/README.rst`); the last changes kept the tracker's pipeline as modelled | `make model` |
| Lines of logic (neither blank nor comments) | RTL 8,623 in 38 files (largest `adc_trk_rel.sv` 550, `adc_trk.sv` 537, `adc_sem.sv` 512); top-level testbench 9,414; unit testbenches 7,966; formal harnesses 759; Murphi models 1,858; scripts 1,278 | `make lines` |

## Layout

The full design is about 475,000 cells, well past the 40,000 cells at which the layout runs
whole, so `make pnr` lays out the reduced configuration of `rtl/adc_reduced.f` (8 cores of 4
threads, 256 domains, 8 semaphores) for each build. It still holds about 100,000 (ingress) and
109,000 (egress) cells after synthesis. None of its arrays is past 4,096 bits, so the RAM
wrapper keeps them all in flops and the layout places no memory macro. The layout runs the
stock OpenROAD flow scripts on ASAP7 from one configuration, `pnr/config.mk`, with the
synthesis constraints `syn/adc.sdc` as they are, and is timed after extraction at the slow (WC,
RVT SS) and fast (BC, RVT FF) corners.

Results of the layout on the release RTL and constraints, run as `make pnr-BUILD` and printed by
`pnr/figures.py`. Cells and area are counted after layout, without tap and fill cells, and
slack is in ps.

| Build | Cells | Area | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Router DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|
| ingress | 116,837 | 16,427 um2 | 56.0% | +131.7 | +44.3 | +834.0 | +15.2 | 0 | 0 |
| egress | 128,410 | 18,274 um2 | 56.1% | +190.3 | +52.9 | +853.4 | +12.0 | 0 | 0 |

The routed netlist of each build is proved equal to its RTL by `make lec-BUILD` (part of `make
pnr`), on the release RTL, in two checks that chain. The routed netlist is first proved equal to
the synthesized one with every register paired, and the synthesized netlist is then proved
against the RTL with the stage records of synthesis as hints. The second check lets registers
differ from the RTL's, because synthesis drops constant bits and merges copies, and it replaces
the checker's guard against pulses on clocks and clears by a proof that the netlist's clocks and
clears are plain. Both checks of both builds ended with exit code 0, with the layouts of the table above. What the chained claim leaves out is listed in `doc/known_issues.rst`,
and `tools/README.rst` has the details.

`make gate` passes for both builds on the release RTL. Started from X, the synthesized reduced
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

## Release 1.0

This is release 1.0 of the block (`HISTORY.md`). It holds both builds at full size, meeting
2.08 ns at the slow and fast corners under the complete constraint file, with the reduced
configuration laid out, routed and proved equal to its RTL, and every target above measured on
the release RTL. What it does not do is listed with reasons in `doc/known_issues.rst`. In short:
the successor of an expired head can leave later than 16 cycles when a younger re-tag into its
domain completes at the same time, a finished head held by younger insertions into its domain or
a re-tag head that loses the inserter has no stated bound, a flush's head search can be held off
by a stream of insertions, a few path groups meet the clock by under 50 ps while single
syntheses move groups by 100 ps and more, the layout covers the reduced configuration only, the
routed netlists are proved equal to the RTL in two chained checks whose second claim is weaker
than a register-by-register proof, and the formal proofs are bounded with their deep tasks in
narrowed inputs.

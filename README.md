# Ansan-DCU

Ansan-DCU is the packet dispatch and completion engine of a run-to-completion network
processor with 64 cores of four threads. It hands each packet, control and timer descriptor to
one of 256 threads, one per cycle, and sends one record per packet (or per copy) to the queue
manager in dispatch order within each of 4,096 flow domains, even when threads finish out of
order, hang or fail. It also grants 64 semaphores in request order or in the dispatch order of a
domain. The RTL is SystemVerilog for ASAP7 at one clock near 480 MHz (2.08 ns), in two builds
selected by the top-level parameter `BUILD`: ingress (64 fabric queues, one copy) and egress
(256 port queues, up to eight copies).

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

- One dispatch per cycle to the enabled core with the most free threads, 32-bit dispatch
  sequence numbers and a stamp-span guard.
- Per-domain in-flight lists with a two-bank domain table, tail forwarding and a link check, so
  back-to-back dispatches into one domain link at one per cycle.
- Two completion ports (threads 0 to 127 and 128 to 255), classification of duplicate, late,
  unknown, wrong-port and malformed completions.
- Release engine at one packet per cycle with chaining, a chain limit, a direct path from the
  completion pipeline and expiry preemption; re-tag into another domain ordered by dispatch
  stamp; copies (egress build) in copy order.
- 64 ordered or unordered semaphores with one pending request per thread, sequence-number checks
  on every message, automatic release on completion and revoke on expiry.
- Per-thread watchdog timed from each thread's own dispatch, synthesized drops, quarantine with a
  two-condition rejoin, parity on every RAM and the semaphore table, in-order flush of a domain.
- APB4 registers, 32-bit counters, an error log and a level interrupt. The C register header is
  `sw/adc_regs.h`.

The specification, interface, tracker and semaphore chapters, verification plan, design review
and known issues are in `doc/` (reStructuredText, start at `doc/index.rst`).

## Measured results

Each figure below was measured by the make target named beside it, on the team simulator with
the seeds listed in `dv/tb/tests.txt` and `dv/tb/tests_long.txt`.

| Target | Required | Measured | Make target (test) |
|---|---|---|---|
| Records per cycle, 256 threads busy, random completion order, 10% TREADY low | at least 0.95 | 0.9997 | `make test` (throughput) |
| Same with 10% re-tags and 10% drops (egress build) | reported | 0.9944 | `make test` (throughput_retag) |
| Enqueue latency after the last predecessor's completion | at most 4 cycles | 3 (maximum) | `make test` (latency) |
| Successors released after a watchdog expiry | within 16 cycles | 14 (maximum) | `make test` (expiry_latency) |
| Order violations, losses and duplicates | zero over one million packets | zero over 1,000,000 packets in each build (1,665,943 records egress, 1,000,000 ingress) | `make test-long` (long) |

`make test` runs the same long test with 20,000 packets. `make test-long` is not part of CI.

Synthesis and timing, from `make synth` (slow corner RVT SS, fast corner FF, 2.08 ns):

| Build | Setup, slow corner | Setup, fast corner | Hold, fast corner | Cells | Flops | Macros | Area |
|---|---|---|---|---|---|---|---|
| ingress | -257.5 ps | +786.9 ps | +7.0 ps | 436,632 | 62,293 | 12 | 65,977 um2 |
| egress | -128.1 ps | +844.8 ps | +7.0 ps | 458,061 | 63,148 | 14 | 68,378 um2 |

The slow corner misses the clock. The failing paths and the work left are listed in
`doc/known_issues.rst`.

## Layout

The full design is about 440,000 cells, well past the 40,000 cells at which the layout runs
whole, so `make pnr` lays out the reduced configuration of `rtl/adc_reduced.f` (8 cores of 4
threads, 256 domains, 8 semaphores) for each build. It still holds about 90,000 (ingress) and
99,000 (egress) cells after synthesis. None of its arrays is past 4,096 bits, so the RAM
wrapper keeps them all in flops and the layout places no memory macro. The layout runs the
stock OpenROAD flow scripts on ASAP7 from one configuration, `pnr/config.mk`, with the
synthesis constraints `syn/adc.sdc` (2.08 ns, separate minimum and maximum delays on every data
port), and is timed after extraction at the slow (WC, RVT SS) and fast (BC, RVT FF) corners.

Results of the layout, run as `make pnr-synth-BUILD` and then `make pnr-layout-BUILD` (the two
steps of `make pnr-BUILD`) and printed by `pnr/figures.py`. The egress row was measured before
the latest dispatcher, semaphore unit and register changes (see `doc/known_issues.rst`). Cells and area are counted after
layout, without tap and fill cells, and slack is in ps.

| Build | Cells | Area | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | Router DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|
| ingress | 107,771 | 15,198 um2 | 56.2% | +228.0 | +40.6 | +906.8 | +15.4 | 0 | 0 |
| egress | 117,527 | 16,753 um2 | 56.2% | +242.0 | +48.0 | +915.4 | +21.6 | 0 | 0 |

`make gate` passes for both builds on the current RTL. The synthesized reduced netlist leaves
reset with every control output known when started from X, and it passes the `smoke` test
against the reference model. The equivalence check of the routed netlists (`make lec-BUILD`,
part of `make pnr`) has not passed yet. `make pnr` and `make gate` are not part of CI.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make test` | Every unit and top-level test on the team simulator, the unit tests and a top-level subset on Verilator; prints `N passed, N failed` |
| `make test-long` | One million packets per build |
| `make model` | The Murphi models of the ordering protocol (needs the `rumur` package; outside CI) |
| `make mutants` | The planted-fault table in `dv/mutants/mutants.tsv` against its tests |
| `make synth` | Full-size synthesis and timing of both builds |
| `make pnr` | Layout of the reduced configuration of both builds, then the equivalence check of each routed netlist (outside CI) |
| `make gate` | The synthesized reduced netlists in the simulator: reset check from X and the smoke test (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab` and `make test`. The tools and the steps
they run are listed in `tools/README.rst`.

## Not yet there

See `doc/known_issues.rst` for the list with reasons. In short: timing closure of the full
design at 2.08 ns, line and branch coverage, formal proofs and an equivalence proof of the
routed netlists have not been done, and the layout covers the reduced configuration only.

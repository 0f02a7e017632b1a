# History

## 1.0

The first release of Ansan-DCU: one RTL in two builds, ingress (64 fabric queues, one copy) and
egress (256 port queues, up to eight copies), at the full size of 64 cores of four threads, 4,096
flow domains and 64 semaphores.

- Dispatch of packet, control and timer descriptors to 256 threads at one per cycle, records to
  the queue manager in dispatch order within each domain through re-tags, copies, drops, hangs
  and parity errors, and 64 semaphores granted in request order or in a domain's dispatch order.
- Per-thread watchdog, parity on every RAM and table, error log, counters and APB4 registers.
- Both builds meet 2.08 ns at the slow and fast corners in full-size synthesis under the complete
  constraint file, and the reduced configuration is laid out, routed and proved equal to its RTL.
  The README gives every figure with the make target that measured it.
- The known issues (`doc/known_issues.rst`) name what this release does not do. Among them: the
  successor of an expired head can leave later than 16 cycles when a younger re-tag into its
  domain completes at the same time, a finished head has no stated bound while younger re-tags
  stream into its domain or while its own re-tag waits for the inserter, and both builds meet
  the clock by under 50 ps on a few path groups.

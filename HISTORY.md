# History

## Unreleased

Changes on the main line after 1.0. Both builds meet 2.08 ns on them in full-size synthesis
(README, Measured results). They are not a release yet, because a second seed of the synthesis
search leaves the egress build with less than 100 ps (`doc/known_issues.rst`).

- Semaphore requests: a request that waits in the check register for its thread's held error
  grants keeps the thread checks of its handshake. An end of its thread applied while it waits,
  or in its final check cycle, cancels it without a grant or log entry, where it used to get
  `GNT_ERR_THREAD` and log `ERR_SEM_THREAD`. A release of the requested semaphore taken with the
  request no longer turns its `GNT_ERR_REQUEST` into a grant.
- Semaphore releases: the release channel is held not ready, with the request channel, while a
  request of a thread with held error grants is checked, so no release or skip falls into the
  wait of such a request.
- Semaphore error grants: an error grant held for the thread's own pending request no longer
  holds other threads' error grants or keeps the request channel not ready. Each thread counts
  such grants in 20 bits, more than a thread can send before its watchdog expires, and they
  leave after the answer to its pending request.
- Release engine: a re-tag whose target has an older pending re-tag moves into the target and
  waits there, so its old domain goes on. An expiry that loses its slot to the inserter or the
  skid is kept and committed first, and hand-overs into its domain wait for it. The short
  queries of the chain and the expiry pair count only older pending re-tags, and a finished
  successor with a re-tag that is released at once chains.
- Register block: `QUAR_RELEASE` ignores a thread number that the build does not have.
- Timing rounds that keep every port cycle as it was: the chain lookup per source through
  one-hot successor copies, in its own module; the commit's slot choice per case of the late
  holds and parity, with a copy of its select for each group of consumers, and the enqueue
  stage's next state worked out for every offer; the completion register's one-hot thread; the
  grouped pair query with a tree stamp compare; the pick's kept expiries, the thread table, the
  flush engine, the turn pick and the domain table's link; the dispatcher's head for the
  watchdog; the semaphore unit's held counts, table pops, log flags and owed-grant picker.
- Semaphore unit timing that keeps every port cycle: the append's end compare reads its own
  copy of the thread, and its attempt reaches the queue table through one gate per group of
  eight semaphores, with the parity of each entry's candidates formed ahead of the decision.
- Constraints and synthesis: the constraint file sets the cell library's transition limit of
  320 ps on every net, and synthesis aims at 88% of the period and sizes every buffer tree
  itself (`tools/README.rst`).
- Directed and random tests for each of these, the head-bound monitor back in every top-level
  test, and corrections and additions to the interface and specification.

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

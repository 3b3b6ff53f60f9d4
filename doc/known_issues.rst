============
Known issues
============

Each line names a failing test, a missed target or a missing feature, with
its reason. A failing test stays in its ``tests.txt`` under a ``# known:``
line until it passes.

Missed targets
==============

* ``top.latency``: idle lane-to-lane header latency measures 19 cycles
  against the 14-cycle target.

Failing tests
=============

* ``top.reset``: a control packet arriving at a lane in the first or second
  cycle after reset never reaches the host, although the first cycle after
  reset must accept a transfer.
* ``top.recovery``: the port checker asserts that ``tx_valid`` holds until
  ``tx_ready``, but the specification lets Link Recovery withdraw an
  unaccepted transmit beat, so the checker is wrong here.
* ``top.linkdrop``: the port checker requires consecutive receive beats
  after a link drop has ended the packet early, which the specification
  allows, and port 0 sends an ADD one cycle after its link went down, which
  it does not.
* ``dev.recovery_mid``: the port checker flags the withdrawn beat and the
  fresh sop at Link Recovery (both allowed), and the lane ingress checker's
  occupancy assertion fires during Recovery.
* ``dev.counter_sets``: overflow drops are also counted as packets of the
  counter set, and an early-ended packet counts twice as poisoned, where
  the specification counts it once at the ingress.

Not built yet
=============

* ``dev.loss_credits``, ``dev.resync_pending``, ``dev.resync_early``,
  ``dev.resync_cut`` and ``dev.realloc_flush``: planned tests for review
  cases 16 to 20, not written.
* The sender takes SYNC records outside a resynchronization sequence and
  SYNC_DONE without every SYNC, which the specification no longer allows.

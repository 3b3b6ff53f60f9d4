============
Known issues
============

Each line names a failing test, a missed target or a missing feature, with
its reason. A failing test stays in its ``tests.txt`` under a ``# known:``
line until it passes.

Failing tests
=============

* ``top.dev_loss``: at upstream loss ports 1 and 2 withdraw an unaccepted
  transmit beat, where the specification completes a presented packet with
  zeros and poisons it, and the lane ingress and buffer checkers of port 2
  fire in the clear cycle.
* ``top.lane_disable``: Link Up in the USB4 Port capability reads 0 while
  Lane Disable is set, though it must follow ``p<n>_link_up``.
* ``dev.recovery_mid``: the port checker flags the withdrawn beat and the
  fresh sop at Link Recovery, both of which the specification allows, and
  the lane ingress checker's occupancy assertion fires during Recovery.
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

============
Known issues
============

Each entry names a failing test, a missed target, a weakness found by
review, a proof or a probe, or a feature not built yet, with its reason. A
failing test stays in its ``tests.txt`` under a ``# known:`` line until it
passes.

Missed targets
==============

* Clock. The clock of 2222 ps at the slow corner is not met. Synthesis of
  the full builds (``make synth``) reports the figures under "Timing"
  below, and the fixes of the worst paths that followed were measured unit
  by unit only.
* Layout. ``make pnr`` has not yet laid out every unit of both builds, and
  units with outputs that miss the boundary rule between units miss setup
  in their layouts. See "Timing" and "Layout" below.
* Equivalence. Not every routed unit is proved equal to its RTL. See
  "Layout" below.
* Coverage in CI. ``make coverage`` exists and checks lines, branches and
  the test plan's cover points, but it is not part of ``make ci``. Its run
  takes over an hour on this machine, and its last full run was not clean.
  See "Coverage" below.

Timing
======

Four attempts were made at the 2222 ps clock (450 MHz) at the slow corner
before this round: the control unit's CRC-32C as parallel XOR, pipelined
selects and counters, registered inputs that fed deep logic (transmit
ready at the lane egress, AXI read address ready at the host interface,
counter events at the counters space), and long selects split so that a
late one-hot only picks among precomputed results.

At the RTL of the start of this round (``30e8b1d``), ``make synth`` gives:

======  =======  =========  ===========  ================================
Build   Cells    Registers  Area (um2)   Worst slack, unplaced netlist
======  =======  =========  ===========  ================================
host    975,553  184,025    175,525      -173.6 ps (total -60.0 ns)
device  869,794  166,285    163,974      -767.4 ps (total -5.4 us)
======  =======  =========  ===========  ================================

The host build's worst paths end at the lane egress credit deltas
(``u_lane_tx/u_credit.ev_delta_q``, -173.6 ps, from
``delivered_hopid_q``), the protocol buffers' poison flags (-131.4 ps, from
the input queue's read pointer), the lane buffers' ``shared_used`` (-107.2
ps, from the lane ingress ``s3_sop_q``) and the USB3 reassembly (-107.1
ps). The device build's worst paths run from the upstream link unit's
``up_q`` through one cell of the top level that clears the stores
(``_07989_``, 117 loads left unbuffered for layout, 785 ps) into the
counters and the buffers' free lists; in layout each unit buffers its own
``clear``, so that figure says little about the logic.

Boundary rule. Units are laid out alone, so every unit output that another
unit reads must now arrive by 633 ps (see ``pnr/README.rst``). Timed alone
under that rule (``make timing``, ``build/flow/port_report.txt``), these
unit outputs miss it at ``30e8b1d``. The same outputs miss in both builds
unless noted; slack is of the unplaced netlist.

* Combinational from a unit input, so they miss by at least 100 ps
  whatever the logic: the configuration unit's path table ports
  ``pt[n].wr_valid``, ``wr_entry``, ``wr_mask``, ``wr_hopid``, ``rd_valid``
  and ``rd_hopid`` and its ``req.req_ready``, from the control unit's
  request (``req.req_adp``), worst -1556.9 ps; the buffers' ``enq.ready``
  and ``deq.req_ready`` from ``clear`` (to -871.4 ps) and the lane buffers'
  ``cret.flush_busy`` from ``pathev.hopid`` (-266.1 ps); the lane egress's
  and the USB3 adapters' ``egr.room_ret`` from ``clear`` (-562.1 ps,
  -1071.7 ps) and the lane egress's ``egr.ded_ok``, ``hold`` and
  ``discard`` from ``link.up``; the lane ingress's ``cret.occ_req`` from
  ``link.recovery`` (-587.4 ps); the control unit's ``notify[n].ready``
  from ``notify[0].valid`` (-197.7 ps); and every output of the counter
  merge (``hu_cnt_merge``), which is combinational from end to end (-195.4
  ps).
* Behind deep logic from a register: the crossbar's ``deq[n].req_egress``,
  ``req_queue`` and ``req_valid`` from the schedulers' ``req_src`` (-364.0
  ps) and its ``rd[n].ready`` from the egress owners (-78.8 ps); the
  buffers' ``rd.data`` from the word queue's read pointer (-281.8 ps); the
  lane ingress's ``enq.data`` from ``s3_sop_q`` (-409.5 ps); the USB3
  adapters' ``cnt.err_inc`` from the segmenter's link queue read pointer
  (-717.7 ps) and their ``enq.*`` from its output queue (-52.0 ps).

Layout
======

``make pnr`` lays out each unit of a build at full size under the boundary
rule; ``pnr/README.rst`` has every unit's figures and the RTL they are
from. This round's layouts are of the netlists of ``30e8b1d``. A layout
that misses setup only at outputs named under "Timing" above misses by the
RTL, not by the layout.

State at 20:35 UTC: of the host build, the host interface passes; the
configuration unit (-672.3 ps at WC, from ``req.req_adp[2]`` to
``pt[5].wr_valid``) and the protocol buffers (-190.1 ps, from ``clear`` to
``enq.ready``) route clean and meet hold but miss setup at those outputs;
the rest are running or waiting for memory. The shared machine left under
6 GB free, so the device build's crossbar and lane egress layouts were
stopped to be run again later.

Coverage
========

``make coverage`` builds every listed test under Verilator with line,
branch and cover point coverage, merges the data with Verilator's own
tools and fails on a unit below 90% of lines or branches, on a listed test
that fails under Verilator, and on a cover point that is not hit. Its last
full run took 70 minutes on a loaded machine, on the tree from before the
last credit, Sleep and crossbar fixes. It passed 232 of 235 tests and
measured:

=========  =================  =================
Unit       Lines              Branches
=========  =================  =================
buf        342/347 (98.6%)    178/184 (96.7%)
cfg        293/300 (97.7%)    101/104 (97.1%)
common     26/26 (100%)       20/20 (100%)
ctl        435/440 (98.9%)    156/156 (100%)
hia        562/571 (98.4%)    180/188 (95.7%)
lane_rx    311/319 (97.5%)    108/112 (96.4%)
lane_tx    331/336 (98.5%)    116/120 (96.7%)
link       27/27 (100%)       10/10 (100%)
path_tab   153/162 (94.4%)    50/52 (96.2%)
top        9/9 (100%)         10/10 (100%)
usb3       409/413 (99.0%)    147/148 (99.3%)
xbar       428/430 (99.5%)    133/136 (97.8%)
total      3326/3380 (98.4%)  1209/1240 (97.5%)
=========  =================  =================

The target still fails, for these reasons:

* ``dev.drop_return`` and ``dev.counter_sets`` stop under Verilator at the
  port checker's ``a_sop_first`` on the receive stream of port 1, and pass
  in the simulator. Both are listed as known in ``dv/dev/tests.txt``. The
  other device tests that stopped there before now pass under Verilator,
  since the device testbench uses the one lane partner of both builds, so
  the two left point at a second case in that partner's driver that is not
  found yet. (``dev.loss_target`` was still a known failure in that tree
  and passes since.)
* 340 of 350 cover points were hit. The ten missed are all in the packet
  buffer's cover module, whose bind still names signals that the split of
  the buffer moved (``head_sop``, ``stall``, ``dq_path_valid``,
  ``dq_count_nz``), so its arrival and request points read as not hit.
* The run does not fit CI's time, so it is not part of ``make ci``. The
  Verilator build of the device testbench alone compiled for over 45
  minutes.

Failing tests
=============

No listed test fails in the simulator (``make test``). Under Verilator,
see "Coverage" above.

Weaknesses found by review and probes
=====================================

* A packet that starts on a downstream port in the cycle of upstream loss
  is finished as a poisoned zero beat. The disconnect tests accept it
  because it is poisoned.
* A flow whose last credit was just debited can be picked once more by the
  crossbar, and the credit recheck cancels it at the cost of one decision
  slot. Removing it needs a one-credit-left signal per HopID from the lane
  egress.
* The unplug walk of a path table waits one cycle for each configuration
  write to that table and for each cycle that carries both a configuration
  read and a lookup, so its 128-cycle bound holds under any stream of
  configuration reads but not under a stream of writes.
* Packets of a second path on an Output HopID that another path owns are
  drained only while their ingress has nothing else in flight, so under
  sustained traffic from that ingress they hold their cells until the load
  pauses. They are counted as LinkDiscard.
* When the owner of a crossbar flow has been removed and the connection
  manager then rewrites only Weight, ISE, ESE, CE or Counter ID of a second
  path on the same Output HopID, that path takes over the flow while its
  earlier packets are still counted for discard. Some packets queued before
  the rewrite may then be sent and the same number of later ones
  discarded. Packet and credit counts still balance. No test covers it.
* A walker free and a no-path drop in one cycle leave the second NoPath
  count in a backlog, given in the next cycle with neither. Poisoned
  counter-set events also wait per set while new packets are counted.
  Both backlogs saturate at 255.
* The buffer queue proof is full at 2 cells and 2 queues only. At 4 cells
  it did not converge in ten minutes.
* The USB3 adapter's ``empty`` status rises one cycle late after a clear,
  so the store clear after upstream loss is seen a cycle later than the
  store is empty.
* A wake source in the cycle before Sleep entry is lost if a write to
  ROUTER_CS_5 holds entry off in the next cycle, because the router
  remembers a wake source for one cycle only.
* With Wake on Plug clear, a Hot Plug Event queued in the two cycles
  before Sleep entry is sent while the router is in Sleep.
* The host interface adapter applies a path change only to descriptors
  read after it, and completes a descriptor whose packet a router clear
  dropped with OK status (the host build never raises a clear).

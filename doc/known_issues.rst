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
* Layout. ``make pnr`` has laid out only part of the host build and none of
  the device build, and some of those layouts miss hold at the fast corner
  or leave router DRC violations. See "Layout" below.
* Equivalence. Not every routed unit is proved equal to its RTL. See
  "Layout" below.
* Coverage in CI. ``make coverage`` exists and checks lines, branches and
  the test plan's cover points, but it is not part of ``make ci``. Its run
  takes over an hour on this machine, and its last full run was not clean.
  See "Coverage" below.

Timing
======

Four attempts were made at the 2222 ps clock (450 MHz) at the slow corner:
two before this list was last written (the control unit's CRC-32C as
parallel XOR, then pipelined selects and counters), and two on the paths
that static timing of the unplaced host netlist then reported, worst first.
The inputs that fed deep logic were registered at the unit boundary (the
transmit ready at the lane egress, the AXI read address ready at the host
interface, the counter events at the counters space), and the remaining
long selects were split so that a late one-hot only picks among
precomputed results.

The last synthesis of both whole builds (``make synth``) ran on the RTL
from before the second pair of attempts:

======  =======  =========  ===========  ================================
Build   Cells    Registers  Area (um2)   Worst slack, unplaced netlist
======  =======  =========  ===========  ================================
host    906,460  175,798    164,896      -253.5 ps
device  848,130  158,674    158,708      -361.8 ps
======  =======  =========  ===========  ================================

The worst paths of the host build then ended at the lane egress credit
deltas and at the crossbar scheduler's round robin start, and those of the
device build at the same credit deltas, from the upstream link unit.

After the second pair of attempts, synthesis of the host build
(``make synth``, at the RTL before the last credit and Sleep fixes) gives
978,485 cells, 175,760 square micrometres and a worst slack of -180.7 ps
before placement, with -60.6 ns of total negative slack. Its worst paths
are the lane egress credit deltas (-180.7 ps, from the delivered HopID
register and from the upstream link unit), the protocol buffer's poison
flags (-131.4 ps, from its input queue), the lane ingress (-107.2 ps) and
the USB3 reassembly (-107.1 ps). The device build was not synthesized
again.

The units were then measured alone after their changes, each synthesized
by itself with a third of the cycle of input delay on every port, which
overstates inputs that come from registers in the router:

==========================  ===================  =====================
Unit                        Before (host build)  After (unit alone)
==========================  ===================  =====================
Lane egress                 -575 ps              -333 ps (from the crossbar refund HopID)
Lane ingress                -389 ps              internal paths +94 ps, ports -306 ps
Path table                  -148 ps              +89 ps
Lane buffer                 -453 ps              -20 ps
Protocol buffer             -225 ps              -20 ps
Crossbar scheduler          -325 ps              +53 ps
USB3 segmentation           -483 ps              -330 ps (host build)
USB3 reassembly             -283 ps              -327 ps (host build)
Configuration counters      -216 ps              -217 ps, then the events were registered, not measured again
Host interface receive      -259 ps              not measured again
==========================  ===================  =====================

The full-build figures moved by about 150 ps between runs of nearly the
same RTL, so a single figure per unit is a guide only.

The packet buffer was then measured alone under the unit boundary budget of
``syn/unit.sdc`` (inputs at 733 ps, outputs due by 633 ps), for each of its
three parameter sets, with ``tools/synth_unit.tcl``. The first column is the
RTL before its redesign and the second after it, both as static timing of
the unplaced netlist:

=========  ==========  =========  =====================
Buffer     Before      After      Layout estimate after
=========  ==========  =========  =====================
Lane       -299.9 ps   +19.3 ps   misses by 183 ps
Protocol   -223.3 ps   +110.5 ps  misses by 72 ps
Control    -160.9 ps   +237.8 ps  misses by 18 ps
=========  ==========  =========  =====================

The lane set is that of adapter 1, the protocol set that of adapter 5 (the
USB3 adapters build the same buffer) and the control set that of adapter 0.

Before the redesign the worst paths were the outputs ``flush_busy`` (from
the path change event), ``enq.ready`` and ``deq.req_ready`` (from clear),
and in the lane buffer the admission of the late HopID into the counter
backlogs, queue counts and free list. Synthesis also estimates the layout,
with port buffers and wires, and by that estimate every set still misses
on the read data output ``rd.data``, which leaves the word FIFO through its
read pointer and beat selects. No layout was run. The path table, measured
the same way after its walk change, has a worst slack of +228.6 ps for a
lane adapter and +292.9 ps for a protocol adapter, and meets the layout
estimate as well.

The configuration unit, the control unit and the counter merge were then
measured alone in the same way, before and after their outputs that other
units read were moved onto registers (the path table ports and request
ready of the configuration unit, the Hot Plug Event readies of the control
unit, the merged counter events). Slack is the worst over the unit's
outputs and over its register inputs:

============  ======  ==============  =============  =====================
Unit          Build   Outputs before  Outputs after  Register inputs after
============  ======  ==============  =============  =====================
Configuration host    -510.9 ps       +343.6 ps      +160.0 ps
Configuration device  -442.1 ps       +293.7 ps      +124.1 ps
Control       host    -195.9 ps       +254.1 ps      +50.2 ps
Control       device  -197.2 ps       +248.9 ps      +259.6 ps
Counter merge both    -187.6 ps       +502.4 ps      +1180.8 ps
============  ======  ==============  =============  =====================

Before, the worst outputs were the path table write entry (configuration
unit), ``notify[1].ready`` from ``notify[0].valid`` (control unit) and
``merged.err_inc`` (counter merge). After, the worst are ``sleep_ready`` and
``req.req_ready`` from registers, the request data to the configuration unit
and ``notify[*].ready`` at +251 ps or more, and the merged set events. The
worst register inputs before were -8.5 ps (host) and +29.6 ps (device) in
the configuration unit, at the counter sets from ``upstream_loss``, and
+229.1 ps and +198.0 ps in the control unit, at its CRC stage from
``egr.sop``, a path that this change did not touch. ``syn/unit.sdc`` sets
the output delay to 2222 - 633 ps, which takes the 50 ps setup uncertainty
off a second time, so these output figures are 50 ps stricter than the
boundary rule of the layout. No layout was run.

Layout
======

``make pnr`` lays out each unit of a build at full size, because both
builds are far above 40,000 cells (``pnr/README.rst`` lists the units). The
only layouts run were of the host build, at the RTL of the synthesis
figures above, on a heavily loaded machine where an 86,000-cell unit took
50 minutes. Twelve of its eighteen unit layouts were run, and every one
routed all its nets. Seven passed. Four missed hold at the fast corner
(lane egress -1.0 ps, host interface -45.2 ps, lane ingress of port 0 -28.5
ps, control buffer -10.2 ps), and the path table of protocol adapters 1 and
2 left two end-of-line violations on M5. The hold misses are direct
register to register paths that the 50 ps clock uncertainty made fail, and
the SDC now gives hold its own 15 ps uncertainty, which has not been laid
out yet. The crossbar, both USB3 adapters, the protocol buffers, the
control unit and the lane ingress of port 1 were not laid out, and no unit
of the device build was. ``make eqcheck`` proved the lane egress,
configuration unit, lane ingress of port 0, control buffer, path tables,
counter merges and link units equal to their RTL. The lane buffer proof
gave no answer within its budget, and the host interface proof had not
finished.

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
* The packet buffer pauses its walker while 255 NoPath counts wait, and
  holds a counted poisoned discard while 255 events of its counter set
  wait, so no count is lost. No test fills either backlog, so these pauses
  are not exercised.
* The enqueue and dequeue request readies of the packet buffer are still
  gated by ``rst`` without a register, because they must be low in reset and
  high in the first cycle after it. Once layout times the reset, that path
  cannot meet the unit boundary budget. The configuration unit's request
  ready is gated by ``rst`` in the same way, beside its skid register.
* The buffer queue proof is full at 2 cells and 2 queues only. At 4 cells
  it did not converge in ten minutes.
* The USB3 adapter's ``empty`` status rises one cycle late after a clear,
  so the store clear after upstream loss is seen a cycle later than the
  store is empty.
* A plug or unplug holds Sleep entry off for two cycles even with DHP set,
  so a downstream port whose ``link_up`` changes at least every other cycle
  keeps the router out of Sleep for as long as it does so.
* The host interface adapter applies a path change only to descriptors
  read after it, and completes a descriptor whose packet a router clear
  dropped with OK status (the host build never raises a clear).

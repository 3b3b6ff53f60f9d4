============
Known issues
============

Each entry names a failing test, a missed target, a weakness found by
review, a proof or a probe, or a feature not built yet, with its reason. A
failing test stays in its ``tests.txt`` under a ``# known:`` line until it
passes.

Missed targets
==============

* Clock. Synthesis of the host build (``make timing``) meets 2222 ps by its
  own layout estimate, but static timing of the synthesized, unplaced
  netlist still reports negative slack. The figures of the last run and the
  worst unit are given below under "Timing".
* Coverage. ``make coverage`` measures the RTL above 90% of lines and
  branches in total, but the target itself exits 1 because some top-level
  tests fail under Verilator, which the simulator passes, and the units
  ``common`` and ``top`` stay below 90%. See "Coverage" below.

Timing
======

Two attempts were made at the 2222 ps clock (450 MHz) at the slow corner:
the control unit's CRC-32C steps were rebuilt as parallel XOR over constant
matrices, then the datapath selects and counters were pipelined. The best
figures, from the synthesis report of the host build (``make timing``) at
the end of the second attempt, are:

================================  ==========================================
Figure                            Value
================================  ==========================================
Layout estimate of synthesis      met, 6 ps to spare
Worst slack, static timing of     -552 ps (6,511 failing endpoints)
the unplaced netlist
Area                              138,058 square micrometres
================================  ==========================================

The two measures differ because synthesis sizes the logic until its own
layout estimate just meets the clock, and static timing of that unbuffered
netlist sees drivers too small for their fan-out. Worst slack per unit in
the last run (ps): lane egress -552 (from the transmit ready port to the
128-way credit delta select), lane buffer -527, crossbar scheduler -377
(level select to the weighted round robin start), configuration counters
-343, USB3 segmentation -345, path table -305, host interface receive
-296 (address and fetch increments), USB3 reassembly -283, protocol and
control buffers -248, lane ingress -227. Many of the remaining paths start
at the reset port, which is now left out of timing before placement, and
the figures were not measured again after that change or after the lane
egress change that releases a cut packet's credit at Recovery.

Coverage
========

``make coverage`` builds every listed test under Verilator with line and
branch coverage and merges the tests that pass. Its last run took 20
minutes on a loaded machine and measured, from 174 passing tests:

=========  ================  ================
Unit       Lines             Branches
=========  ================  ================
buf        332/333 (99.7%)   165/168 (98.2%)
cfg        271/278 (97.5%)   99/102 (97.1%)
common     21/26 (80.8%)     17/20 (85.0%)
ctl        427/432 (98.8%)   150/150 (100%)
hia        541/550 (98.4%)   170/178 (95.5%)
lane_rx    294/302 (97.4%)   110/114 (96.5%)
lane_tx    267/272 (98.2%)   96/100 (96.0%)
link       27/27 (100%)      10/10 (100%)
path_tab   121/131 (92.4%)   38/40 (95.0%)
top        6/6 (100%)        8/8 (100%)
usb3       394/398 (99.0%)   143/144 (99.3%)
xbar       365/367 (99.5%)   122/124 (98.4%)
total      3066/3122 (98.2%) 1128/1158 (97.4%)
=========  ================  ================

The target still exits 1, for these reasons:

* ``common`` is below 90% because no test reaches the backlog path of
  ``hu_cnt_merge`` (a crossbar discard and an egress discard counted in
  the same cycle).
* 27 device tests stop under Verilator at the port checker's
  ``a_sop_first`` on a receive stream, although they pass in the simulator.
  The cause is not found yet. The device suite adds no coverage until then.
* ``xbar.random_rinit`` reports a debit of HopID 92 without credit at
  cycle 4166 under Verilator. The same test passes in the simulator on
  seeds 31 to 36.
* ``ctl.mix_device`` and ``buf.proto_random`` check that their random
  stimulus reached a case, and Verilator's random stream does not reach it.

The test plan has no cover points yet, so none are reported, and the flow
stays out of CI.

Weaknesses found by review and probes
=====================================

* Sleep is entered as soon as it is requested in the Enumerated state, not
  once every packet store and output buffer is empty, because the
  configuration unit has no input that says the stores are empty.
* Hot Plug Events already queued in a link unit are not flushed on upstream
  loss, because the link unit has no clear input. The control unit drops
  the event it holds, but a queued event can still be sent after the loss.
* A packet that starts on a downstream port in the cycle of upstream loss
  is finished as a poisoned zero beat. The disconnect tests accept it
  because it is poisoned.
* A SET that lowers an allocation under traffic leaves ``shared_ok`` one
  cycle optimistic at the lane egress.
* If the connection manager sets two paths to the same output HopID, the
  packets of the path that does not own the crossbar flow are never
  requested.
* A flow whose last credit was just debited can be picked once more by the
  crossbar; the credit recheck cancels it at the cost of one decision slot.
* The unplug walk of a path table yields to configuration accesses, so its
  128-cycle bound holds only while the connection manager leaves that table
  alone.
* The buffer's flush walker waits one cycle on each no-path drop, so
  sustained one-beat traffic to invalid HopIDs slows a flush.
* Poisoned counter-set events wait per set while new packets are counted;
  back-to-back one-beat poisoned packets could fill that backlog, which
  saturates at 255.
* The host interface adapter leaves one idle cycle on its enqueue port
  between transmit packets, applies a path change only to descriptors read
  after it, may leave DONE set in a few descriptors after a write-back
  error (the connection manager goes by CONS), and completes a descriptor
  whose packet a router clear dropped with OK status (the host build never
  raises a clear).
* The crossbar unit tests pass even when an ingress always grants the
  lowest asking egress, because no egress keeps asking; only the proof
  ``hu_xbar_ingress:grant`` catches that fault.
* ``top.dev_loss`` at transmit ready 30% fails on seeds 3, 5 and 6 (not
  listed in ``tests.txt``): the test's rule that nothing is delivered
  intact after the loss cannot hold for a packet whose last beat was
  already on the lane, which the transmit hold rule keeps unchanged.
* The device testbench keeps its own copy of the lane partner
  (``dv/dev/hu_dev_lane.sv``), and ``dv/top`` also has a device testbench,
  so two device environments stand side by side.

Not built yet
=============

* Place and route (``make pnr``), the equivalence check of the routed
  netlist and the gate-level test.
* Cover points of the test plan: ``make coverage`` reports line and branch
  coverage only.
* Sleep entry and exit beyond the register state (wake sources are not
  tested).

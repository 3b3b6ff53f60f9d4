============
Known issues
============

Each entry names a failing test, a missed target, a weakness found by
review, a proof or a probe, or a feature not built yet, with its reason. A
failing test stays in its ``tests.txt`` under a ``# known:`` line until it
passes.

Missed targets
==============

* Clock. The 2222 ps clock at the slow corner is not met in the static
  timing of the unplaced netlists that ``make synth`` writes for the builds
  with the PCIe adapters (``fd7dee5``): -961.8 ps (host) and -77.5 ps
  (device). Synthesis's own estimate of the layout misses it by 10.1 ps
  (host) and 13.7 ps (device). See "Timing". Before the PCIe adapters
  (``4f7938a``) the best of two attempts was -119.3 ps (host) and
  -137.6 ps (device) with the layout estimate met by 3 ps.
* Layout. Not every unit of both builds is laid out at this RTL, and
  several units that were laid out miss setup or hold. See "Layout".
* Equivalence. Not every routed unit is proved equal to its RTL. See
  "Layout".
* Coverage in CI. ``make coverage`` is not part of ``make ci``, because no
  full run has been timed on this tree (see "Coverage").

Timing
======

One run of ``make synth`` at ``fd7dee5``, the first of the builds with the
PCIe adapters and the seven-port crossbar, gives:

======  =========  =========  ==========  ====================  =====================
Build   Cells      Registers  Area (um2)  Worst slack unplaced  Layout estimate
======  =========  =========  ==========  ====================  =====================
host    1,283,831  242,026    221,481     -961.8 ps             missed by 10.1 ps
device  1,372,916  255,879    239,333     -77.5 ps              missed by 13.7 ps
======  =========  =========  ==========  ====================  =====================

The host build's worst paths all start at the PCIe adapter's protocol
buffer (``g_proto[3].u_buf``), at the register of the enqueue event's
``in_hopid``, and end in a crossbar scheduler's select stage
(``g_out[5].u_sched/s_slice[11]``, and every other scheduler's likewise).
The unplaced netlist has no buffering, so the register's 129 loads and
one inverter's 127 in each scheduler take 1,654 ps before the flow match
starts: every scheduler compares the event's HopID with each of its 128
flows' queues. The device build has the same logic, but its worst path is
again the USB3 reassembly (``u_rsm.u_merge.out_sop`` to
``store_wdata_q``), now -77.5 ps. The layout estimate, which sizes and
buffers, misses on ports: the configuration unit's ``sleep_ready`` to the
router port (host, -10.1 ps) and to the device's PCIe adapter
(``u_pcie_0/sleep``, -13.7 ps). The fix for the host path is a flow match
that reads the event's HopID through a few buffered copies, for example
one register per scheduler group in the buffer, and was not tried. The
builds were not synthesized again after the crossbar, USB3 and PCIe
changes that followed ``fd7dee5``.

Before the PCIe adapters, one run at ``4f7938a`` gave:

======  =========  =========  ==========  ====================  ==================
Build   Cells      Registers  Area (um2)  Worst slack unplaced  Layout estimate
======  =========  =========  ==========  ====================  ==================
host    1,090,471  209,018    191,535     -119.3 ps             met, 3 ps to spare
device  990,007    190,616    180,714     -137.6 ps             met, 3 ps to spare
======  =========  =========  ==========  ====================  ==================

Neither build met the clock in the unplaced netlist. The worst paths were in the USB3 adapters' reassembly
(``u_rsm.u_merge.out_sop`` to ``u_rsm.hold``, -119.3 ps in both host
adapters) and the device build's protocol buffer (``u_grant_fifo.rd_ptr``
to ``dfree_queue``, -137.6 ps).

Every unit output that another unit reads meets the boundary rule in
``make timing`` at ``bdb0c8a``, and with ``TIMING_ONLY='hu_xbar*'`` every
crossbar ingress and scheduler does too. The crossbar's own logic misses
it on 18 (host) and 15 (device) output bits, all from the stray drains'
``drain_queue`` registers to an ingress (worst -191.5 ps host, -171.2 ps
device), so those paths must be shortened or registered nearer the port.

A second attempt at these paths was made and not kept. Registering each
stray drain's egress beside its queue met the boundary rule (the crossbar's
outputs then had +508.7 ps or more in the host build) but left a path of
-109.1 ps inside the crossbar's own logic, from ``g_stray[2].rotate_mask``
through the search and the 128-way lookup. Steering the buffer's freed
cell by the discard removed the device buffer path from the worst host
endpoints, but the host build synthesized with both changes had a worst
path of -363.2 ps in a protocol buffer's descriptor flops
(``g_proto[2].u_buf/u_desc`` from the input queue's ``rd_ptr``), which
the netlist of ``bdb0c8a`` does not show, and the device build was not
synthesized. Loading the reassembly's ``hold`` on every stored step made
its path worse (-199.4 ps). None of these changes is in this tree. The
likely fixes are a lookup of each group's first stray queue beside the
group choice in the crossbar, and a shorter enable of ``hold`` in the
reassembly.

Layout
======

``make pnr`` lays out each unit of a build at full size under the boundary
rule, and ``pnr/README.rst`` ("Layouts of this tree") has every unit's
figures and the commit they are from. The layouts of ``5e17cf6`` and
``bdb0c8a`` stand for this tree's units other than the control unit and
its store, since after them only the control unit's RTL and its
connection to the store changed.
The units laid out at ``4f7938a`` have the second hold repair after the
clock tree. At the time of writing:

* These route clean and meet setup and hold at both corners: the
  configuration units, the USB3 adapters, the host interface, every host
  crossbar ingress and scheduler and the lane and protocol buffers of
  both builds (laid out at ``5e17cf6`` or ``bdb0c8a``), and, laid out at
  this tree, the device control unit, both control stores, every device
  crossbar scheduler and ingress, the host lane egress, every lane
  ingress, path table, link unit and counter merge. The lane buffers' and
  path tables' register files are placed in columns at the core's sides.
* The host build's control unit misses setup by 18.1 ps WC at one
  register, from the router state input ``rtr[13]`` through the route
  decode and the store share's adder to ``credit_q[3][2]``. The input
  arrives at 733.26 ps under the boundary rule, and 483 ps of the path
  are hold buffers. The RTL must shorten it, for example by registering
  ``rtr``. The device build's control unit passes.
* The device lane egress of this tree misses setup by 13.7 ps WC, from
  the crossbar's descriptor input ``egr.desc[31]`` to
  ``u_pack.carry[1][7]``. Half of that path's delay is hold buffers
  (below). The input path rework on branch ``lanetx`` (``4cc6f19``),
  laid out from its own device netlist, routes clean and meets setup and
  hold at both corners (+76.1 ps setup WC), so this miss ends when that
  RTL is merged.
* The crossbar's own logic misses setup in both builds on the stray
  drains' outputs to the ingresses (``drain_queue``), which ``make
  timing`` also finds: -157.5 ps WC host (``drain_queue[1][1]`` to
  ``g_in[1]``'s ``drain_egress``) and -143.8 ps WC device
  (``drain_queue[4][0]`` to ``g_in[4]``) on this tree. The host build's
  best figure is -150.5 ps at ``bdb0c8a``. The RTL had its two attempts
  at these paths (see "Timing").
* The crossbar's own logic now meets hold in both builds (+86.8 ps WC
  host, +96.9 ps device). At ``bdb0c8a`` the host build missed hold by
  228.8 ps WC and 147.1 ps BC on inputs that feed a register directly,
  where hold repair reached its buffer limit. The second attempt, a
  second hold repair after the clock tree with a larger buffer share,
  cleared that. Its padding costs setup on a few inputs that pass
  through logic to a register: 9 endpoints in the host build (worst
  -45.6 ps WC, ``head_egress[2]`` of ``g_in[0]`` to ``rd_ready[2]``, of
  whose delay 751 ps are hold buffers) and 3 in the device build (worst
  -20.6 ps WC, ``stray_take_queue[4]`` of ``g_in[1]`` to
  ``g_stray[1].nonzero[105]``).
* Hold on unit inputs. The boundary rule lets a unit input change 10 ps
  after the clock edge at the unit's clock port, while the unit's own
  clock tree brings the clock to its registers about 210 to 220 ps later.
  Hold repair therefore pads every input to register path by some 200 ps
  or more. Where a unit has many such inputs (11,387 in the crossbar's
  own logic, which now registers every crossing where it arrives) the
  flow's repair runs out of buffers, so a second repair after the clock
  tree may add up to as many hold buffers as the unit has cells. On a
  long input path the padding costs setup (the device lane egress and a
  few inputs of the crossbar's own logic). An earliest input delay that counts the
  sending unit's own clock tree would remove most of this padding. It is
  a change to the SDC and to every layout, so it was not made.
* Every unit of both builds now has a layout that stands for this tree.
  The layouts of ``a7d90d7`` and earlier in ``pnr/README.rst`` are of
  older RTL and do not.
* Proofs. A unit's proof is guided by the stages of the unit synthesized
  alone, which differ from its part of the build's netlist wherever
  synthesis built it otherwise in the build. At this tree each proof ran
  alone with the reset named and a 20-minute wall budget (25 minutes for
  a second attempt), on a machine at a load of 25 to 60 on 8 cores. These
  were proved: every link unit, counter merge and path table, every
  device crossbar ingress, the device scheduler of egress 0 and both host
  lane ingresses. The host lane ingress of port 1 gave no answer in 20
  minutes and proved at its second attempt with more time (in 11
  minutes), and that of port 0, whose first proof was stopped after 5
  minutes, proved at its second in 6 minutes. Both control units and the
  device scheduler of egress 3 gave no answer in 20 minutes (for the
  host control unit the checker left 85,535 compare points undecided)
  and had no second attempt in the time at hand. The proof of the host
  control store was stopped after 8 minutes to leave the checker to the
  smaller units. The device schedulers of egresses 1, 2 and 4, the device
  lane ingresses, the device control store and the host lane egress had
  no proof in the time at hand, and ``make equiv`` has none for the
  crossbar's own logic. Of the earlier layouts that stand for this tree,
  every host crossbar ingress and scheduler and the three USB3 adapters
  were proved, the configuration units gave no answer within 10 minutes,
  and the buffers and the host interface had no proof. The host control
  buffer at ``a7d90d7``, whose unit netlist synthesized alone proves in
  14 seconds against the same RTL while its routed netlist gave no answer
  in 20 minutes, points to the mismatch of the guiding stages rather than
  the reset. None of the units without an answer is a pass.

Before ``9615ddd``, most layouts were of the netlists of ``30e8b1d``, and
at ``798da71`` only the smallest changed units were laid out again. The
entries below give that earlier state.

* Boundary (``30e8b1d``). Every finished layout routes all its nets and meets hold at
  both corners, and every one meets setup from register to register at
  both corners (the "Reg to reg" column). All but the host interface and
  the protocol path tables miss setup, and only at outputs that miss the
  boundary rule by their RTL, listed under "Timing" (worst: configuration
  unit -672.3 ps host and -709.9 ps device, from ``req.req_adp`` to
  ``pt[n].wr_valid``; lane egress -310.6 ps host and -407.3 ps device, from
  ``egr.desc`` to ``egr.room_ret``; buffers -190.1 to -263.4 ps, from
  ``clear`` or ``pathev.hopid`` to ``enq.ready`` or ``cret.flush_busy``).
* Register file macros. The path tables and the USB3 adapters, which hold
  ``fakeregfile_128x64`` macros with every pin on one edge, left router
  violations at those pins under the flow's macro placer (in earlier
  layouts 81 to 483, and 228 to 423 in four path tables at ``798da71``).
  Their macros are now placed by ``pnr/macro_place.tcl``, R0 in columns at
  the core's sides with a 6 um channel without rows in front of the pins
  and M5 kept off the pins (``pnr/README.rst`` lists the attempts). At
  ``b1f6ff9``, whose path tables are those of ``798da71``, all five path
  tables of both builds route clean, meet setup and hold at both corners
  and are proved equal to their RTL, and all three USB3 adapters route
  clean, are proved equal to their RTL and meet hold but miss setup at
  ``lookup.req``, which their RTL drives as ``!rst`` (-151.3 to -152.4 ps
  WC).
* Crossbar. The crossbar (330,270 cells host, 238,941 device at
  ``b1f6ff9``) is laid out by parts: each ingress, each scheduler and the
  crossbar's own logic, under the boundary rule between them. At this RTL
  a scheduler's request passes through an ingress and the own logic back
  to the schedulers within one cycle, so every ingress misses the rule on
  its ten outputs (-807 to -943 ps, unplaced), every scheduler but egress
  0's on ``ev_stray`` (-757 to -842 ps), and the own logic on 282 ports
  host and 235 device (-641 and -623 ps); one side of each crossing must
  be registered. Six parts were laid out to try the flow (the device
  build's ingress 0, scheduler 2 and own logic, the host build's own logic
  and both egress 0 schedulers): each routes clean and meets hold and
  register to register setup, and only the egress 0 schedulers, which have
  no crossing, meet setup. The own logic has no equivalence proof.
* Hold. The SDC's own 15 ps hold uncertainty with the 20 ps repair margin
  cleared every hold miss of the layouts at ``9615ddd``; the worst hold at the fast
  corner of any finished layout is +9.4 ps (the counter merges), and no
  layout needed more than the flow's hold buffer limit.
* Machine. The machine was shared with many simulations and
  compiles (load 70 to 130 on 8 cores, under 3 GB free at times), and
  layouts started only while 6 GB stayed free. A 40,000-cell unit took
  about 45 minutes, so several units of both builds were not laid out in
  the time at hand (see the table in ``pnr/README.rst``).

Equivalence at ``9615ddd``. The proofs of ``make equiv`` (one at a time,
6 to 20 minutes each) proved 16 routed units equal to their RTL: all
five lane ingresses, all three USB3 adapters, the host configuration unit,
and the link units and counter merges of both builds. The control buffers of both
builds and the host control unit gave no answer, and the checker asked
for the reset to be named, which the proof job does not do yet. The other routed units (the host lane buffer, the protocol buffers, the
device configuration unit, the device control unit, the host interface
and the crossbar ingress and scheduler) had no proof in the time at hand. None of these is a
pass.

Equivalence at ``30e8b1d``. ``make equiv`` proved 13 routed units equal to their RTL:
the host configuration unit, protocol path tables, both lane ingresses,
link units and counter merge, and the device lane ingress of port 0, link
units and counter merge. The host lane buffer, protocol buffers, lane
egress and host interface gave no answer within the 45-minute wall budget
(the protocol buffers and the host interface twice, once guided by the
build's stages and once by the unit's own): each proof got about 330 s of
processor time in its 45 minutes on the loaded machine. The build's stages
are over the checker's size limit for a proof of one unit, so ``make
equiv`` now synthesizes each unit alone for stages of its own. These
proofs are not passes.

Coverage
========

No full ``make coverage`` run was made on this tree, so its time and the
per-unit figures are not known, and coverage stays out of ``make ci``. The
listed tests were run under Verilator's coverage build in parts while the
lane stream change was made: every device test (85 of 85 pass), every host
test (63 of 64 passed, the one failure being ``top.recovery`` before the
lane egress fix, which has not been rerun under Verilator since), and the
unit tests of every changed unit. Figures from those partial runs, which
are not the merged figure of a full run, were 94.0% of lines and 91.1% of
branches for the host tests alone and 96.6% and 95.5% for the device
tests alone. Cover points not hit in them: ``c_down_mid_packet`` and
``c_down_at_shared_beat`` of the lane ingress by the device tests (the lane
model never drives a valid beat while the link is down), ``size_17`` of
the USB3 adapter and ``resent_more_x_notification`` of the control unit.

Failing tests
=============

``xbar.random_rinit`` fails and is listed as known. The crossbar unit test
that starts the crossbar from random register values passes its own checks
(every packet delivered, none discarded) but the scheduler checker's
``a_spent_not_repicked`` fires, in egress 1 and 2, a few cycles after reset
and again much later. The test passed before the adapter numbers were
widened for PCIe. The crossbar's RTL did not change with that widening,
but its registers did, so the same seed gives another random start state.
The tree before PCIe (``4f7938a``) fails the same assertion from the random
start states of seeds 32 and 34 and passes from 33 and 35, so the fault is
older than PCIe and depends on a register that the reset leaves at its
random value. It was found by the final run of this tree and was not
traced to its register.

``sys.hec_faults`` and ``xbar.stale_request`` fail and are listed as known
(see "USB3 over two routers" and "Review findings").

Under Verilator the whole suite was not run on this tree (``make coverage``
was not run). The tests added or changed with PCIe tunneling and the lane
egress rework were run under it and pass: the 51 PCIe unit tests (the
three first-cycle tests again after the check of ``empty`` was added), the
nine passing two-router tests (``sys.hec_faults`` fails as in the
simulator), ``top.enum``, ``dev.enum``, ``top.adp_types``,
``dev.adp_types``, ``top.pcie_cap``, ``dev.pcie_cap``,
``top.first_cycle``, ``dev.first_cycle``, ``top.pcie_traffic``,
``dev.pcie_traffic``, the lane egress unit suite, ``top.latency``,
``dev.latency``, the crossbar unit suite (``xbar.stale_request`` fails as
in the simulator) and ``ctl.clear_pop_host`` and ``ctl.clear_pop_device``.
After the PCIe transmit changes (tag, turn-taking and the repeated
electrical idle state), the 58 PCIe unit tests, ``sys.pcie``,
``sys.perst_load`` and ``sys.pcie_gaps`` were run again under Verilator
and pass. The other tests in this list were not rerun after those changes.
After the fixes of the segment 0 end, the short DLLP with a TLP open, the
clear in the middle of a port TLP and the count backlog, the 63 PCIe unit
tests were run under Verilator (``dv/cov/run_cov.py --only pcie.``). 62
pass. ``pcie.pcie_random_1_up`` fails its stimulus check that the crossbar
ran out of room at least once, and it passes in the simulator. It passed
under Verilator on the tree before these fixes, so it is a regression whose
cause has not been found. Our guess is a shifted random sequence rather
than a fault in the adapter, but that was not checked. ``sys.pcie``,
``sys.perst_load`` and ``sys.pcie_gaps`` were run in the simulator only
after these fixes, and pass.
The other top-level tests were last run as a whole under Verilator before
the packed lane stream's final fixes, and the configuration and control
unit suites were not run under it after the adapter numbers were widened.

Weaknesses found by review and probes
=====================================

* The lane egress packs a packet's payload without masking the bytes past
  its Length, because the internal stream guarantees they are zero. A
  producer that broke that rule would put non-zero idle DWs on the lane,
  which the stream checkers would flag.
* A packet of two internal beats (37 to 68 bytes of payload) takes 2.5
  cycles of an egress on average since the ingress grant has its own
  cycle: 25.60 bytes per cycle at 64 bytes (``top.throughput_64``,
  ``dev.throughput_64``) and 27.20 at 68 bytes (``dev.perm_68``), against
  28.45 and 28.95 before. The target of 22.2 holds at every size, and the
  tightest size (69 bytes, three beats) is unchanged at 23.00, but a port
  now forwards clearly less at these sizes than a packed receive stream
  carries (30.1 bytes per cycle at 64 bytes).
* The crossbar's read ready toward a buffer may keep its value in the first
  cycle of a reset. Both sides clear at that edge, and no router port
  shows it.
* A packet that starts on a downstream port in the cycle of upstream loss
  is finished as a poisoned zero beat. The disconnect tests accept it
  because it is poisoned.
* After a path takes over a free crossbar flow while strays of its own
  queue still wait, its egress picks that flow again after each ask that
  is turned into a stray discard, so other flows of the same Priority on
  that egress wait until those strays are gone.
* The packet buffer pauses its walker while 255 NoPath counts wait, and
  holds a counted poisoned discard while 255 events of its counter set
  wait, so no count is lost. No test fills either backlog.
* The LinkDiscard backlogs of the lane egress and of the counter merge
  (63 counts each) would still lose counts past that, and their bound of one
  count per packet the lane egress held at link down is argued, not proved.
  The lane egress's checker holds its own owed count to 32. No checker is
  bound to the counter merge, and ``dev.discard_merge`` is the worst load
  that was run.
* The counter merge masks its outputs in the cycle of its registered clear,
  so a gate follows its output registers. Synthesis of the merge alone
  (``make synth-unit BUILD=device UNIT=hu_cnt_merge``) estimates 357 ps to
  spare at the 2222 ps clock, with the worst path through that gate. Its
  layout and proof predate this change.
* The buffer queue proof is full at 2 cells and 2 queues only. At 4 cells
  it did not converge in ten minutes.
* If a SYNC record and the handover of a cut packet of the same HopID were
  applied to the lane egress credit state at the same clock edge, the
  shared count would end one credit low. The router cannot produce that
  pair, and the credit proof assumes it.
* A plug or unplug holds Sleep entry off for two cycles even with DHP set.
* The host interface adapter applies a path change only to descriptors
  read after it, and completes a descriptor whose packet a router clear
  dropped with OK status (the host build never raises a clear).
* Elaboration warns that reads of non-power-of-two queues (``hu_fifo`` of
  depth 3 and 17, the USB3 segmenter's tail, the lane egress packer's
  chunk table) can pass their end. Every such read is bounded by the
  queue's count, and the warnings stay in every elaboration log.
* A crossbar ingress shows a packet at the head of its stream as soon as
  the buffer takes its request, before the answer. The crossbar can hand
  an egress to a packet that the buffer then refuses, and another ingress
  waiting for that egress loses up to two cycles. No test measures how
  often this happens under contention.
* An egress skips its select stage only when the enqueue event's flow is
  the only one it could pick. A packet whose event arrives while other
  flows of that egress wait takes one cycle more from event to request
  than the latency table in the specification shows for an idle router.

Review findings
===============

* ``Makefile``: ``make format`` formats every tracked ``.sv`` file. The 14
  files that Verible would change on this tree (nine testbench files and
  five RTL files) were formatted, whitespace only.
* A read of the whole RTL but the crossbar and the packet buffer (which
  were being rewritten) and of the top-level testbenches found ten faults.
  Seven were fixed with a test that failed before the fix: a path write
  held in the configuration unit across upstream loss (``dev.loss_skid``),
  LinkDiscard counts lost by the counter merge (``dev.discard_merge``),
  USB3 Framing and NoPath counts lost (``dev.u3_framing_both``,
  ``dev.u3_nopath_both``), the USB3 path's counter set
  (``dev.u3_set``), a poisoned control packet executed
  (``dev.ctl_poison_long``), counts owed from before upstream loss
  (``dev.u3_owed_loss``, ``dev.discard_loss_4`` to ``_20``) and one
  stalled destination blocking the control unit (``dev.ctl_hol_up``,
  ``dev.ctl_hol_down``). Checker assertions that could not fail were
  replaced or dropped. The style points of that read (interface files
  and module openings that ran to several sentences, a comment pointing
  the reader at the specification) were mended later, comments only.

* The host testbench predicted no Framing for a lane packet cut by a link
  drop and compared Framing as a lower bound. The specification counts
  such a packet once as Framing (Ingress, check 8), so the lane model now
  reports every packet that the link dropped before its end, the model
  predicts one Framing count for each one that the ingress took with its
  full length, and Framing is compared exactly at every adapter.
  ``top.linkdrop_beat`` reads and predicts 4.
* Other top-level pass conditions that only asked for a count above zero
  now compare with the model or the stimulus. ``top.hec`` and
  ``top.hec_100k`` ask for one Link Recovery request per predicted
  HecDropped count, ``top.axi_err`` for exactly one interrupt with RX_ERR,
  and ``top.notify`` for unacknowledged copies that reach memory 256
  cycles apart, within 8 cycles of ring delay. The checks of a count above
  zero that remain in ``dv/top`` and ``dv/dev`` make sure that the stimulus
  did what the test needs (overruns, cut packets, overflow drops), each
  beside an exact check of the result. The host balance check still
  compares NoPath, Overflow, Poisoned and LinkDiscard only as a sum,
  because the model does not predict flushed cells or link-down discards
  per adapter.
* ``hu_lane_rx_flush_chk`` now asserts what the lane ingress credit unit
  assumes of its buffer. ``flush_busy`` must be high within 3 cycles of a
  path change event of a valid path, and no flushed cell may be reported
  once the credit unit would trust a low ``flush_busy``, until the next
  event. It is bound in both top-level testbenches. The lane ingress unit
  testbench does not take it, because its buffer stand-in drives
  ``flush_busy`` and the flushed cells at random.
* The control unit's ``egr.room_ret`` was not a fault.
  ``ctl.clear_pop_host`` and ``ctl.clear_pop_device`` clear the unit
  while upward packets stream through its input buffer, 60 times each,
  and in 26 (host) and 16 (device) of them a beat was popped in the cycle
  before the registered clear. The room count stays exact, because the head DW merge
  holds its ready low in the registered clear cycle, so nothing is popped
  then, and the room of a beat popped the cycle before comes back in the
  crossbar's own clear cycle, which the restart absorbs. With the merge's
  ready left high in that cycle, the test fails as the finding expected.
* A read of the crossbar and the packet buffer against "Crossbar and
  egress", "Credits" and "Path tables" found two faults.

  * Fixed: a packet of a stray path admitted in the cycle in which the
    path table shows its removal is flushed with the queue, but its
    enqueue event reached the crossbar's stray counts a cycle after the
    removal had cleared them. The count outlived the flush, and a later
    drain, or an ask of the egress that the rewritten path took over,
    discarded the first packet that the path queued after the rewrite
    (``xbar.stray_flush``, which failed in every round with the late
    event). The crossbar now drops a stray count that arrives in the cycle
    after the removal of its queue. The crossbar's layouts and proofs
    predate this change.
  * Open: a dequeue request that a scheduler made for a path before the
    path moved to another Output Adapter or Output HopID can wait at the
    ingress while the buffer is not ready. If the moved path queues a
    packet before the buffer takes the old request, the buffer grants that
    packet to it. The packet then leaves at the old egress with the new
    Output HopID, and its credit is debited on the old HopID
    (``xbar.stale_request``, listed as known, where the buffer holds the
    request for 30 cycles). By the timing of the interfaces, a request
    that waits one cycle longer than usual is enough, so a path moved under
    traffic can have one packet misrouted, or one credit moved from one
    HopID to another. Without any wait, the old request can take a packet
    that was looked up just before the event and admitted just after it.
    That packet leaves where its old entry sends it, but its stray count
    stays and later discards a packet of the moved path. Both of these
    were worked out from the timing and not run. The fix is
    for the ingress to mark the asks of a removed queue that were made
    before the schedulers applied the removal, and to answer them as
    refused without asking the buffer. That changes the ingress's ask
    queue, its ports and its proof wrapper, so it is left to the
    crossbar's owner. The new checker assertion ``a_right_egress`` (a
    packet leaves at the adapter its descriptor names) fails on this case
    in every testbench that binds the crossbar checker.

  The rest of the read found nothing to fix: the room and credit
  bookkeeping of the schedulers (reservation, trimming, refunds, the
  kill of a spent flow), the weighted round robin and its give-back, the
  stray drain's rotation and gaps, the buffer's classification, shared
  count and allocation copy, the free list, the walker and the reader's
  cut-through rules.
* What was run for these changes: in the simulator every host test (69 of
  69 pass), 27 device tests that remove, move or flush paths, unplug a
  port or lose the upstream port (all pass), and the crossbar and control
  unit suites. Under Verilator the crossbar suite and the two
  ``clear_pop`` tests pass, ``xbar.stale_request`` fails as it does in the
  simulator, and ``make lint`` passes, as does a Verilator
  lint of the host build with ``hu_lane_rx_flush_chk`` bound. The other
  device tests were not run, and no host or device test was run under
  Verilator, because the top-level Verilator build did not finish in the
  time at hand.

* A second read of the crossbar, the packet buffer and the PCIe adapter
  against the specification left six faults with seven failing tests, each
  listed as known in its ``tests.txt``. The three below are still open.
  The three PCIe faults are fixed and their tests pass. A TLP of 253 to 256
  bytes that ended badly in the beat holding its byte 251 sent its 3h and a
  7h (``pcie.pcie_nullify_seg0_beat``). A DLLP 3h of the wrong Length while
  a TLP was open counted twice in the model, and the specification now
  says it counts once (``pcie.pcie_dllp_short_open``). An adapter read not
  empty after upstream loss in the middle of a port TLP
  (``pcie.pcie_clear_port_mid`` and ``pcie.pcie_clear_port_mid_up``). A port that stops
  in the middle of a TLP for link down or PERST# outside a loss still
  leaves the packet open in the segmenter, which holds ``sleep_idle`` low
  until the port's next packet. No test covers that case yet.

  * ``xbar.stale_drain``: a stray take that waits at the ingress while the
    buffer is not ready, across a move of its path to a free flow of another
    egress, discards the first packet of the moved path. It is the
    mechanism of ``xbar.stale_request`` through the ingress's own stray
    takes, so its fix must cover those too.
  * ``xbar.weights_lost``: an ask that loses at a contended ingress gives
    its Weight turn back only if no later decision of the same level came
    first, which is rarely the case, so a Weight 4 flow whose ingress other
    egresses also ask measures 3.47:1 against Weight 1 instead of 4:1.
  * ``buf.lane_setup_held``: when a path's allocation is raised while the
    reader still holds a granted packet of it, ``flush_busy`` falls as soon
    as the walker is done and the SET can go out, but classification keeps
    the old allocation until the last old cell is freed. Packets the
    partner sends within the new allocation in that time are dropped as
    Overflow. The window is the reader's drain time against the SET's
    round trip.

Adapter type triplets
=====================

The type triplets of the host interface adapter and of the Downstream and
Upstream PCIe adapters are taken from the adapter table of "USB4 v2
configuration space and tunneling", section 4, as it gives them (10h/01h/01h,
10h/01h/02h and 0Eh/01h/01h). That document notes that the value rows of
the table are not settled, so a CM that expects other values may not
recognize these adapters. The triplets sit in one table of the build
package, where a corrected value is a one-line change.

PCIe tunneling
==============

The PCIe adapters are in both builds with their unit testbench, top-level
tests and two-router tests, but not every part of the feature is closed.

* The 17.8 bytes per cycle target is measured for the adapter alone
  (``pcie.pcie_throughput``: 30.2 bytes per cycle transmit and 27.3
  receive, each direction at once, with 278-byte TLPs and a DLLP per four
  TLPs). It is not measured through a USB4 port that also carries a loaded
  USB3 tunnel, and ``sys.perst_load`` loads the tunnel without measuring
  its rate. The PCIe stores are still 16 cells with a 16-beat egress
  buffer, as for the other protocol adapters.
* The receive proof (``formal/hu_pcie_rx.sby``) is bounded. Its ``data``
  task passes at depth 14, where a TLP of two segments has not yet reached
  the port (about 23 cycles), so it says nothing about a splice of two
  segments. The unbounded ``ctl`` task was undecided after 45 minutes and
  is not in ``make formal``. The same property runs as a bound checker in
  five unit tests (``make formal``), which is what checks it today.
* When the CM sets PE on the host's adapter before the device's, in the
  reference's setup order, the host's activation 2h and PERST packet are
  still dropped at the device adapter as NoPath. The device's ``ei_out``
  and PERST# now follow within 1,024 cycles of its own PE, because both are
  repeated (``pcie.pcie_late_pe``). ``dv/sys`` still keeps the ports in
  electrical idle until both adapters are enabled, and that step-around
  has not been removed or rerun without it.
* While ordered sets and segments both wait, they take turns one for one
  (``pcie.pcie_os_stream``), so under an unbroken ordered-set stream at the
  port one control packet leaves per segment. TLP throughput under such a
  stream was not measured.
* No top-level test checks that a PCIe port takes a packet in the first
  cycle after reset. The port checker covers only the readies being low
  while reset is asserted.
* Elaboration warns of reads past the end of 10-entry arrays in ``hu_buf``,
  ``hu_buf_queue`` and ``hu_ctl_dec``, whose index can only name a real
  adapter. These were not changed.
* Neither build was synthesized, laid out or proved equal to its netlist
  with the PCIe adapters and the seven-port crossbar. ``hu_pcie`` alone
  under the unit budgets (``make synth-unit UNIT=hu_pcie``, with
  ``BUILD=device PARAMS='Build=1 Adp=8'`` for device adapter 8) meets the
  clock before placement with 308 ps to spare at host adapter 8 and 83 ps
  at device adapter 8. Synthesis's estimate of the layout leaves 156 ps and
  6 ps. The device figure was 94 ps by the same command before the
  transmit tag, turn-taking and repeat changes, and its worst path (the
  segmenter's framing, from the port queue to ``f_data``) did not change
  with them. The earlier figures of 219 ps (device) and 278 ps (host) were
  not reproduced by this command.
* The two-router testbench sets the PCIe ports' LTSSM and link up pins from
  the test, with no LTSSM model, so training is checked only as TS1 and TS2
  sets arriving end to end in order. Credit records on the cable are never
  faulted.

USB3 over two routers
=====================

``sys.hec_faults`` fails and is listed as known. A USB3 data packet that
loses a segment on the cable (an uncorrectable header, a lost packet or a
Recovery cut) can reach the USB3 link as one item, because Start, Middle
and End carry no sequence and the reassembly cannot see a missing Middle or
two losses in a row. For example, a 1,032-byte data packet came out as 776
bytes, and a 401-byte one as 410 bytes (the Start of one packet with the End
of the next). Checking the DPH's Data Length against the bytes reassembled
would catch most of these. In the same run, after such losses, the device
build's USB3 adapter started a new item on ``u0_out`` inside an open one
(``sop`` in two cycles running), which its checker ``a_link_framing`` and
the port checker's ``a_no_sop_inside`` report. Neither fault has been
fixed.

The CM model of the top-level testbench keeps one event sequence number for
every router, so an event from the device router with the host's last
number would be taken as a retry. No test sends events from the device
router yet.

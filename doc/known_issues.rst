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
  timing of the unplaced netlists that ``make synth`` writes: -119.3 ps
  (host) and -137.6 ps (device) at ``bdb0c8a``, whose RTL is this tree's
  but for the control unit, from the USB3 reassembly's ``u_merge.out_sop``
  to its ``hold`` register (host) and from the device protocol buffer's
  ``u_grant_fifo.rd_ptr`` to ``dfree_queue`` (device). Synthesis's own
  estimate of the layout meets the clock in both builds by 3 ps. Two
  attempts were made after this tree's registered crossings: the first
  took the worst paths from -645.7 ps (host) and -417.1 ps (device) at
  ``47229f1`` to the figures above, and a second tried the three paths
  left (see "Timing") and was not kept. These are the best figures.
* Layout. Not every unit of both builds is laid out at this RTL, and
  several units that were laid out miss setup or hold. See "Layout".
* Equivalence. Not every routed unit is proved equal to its RTL. See
  "Layout".
* Gate level. At ``bdb0c8a`` ``make gate`` passed the host enumeration,
  the host reset check and the device reset check, and the device
  enumeration did not compile against the netlist because new device tests
  read signals inside the RTL. Those reads now go through probes that the
  gate-level run replaces with constants, and the device enumeration was
  then run on the same netlist and passes (276 checks). The control unit
  changed after ``bdb0c8a``, so no gate-level run is of this tree.
* Coverage in CI. ``make coverage`` is not part of ``make ci``, because no
  full run has been timed on this tree (see "Coverage").

Timing
======

One run of ``make synth`` at ``bdb0c8a`` (4 threads, machine shared with
layouts and simulations), whose crossbar, packet buffers and units other
than the control unit and its store are as on this tree, gives:

======  =========  =========  ==========  ====================  ==================
Build   Cells      Registers  Area (um2)  Worst slack unplaced  Layout estimate
======  =========  =========  ==========  ====================  ==================
host    1,090,424  208,993    191,523     -119.3 ps             met, 3 ps to spare
device  989,973    190,591    180,692     -137.6 ps             met, 3 ps to spare
======  =========  =========  ==========  ====================  ==================

Neither build meets the clock in the unplaced netlist. The worst paths are in the USB3 adapters' reassembly
(``u_rsm.u_merge.out_sop`` to ``u_rsm.hold``, -119.3 ps in both host
adapters) and the device build's protocol buffer (``u_grant_fifo.rd_ptr``
to ``dfree_queue``, -137.6 ps). Their RTL must shorten these paths. The
layout estimate's latest paths are in the host build's lane ingress
(``emit_q`` to ``owed_q``) and the device build's lane egress
(``u_credit.crec_q`` to ``debit_shared``), each with 3 ps to spare.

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
figures and the commit they are from. The layouts of this tree use the RTL of
``5e17cf6`` for the units that became final there and of ``bdb0c8a`` for
the crossbar and the packet buffers. At the time of writing:

* The configuration units, the USB3 adapters, the host interface, the
  host lane egress, every host crossbar ingress and scheduler, the lane
  and protocol buffers of both builds and the device crossbar ingresses
  that finished route clean and meet setup and hold at both corners. The
  lane buffers' register files are placed in columns like those of the
  path tables, with the macro placer fenced between the columns.
* The device lane egress misses setup by 13.7 ps WC, from the crossbar's
  descriptor input ``egr.desc[31]`` to ``u_pack.carry[1][7]``. Half of
  that path's delay is hold buffers (below).
* The host crossbar's own logic misses setup by 150.5 ps WC on the stray
  drains' outputs to the ingresses (``drain_queue``), which ``make
  timing`` also finds, and hold by 228.8 ps WC and 147.1 ps BC on inputs
  that feed a register directly (``pathev[1].hopid`` to
  ``g_stray[1].removed_queue``), where hold repair reached its buffer
  limit.
* Hold on unit inputs. The boundary rule lets a unit input change 10 ps
  after the clock edge at the unit's clock port, while the unit's own
  clock tree brings the clock to its registers about 210 to 220 ps later.
  Hold repair therefore pads every input to register path by some 200 ps
  or more. Where a unit has many such inputs (11,387 in the crossbar's
  own logic, which now registers every crossing where it arrives) the
  repair runs out of buffers, and on a long input path the padding costs
  setup (the device lane egress). An earliest input delay that counts the
  sending unit's own clock tree would remove most of this padding. It is
  a change to the SDC and to every layout, so it was not made.
* Not laid out at this RTL for lack of time: the device crossbar's own
  logic, its schedulers and two of its ingresses, the lane ingresses, path
  tables, link units and counter merges of both builds, and the control
  units and their stores, whose RTL was not final. The layouts of
  ``a7d90d7`` and earlier in ``pnr/README.rst`` are of older RTL and do not
  stand for this tree.
* Proofs. A unit's proof is guided by the stages of the unit synthesized
  alone, which differ from its part of the build's netlist wherever
  synthesis built it otherwise in the build. Every host crossbar ingress and
  scheduler and the three USB3 adapters were proved. The buffers, the
  host interface, the device lane egress and the device crossbar
  ingresses had no proof in the time at hand. The configuration units and the
  host lane egress gave no answer within 10 and 20 minutes, and for the
  host configuration unit the checker found no relation between the
  registers of the two sides. The host control buffer at ``a7d90d7``, whose
  unit netlist synthesized alone proves in 14 seconds against the same
  RTL while its routed netlist gave no answer in 20 minutes, points to the
  mismatch of the guiding stages rather than the reset. None of these is
  a pass.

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

No listed test is known to fail in the simulator: ``make test`` on this
tree ran 376 tests that passed, and the two that failed (``dev.sleep_loss``
and ``dev.u3_framing_both``) were corrected and pass when run again.

Under Verilator the whole suite was not run on this tree (``make coverage``
was not run). The tests added or changed with this tree's RTL were run under it and
pass: the crossbar and buffer unit suites, the lane ingress, lane egress,
path table, link, counter merge, head DW merge, configuration, control,
USB3 and host interface unit suites, ``top.latency``,
``top.throughput_69``, ``dev.perm_69``, ``dev.loss_target``,
``top.first_cycle``, ``dev.first_cycle``, ``dev.loss_first``,
``dev.reset_loss``, the ``path_race`` tests of both builds, ``top.reset``,
``dev.reset``, ``dev.discard_merge``, ``dev.discard_merge_28``,
``dev.loss_skid``, the ``dev.u3_`` tests, ``dev.ctl_poison``,
``dev.ctl_poison_long``, ``dev.ctl_hol_up`` and ``dev.ctl_hol_down``. The
host top-level tests were last run as a whole under Verilator before the
lane egress's withdrawal fix.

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

* ``Makefile``: ``make format`` formats every tracked ``.sv`` file. It was
  not run on this tree. At the previous release it would have rewritten 14
  testbench files that are not in Verible's form.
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
  replaced or dropped. Still open:

  * The host testbench compares Framing with the model's prediction as a
    lower bound, and the model predicts no Framing for a packet cut by a
    link drop, so a wrong Framing count after a link drop passes every
    host test (made exact, ``linkdrop_beat`` reads 4 against 0 predicted).
  * Style: several interface files, ``hu_cnt_merge`` and ``hu_head_merge``
    open with summaries of several sentences, the module openings of
    ``hu_cfg``, ``hu_cfg_rtr``, ``hu_ctl_notif`` and ``hu_lane_tx_credit``
    run to five or six sentences, and a comment in ``hu_lane_rx`` points
    the reader at the specification.
  * The lane ingress credit unit assumes that the buffer's ``flush_busy``
    rises within 3 cycles of a path change event and stays high until the
    last freed cell of the flush is reported. No checker asserts it, so a
    change in the buffer that broke it would send the SET of a revalidated
    path early.
  * The control unit returns crossbar room with ``egr.room_ret`` from a
    register that only the reset clears. A beat popped in the cycle before
    the crossbar restarts its room count on the registered clear could
    leave that count one beat high. This was found by reading and was not
    reproduced.
  * The crossbar and the packet buffer have not had the same read after
    their rewrite.

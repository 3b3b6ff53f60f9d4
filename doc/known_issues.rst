============
Known issues
============

Each entry names a failing test, a missed target, a weakness found by
review, a proof or a probe, or a feature not built yet, with its reason. A
failing test stays in its ``tests.txt`` under a ``# known:`` line until it
passes.

Missed targets
==============

* Throughput at 64-byte payloads. Each USB4 port must forward 80 Gb/s of
  payload. A packet with a 64-byte payload and its 4-byte header takes three
  32-byte beats on the lane, so the lane carries at most 21.33 bytes of
  payload per cycle (76.8 Gb/s at 450 MHz), below the 22.2 bytes per
  cycle. ``top.throughput_64`` and ``dev.throughput_64`` measure 22.67 and
  22.66 bytes per cycle counting the header as the specification's
  Throughput section does, and pass on that count. Meeting the target on
  payload needs the lane stream to start a packet inside a beat, a change
  of the logical layer interface that this release does not make.
* Clock. The clock of 2222 ps at the slow corner is not met: on this tree
  ``make synth`` gives -123.7 ps (host, lane egress credit deltas from
  ``picked_q``) and -109.5 ps (device, control buffer grant queue from
  ``dq_cell``) before placement, and unit outputs still miss the boundary
  rule between units. See "Timing" below.
* Layout. Not every unit of both builds is laid out: the crossbar is
  laid out by parts, but its parts miss the boundary rule between them by
  their RTL, and only six of its 24 parts have been laid out. The layouts
  that finished route all nets, meet hold and meet setup from register to
  register, and miss setup only at outputs that miss the boundary rule.
  Many are of the earlier RTL ``30e8b1d``. See "Layout".
* Equivalence. Not every routed unit is proved equal to its RTL; five
  proofs gave no answer. See "Layout" below.
* Coverage in CI. ``make coverage`` exists and checks lines, branches and
  the test plan's cover points, but it is not part of ``make ci``, because
  no full run has yet been timed on a machine that CI could rely on. See
  "Coverage" below.

Timing
======

Four attempts were made at the 2222 ps clock (450 MHz) at the slow corner
before the boundary rule was set: the control unit's CRC-32C as parallel XOR, pipelined
selects and counters, registered inputs that fed deep logic (transmit
ready at the lane egress, AXI read address ready at the host interface,
counter events at the counters space), and long selects split so that a
late one-hot only picks among precomputed results.

At ``f480ec4``, before synthesis kept the crossbar's ingresses and
schedulers whole, one run of ``make synth`` gave the figures below. Its
worst paths are the lane egress credit deltas (host -123.7 ps, device
-86.7 ps, from ``picked_q``), the host interface fetch queue (host -95.9
ps) and the control buffer's grant queue (device -109.5 ps).

======  =======  =========  ===========  ================================
Build   Cells    Registers  Area (um2)   Worst slack, unplaced netlist
======  =======  =========  ===========  ================================
host    999,471  188,051    178,378      -123.7 ps (total -31.5 ns)
device  899,971  170,825    167,004      -109.5 ps (total -19.1 ns)
======  =======  =========  ===========  ================================

With them kept, for the crossbar's layout by parts, ``make synth`` at
``b1f6ff9`` (the same RTL) gives -134.9 ps host (total -42.4 ns, still
the lane egress credit deltas) and -162.8 ps device (total -32.6 ns), the
device build's worst paths then ending in the schedulers, from other
units through their ports (``pnr/README.rst``, "Synthesis").

An earlier run, at RTL ``798da71`` (before the registered outputs of the
configuration unit, control unit and counter merge and the crossbar stray
rotation fix), gave:

======  =======  =========  ===========  ================================
Build   Cells    Registers  Area (um2)   Worst slack, unplaced netlist
======  =======  =========  ===========  ================================
host    999,563  187,782    178,334      -169.6 ps (total -40.3 ns)
device  896,775  170,534    166,760      -218.5 ps (total -16.1 ns)
======  =======  =========  ===========  ================================

Both builds' worst paths end at the lane egress credit deltas
(``u_lane_tx/u_credit.ev_delta_q[0][9]``, from ``u_credit.picked_q[0][0]``).
Then come, in the host build, the crossbar's stray drain egress (-110.4 ps,
from ``g_stray[4].rotate``) and the host interface's in-flight fetch queue
(-95.9 ps, from ``u_rx.u_fetch.fetch_idx``), and in the device build the
control buffer's grant queue count (-109.5 ps, from ``dq_cell[0]``). The
unit outputs that miss the boundary rule at this RTL are listed by ``make
timing`` in ``build/flow/port_report.txt``.

Timed alone under the boundary rule at ``798da71`` (``make timing``), the
lane egress, the host interface, the path tables, the link units and the
host build's USB3 adapters meet it. These outputs still miss it:

* Combinational from a unit input: the configuration unit's path table
  ports ``pt[n].wr_entry``, ``wr_valid``, ``wr_mask``, ``wr_hopid``,
  ``rd_valid`` and ``rd_hopid`` and its ``req.req_ready``, from the control
  unit's request ``req.req_adp`` (-1561.2 ps host, -1531.9 ps device); the
  control unit's ``notify[n].ready`` from ``notify[n].valid`` (-290.4 ps
  host, -324.4 ps device); every output of the counter merge (-195.4 ps).
* Behind deep logic from a register: the lane ingress's ``enq.data``,
  ``poison``, ``valid`` and ``eop`` from ``s3_sop_q`` (-463.5 ps host,
  -595.5 ps device); the crossbar's ``deq[n].req_queue``, ``req_egress``
  and ``req_valid`` from the schedulers' ``req_src`` and ``req_valid``
  (-397.4 ps host, -295.5 ps device) and its ``rd[n].ready`` (-44.4 ps);
  the buffers' ``rd.data`` from the word queue's read pointer (lane
  -326.6 ps host and -301.6 ps device, control -121.5 and -288.4 ps,
  protocol -25.1 and -99.7 ps); the device USB3 adapter's ``enq.*`` from
  its segmenter's output queue read pointer (-166.3 ps).

The unit-alone figures below that name ``syn/unit.sdc`` were measured with
an output delay of 2222 - 633 = 1589 ps, which with the 50 ps setup
uncertainty taken off again asked for outputs by 583 ps, 50 ps earlier than
the boundary rule; ``syn/unit.sdc`` now gives 1539 ps, so their output
slacks are 50 ps pessimistic.

At the earlier RTL ``30e8b1d``, ``make synth`` gives:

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

The unit port budgets (``syn/unit.sdc``) now replace the third of a cycle
on every port. Every unit input arrives 733 ps after the edge and every
unit output must leave by 633 ps, so a path from a unit input straight to a
unit output cannot meet them. The lane ingress and the USB3 adapter were
synthesized alone against these budgets at every parameter set that the
builds use (``tools/synth_unit.tcl``). Their only failing paths were of
that kind, from the link state to the credit record valid and the
occupancy read, and from the store clear to the USB3 link ready, the room
return and the counter events. These outputs are now driven from
registers, or no longer read the clear. After the change:

===================================  ===============================================
Unit and parameters                  Worst slack, unit alone, before placement
===================================  ===============================================
Lane ingress, host 1 and 3           +45.5 ps (credit SET pick into the pending SETs)
Lane ingress, device 1, 3 and 5      +45.5 ps (the same path)
USB3 adapter, host 6 and 7           +118.7 ps (reassembly head into the half-beat hold)
USB3 adapter, device 7               +118.7 ps (the same path)
===================================  ===============================================

The USB3 link ready still reads the reset, since it must be low in every
cycle of reset. The reset is out of timing until placement, so this path is
first timed by the layout. Neither unit has been laid out again.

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

The crossbar was later synthesized alone with the unit port budgets
(inputs arriving 733 ps after the clock, outputs due by 633 ps). Before the
stray drain changes its worst slack was -36.5 ps, at the stray counts fed
from the buffers' enqueue events, which are now registered first. After
them it is -25.5 ps, at the dequeue request HopID and egress sent to the
buffers. These outputs stay combinational from the scheduler's request
registers through the ingress grant, because registering them would add a
cycle to the idle latency.

Since then each unit is budgeted for a layout of its own (``syn/unit.sdc``).
Every unit input arrives 733 ps after the clock edge, and every unit output
must be out by 633 ps, which leaves 100 ps for the wire to the next unit.
The lane streams are the router's own ports and keep the router's budget.
Under these rules the lane egress and the crossbar were synthesized alone
for the host build (``make synth-unit UNIT=hu_lane_tx`` and
``UNIT=hu_xbar``), before and after the credit pipeline of the lane egress
and the registered select slice of the scheduler:

==============  ===================================  ===================================
Unit            Before                               After
==============  ===================================  ===================================
Lane egress     -445.9 ps, ``room_ret``, ``hold``,   +66.9 ps (shared count change, from
                ``discard`` and ``ded_ok[0]`` were   a register), 72,626 cells; the
                combinational from the crossbar      layout estimate misses by 19 ps on
                stream and the link state, and the   ``ded_ok`` (0.8%)
                credit deltas missed by 196 ps from
                the debit HopID
Crossbar        -36.5 ps (stray counts, from the     -147.5 ps (stray counts, from the
                enqueue events); scheduler +33 ps    enqueue events); scheduler -0.5 ps
                (packet count from ``s_level``),     (flow table from a path change
                round robin start +307 ps            event), packet count +11.2 ps (from
                                                     ``shared_ok``), round robin start
                                                     +282 ps
==============  ===================================  ===================================

Static timing of the unplaced netlist gives these figures, the scheduler's
from ``tools/timing_ends.tcl`` on the crossbar netlist. The crossbar still
misses the target. Its worst paths are the stray counts of the crossbar
top, which are being reworked apart from this change, and the scheduler's
flow table write from a path change event, 0.5 ps short. The device
build's lane egress was not synthesized alone, and no unit was laid out
under the new budgets. In the lane egress the link state and every credit
event now reach the counters through a register, so the paths from the
link unit into the credit deltas that failed in the device build now end
at those registers.

The configuration unit, the control unit and the counter merge were then
measured alone in the same way, before and after their outputs that other
units read were moved onto registers (the path table ports and request
ready of the configuration unit, the Hot Plug Event readies of the control
unit, the merged counter events). Slack is the worst over the unit's
outputs and over its register inputs:

=============  ======  ==============  =============  =====================
Unit           Build   Outputs before  Outputs after  Register inputs after
=============  ======  ==============  =============  =====================
Configuration  host    -510.9 ps       +343.6 ps      +160.0 ps
Configuration  device  -442.1 ps       +293.7 ps      +124.1 ps
Control        host    -195.9 ps       +254.1 ps      +50.2 ps
Control        device  -197.2 ps       +248.9 ps      +259.6 ps
Counter merge  both    -187.6 ps       +502.4 ps      +1180.8 ps
=============  ======  ==============  =============  =====================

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

``make pnr`` lays out each unit of a build at full size under the boundary
rule, and ``pnr/README.rst`` has every unit's figures and the RTL they are
from. At ``9615ddd`` (packed lane stream) the units whose RTL is final were
laid out from that commit's ``make synth``. The lane ingresses, link
units, counter merges, control units, host interface and USB3 adapters
pass. The packet buffers and the configuration units route
clean and meet hold and register to register setup, but miss setup on a
path from the reset input to a ready output that their RTL gates with the
reset (``enq.ready``, ``deq.req_ready`` or ``req.req_ready``, -175.2 to
-214.9 ps WC), so their RTL must drop that term. The device build's lane
buffer left 193 router violations at the pins of one register file, which
the flow's macro placer set in the core, and has no sign-off figures. The
path tables were not laid out again, since their elaborated RTL at
``9615ddd`` is exactly that of ``b1f6ff9``, whose layouts pass.

Still missing at ``9615ddd``:

* the lane egress (``hu_lane_tx``), whose RTL is still being changed;
* the crossbar's parts, whose crossings miss the boundary rule by design
  at this RTL (below). The host build's ingress 0 and scheduler 1, laid
  out to try them, route clean and meet hold but miss setup at those
  crossings (-682.9 and -732.6 ps WC);
* a clean layout of the device build's lane buffer, which needs its
  register files placed like those of the path tables;
* the proofs of the units listed as not proved in ``pnr/README.rst``.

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
  violations at those pins under the flow's macro placer (in the last
  round 81 to 483, and 228 to 423 in four path tables at ``798da71``).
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
  cleared every hold miss of the last round; the worst hold at the fast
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

``make coverage`` builds every testbench under Verilator with line,
branch and cover point coverage, merges the data with Verilator's own
tools and fails on a unit below 90% of lines or branches, on a listed test
that fails under Verilator, on a cover point that is not hit or missing
from the data, and on a cover module bound to a missing or undriven
signal. The last full run that finished took 70 minutes on a loaded
machine, on the tree from before the last credit, Sleep and crossbar fixes,
and the device testbench alone compiled for over 45 minutes. It passed 232
of 235 tests and measured:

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

Since then the three causes it listed have been dealt with:

* ``dev.shared_output`` and ``dev.shared_output_owner`` were not run under
  Verilator after the stray drain and takeover changes, because the device
  testbench's Verilator build had not finished after 80 minutes on a loaded
  machine. Both pass in the simulator, and every crossbar unit test passes
  under both.
* ``dev.drop_return`` and ``dev.counter_sets`` stopped at ``a_sop_first``
  on port 1's receive stream because of the lane partner's driver. A packet
  driven directly (``drive_packet_now``) cleared the receive lines after its
  last beat, and the next such packet set them in the same time step.
  Verilator commits the two nonblocking assignments to one signal in source
  order rather than in the order they ran, so the first beat of the second
  packet was lost. The driver now clears idle lines at the falling edge, and
  both tests pass under Verilator and in the simulator.
* The packet buffer's cover module is bound to the signals of the split
  buffer, and its eleven arrival and dequeue bins are hit by the buffer's
  unit tests alone. Verilator had created implicit nets for the four moved
  names. The coverage build now stops on an implicit net or an undriven
  signal, and the report fails on a declared point that no build carries.
* The top-level testbenches are built with their tasks kept as functions,
  and each testbench is compiled once with all compiles and tests sharing
  the run's job slots. The device testbench now takes about 4 minutes of
  processor time to compile (most of an hour before). The unit builds,
  which keep inlined tasks, take between half a minute and four minutes of
  processor time each.

No full run has finished on the current tree. The machine was shared with
other compiles and layout runs at a load average of 70 to 110 on its 8
cores, where a run spent over 40 minutes compiling alone. A run on the
current tree had passed 81 of the 242 tests, none failing, after 80
minutes. The time of a full run on 8 free cores is therefore not known,
and coverage stays out of ``make ci``. The unit builds keep inlined tasks, because
``cfg.sleep_race_device`` crashed in Verilator's runtime (an invalid free of
a task's coroutine frame) when its testbench was built with tasks as
functions.

Failing tests
=============

No listed test is known to fail in the simulator (``make test``). Every
crossbar unit test, ``xbar.stray`` and ``xbar.stray_turns`` included,
passes under Verilator since the stray drain rotation moves on drain takes
only. The last full coverage run on the current tree did not finish (see
"Coverage" above), so the top-level tests under Verilator were run only
test by test, on the changes that touched them.

The lane egress credit pipeline, ``ded_last`` and the scheduler's select
slice were checked only in part, for lack of machine time:

* In the simulator, every lane egress and crossbar unit test and every test
  of both builds (35 host, 59 device) passed.
* Under Verilator the 19 lane egress unit tests passed and 27 of the 28
  crossbar unit tests passed. ``xbar.stray`` failed under Verilator after
  these changes (131 of 132 streamed strays counted as discarded when it
  checks), and passes under both since the stray drain rotation was
  mended. The host and device testbenches
  were not built under Verilator for this change. Both builds had compiled
  fewer than a tenth of their files after 25 minutes on the loaded machine
  and were stopped, so no top-level test has run under Verilator since.
* The bounded ``shared`` and ``balance`` jobs of the lane egress credit
  proof ran past their 600 s limit with the ``abc bmc3`` engine after the
  credit pipeline was added. With ``smtbmc bitwuzla`` a first run of
  ``shared`` failed at step 13 on an input pair the router cannot produce
  (see the SYNC and handover entry below), and with that pair assumed away
  both pass at their full depths in about 4.5 and 3 minutes. The SVA form
  of the credit checker passed in ``lane_tx_all``, ``lane_tx_sync_order``
  and ``lane_tx_stale_refund``.

Weaknesses found by review and probes
=====================================

* A packet that starts on a downstream port in the cycle of upstream loss
  is finished as a poisoned zero beat. The disconnect tests accept it
  because it is poisoned. It arises in the lane egress, which completes
  with a poisoned zero beat any packet whose first beat it presented in the
  clear cycle. Avoiding it would mean withdrawing that beat in the same
  cycle, which puts the clear on the transmit valid, an output that leaves
  from a register. The lane ingress and USB3 adapter play no part in it.
* After a path takes over a free crossbar flow while strays of its own
  queue still wait, its egress picks that flow again after each ask that
  is turned into a stray discard. Other flows of the same Priority on that
  egress then wait until those strays are gone, which takes at least one
  decision of the egress per stray.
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
* If a SYNC record and the handover of a cut packet of the same HopID were
  applied to the lane egress credit state at the same clock edge, the
  shared count would end one credit low (a shared credit lost, never an
  over-commit), because the shared count's copy of the SYNC does not see
  the handover. The router cannot produce that pair, since a cut packet is
  handed over only in the first Recovery cycle and the SYNC of its HopID
  comes after resynchronization starts, and the credit proof assumes it.
* A plug or unplug holds Sleep entry off for two cycles even with DHP set,
  so a downstream port whose ``link_up`` changes at least every other cycle
  keeps the router out of Sleep for as long as it does so.
* The host interface adapter applies a path change only to descriptors
  read after it, and completes a descriptor whose packet a router clear
  dropped with OK status (the host build never raises a clear).

Review findings
===============

These were found by reading the tree before release and are not fixed yet,
either because the fix changes a measured figure or a test outcome, or
because the file is still being changed.

* ``dv/top/hu_tb_env.svh`` line 446 and ``dv/dev/hu_dev_env.svh`` line 775:
  a test passes when ``checks > 0``, but the reference model self-check adds
  two checks and ``end_checks`` one more before that point, so the guard can
  never fail. A test that checks nothing of its own would still pass. The
  guard should count only the checks made after ``run_test`` starts.
* ``dv/mutants/table.tsv`` row M43: the old text has moved from line 622 to
  line 623 of ``rtl/ctl/hu_ctl.sv``. The mutant run still finds it by its
  text, and the row is left until that file settles.
* ``rtl/buf/hu_buf_rd.sv`` line 230: ``make elab`` warns four times that the
  beat select of ``head_data`` and ``head_meta.beat_zero`` can pass the end
  of the word in the protocol and control stores, whose words are one beat
  wide. ``out_beat`` never leaves 0 there, so the read is always in range,
  but the warning stays in every elaboration log.
* ``Makefile`` line 93: ``make format`` formats every tracked ``.sv``
  file, but 14 testbench files are not in Verible's form (the top and
  device testbenches, the reference model, and the configuration, host
  interface and crossbar unit testbenches), so running it would rewrite
  them. Every RTL file is in Verible's form.

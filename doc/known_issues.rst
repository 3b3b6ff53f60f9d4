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
  timing of the unplaced netlists that ``make synth`` writes with the port
  load and driver of the constraints. The host build misses by 145.4 ps,
  from a lane buffer's free list (``u_free.popped``) into a crossbar
  scheduler's select stage (``s_slice``), and the device build by
  181.4 ps, in the lane ingress's credit unit from the release state
  (``due_q``) to ``due_any_q`` (see "Timing"). Every unit's own layout
  meets the clock (``make pnr``, ``pnr/README.rst``, "Layouts of this
  tree").
* Equivalence. ``make equiv`` was not run on this tree's layouts. The
  proofs that exist are of earlier layouts of the same unit RTL and were
  not run again on the layouts of ``make pnr``. They prove every crossbar
  ingress and scheduler, both lane egresses, the five lane ingresses, the
  link units, counter merges, path tables and the device configuration
  unit equal to their RTL. The lane and protocol buffers, the control
  units, the host interface and the PCIe and USB3 adapters gave no answer
  in 20 to 30 minutes (exit 2), and the control buffers and the host configuration unit have no proof.
  The crossbar's own logic has none, since it is laid out by parts.
* Mutants. Five rows are waived where the target allows two. M145 (the
  crossbar's drain pick) is described with the host interface's late
  packet under "Weaknesses found by review and probes". M92 (which
  waiting ingress takes a free egress) changes an order the specification
  does not give, and M17 (the unused upper half of a buffer word) is
  equivalent by a reading of the reader, without a proof. Both were
  counted as killed before only because a random-start test failed for
  another reason, which the mutant run no longer does.
  Since the buffer changes of this tree, ``buf.lane_random`` alone no
  longer kills M52 (the free list's read pointer stepping back), and
  ``buf.lane_random_b`` does, so the row now runs the whole buffer suite. Why the first
  test no longer sees it was not traced. M24 follows ``remote_term`` into
  its own flip-flop.
* Coverage in CI. ``make coverage`` is not part of ``make ci``. Its
  second timed run took 51.4 minutes beside a run of ``make ci`` that took
  82.5 minutes, so the two together are over the 100 minutes CI is given.
  Every unit is above 90% of lines and branches in that run (see
  "Coverage").
* PCIe throughput through a USB4 port. On the paced cable of the
  two-router testbench each direction moves 16.8 bytes per cycle beside a
  10 Gb/s USB3 tunnel, which is what that cable model carries, and 3.0
  beside a USB3 tunnel loaded as heavily as its port takes, against 17.8.
  With no USB3, or with the cable unpaced, the target is met (see "PCIe
  tunneling").

Timing
======

The figures of ``make synth`` for this tree are in ``pnr/README.rst``
("Synthesis"). Its static timing of the unplaced netlists, with ideal
clocks and wires estimated by fan-out, misses the clock in both builds on
two kinds of path:

* A lane buffer's free list into the crossbar schedulers (worst in the
  host build, -169.2 ps in the device build). ``u_free.popped`` reaches
  the schedulers' select stage (``s_slice``) through an inverter with 31
  loads and a buffer with 218, a fan-out whose buffering synthesis leaves
  to the layout. The path crosses from the buffer into the crossbar, so
  the layouts time it in two halves under the boundary rule.
* The lane ingress's credit unit, from the release state (``due_q``) to
  ``due_any_q`` (worst in the device build, -138.2 ps in the host build)
  and, in the device build's ports 1 and 2, from the ADD pick
  (``b_taken_q``) to ``b_onehot_q`` (-176.0 ps).

Synthesis's estimate of the layout, which sizes and buffers, meets the
clock with 4 ps to spare in the host build and misses it by 35 ps in the
device build, on the lane ingress's ``due_q`` to ``due_any_q``. Its report
of the paths between units has the path tables' change event into the
crossbar (``ev.new_entry`` to ``pathev``) 9.2 ps short in both builds, and
the USB3 adapters' ``remote_term`` into the configuration unit 5.2 ps
(host) and 6.9 ps (device) short. Each is a register and one buffer, with
no logic between the two units. The path table's event already leaves a
register of its own, and a further register would present the event a
cycle later than "Path tables" in the specification allows, so that path
stays as it is.

Layout
======

``make pnr`` lays out each unit module of a build at full size under the
boundary rule, and ``pnr/README.rst`` ("Layouts of this tree") has every
layout's figures. These weaknesses of the flow remain:

* Hold on unit inputs. The boundary rule lets a unit input change 10 ps
  after the clock edge at the unit's clock port, while the unit's own
  clock tree brings the clock to its registers about 200 ps later. Hold
  repair therefore pads every path from an input to a register by some
  200 ps. Where a unit has many such inputs, as the crossbar's own logic
  has, the flow's repair runs out of buffers, so a second repair after the
  clock tree (``pnr/hold_repair.tcl``) may add up to as many hold buffers
  as the unit has cells. On a long input path the padding costs setup
  time. An earliest input delay that counts the sending unit's own clock
  tree would remove most of this padding, but it changes the SDC for
  every layout and the constraints do not have it.
* Register file macros. Where the flow's macro placer sets the
  ``fakeregfile_128x64`` macros, whose pins all lie on one edge, the
  detailed router leaves violations at those pins. The path tables, USB3
  adapters and lane buffers therefore have these macros placed by
  ``pnr/macro_place.tcl`` (``pnr/README.rst``, "Register file macros").
* Cells outside the units. The few cells of the router's top level that
  lie between the units (48 in the host build, 51 in the device build:
  output gates held in reset, the stores' idle AND and its register, the
  device build's upstream loss register and its OR, and a few gates in
  front of configuration unit inputs) belong to no unit and are not laid
  out. Their delay is taken from the boundary rule's wire allowance or the
  router's port budget.
* Crossbar by parts. The crossbar is laid out as its ingresses, its
  schedulers and its own logic, each under the boundary rule. The own
  logic is cut out of ``hu_xbar`` for its layout, so no RTL module
  describes it and ``make equiv`` has no proof of it.
* Proofs. A unit's proof is guided by the stages of the unit synthesized
  alone, which differ from its part of the build's netlist wherever
  synthesis built it otherwise in the build. The proofs of several units
  (the buffers, control units, host interface and PCIe and USB3 adapters)
  give no answer in 20 to 30 minutes, although the reset is named. Where
  the checker says why, it found no relation between the registers of the
  two sides. The host control buffer's netlist synthesized alone proved in
  14 seconds against the same RTL while its routed netlist gave no answer
  in 20 minutes, which points to the mismatch of the guiding stages rather
  than to the reset. None of the units without an answer is a pass.

Coverage
========

``make coverage`` runs every test of ``dv/cov/selection`` (today every
listed test) under Verilator's coverage build and fails on a failing test,
a unit under 90% of lines or branches, or a cover point not hit, unless the
miss is listed in ``dv/cov/misses`` with its reason. It is not part of
``make ci``. That is a missed target after two attempts at a timed run.

The second attempt ran ``make coverage COV_JOBS=3`` on a clean clone at
``acf8811`` beside ``make ci JOBS=5`` and the simulations of other work,
at a load average of 20 to 70 on 8 cores. It ran to its end in 51.4
minutes, and ``make ci`` took 82.5 minutes beside it, so the two together
would take over the 100 minutes that CI is given. Coverage stays out until
the run is shorter (fewer builds, for example one coverage build per
top-level testbench shared by both build kinds, or a selection of the
tests that add lines). The first attempt did not run to its end.

The last whole run is ``make coverage-all COV_JOBS=3`` at ``c383998``
(this tree but for documents), beside a run of ``.ci/run``, in 60 minutes.
Of the 571 tests listed, 569 passed under Verilator, and
``sys.pcie_rate`` and ``sys.pcie_rate_usb3_10g`` failed as they do in the
simulator. The 569 passing tests gave:

==========  =======  ========
Unit        Lines    Branches
==========  =======  ========
buf         99.7%    99.1%
cfg         97.7%    97.4%
common      100.0%   100.0%
ctl         98.7%    98.9%
hia         98.5%    96.0%
lane_rx     98.0%    96.8%
lane_tx     98.3%    95.6%
link        100.0%   100.0%
path_tab    95.1%    96.7%
pcie        99.7%    100.0%
top         100.0%   100.0%
usb3        99.4%    100.0%
xbar        99.7%    98.6%
total       98.8%    98.1%
==========  =======  ========

All 461 cover points were hit. There is no cover point yet for a port
packet cut by link down or PERST#.

The PCIe cover module reads the receive side's decode register, open TLP
state and spill flag by name, so a rename inside ``hu_pcie_rx`` must be
followed in ``dv/cov/hu_cov_bind.sv``.

Failing tests
=============

Every failing test is listed under a ``# known:`` line of its
``tests.txt`` and described in "Review findings" or "PCIe tunneling".
``xbar.random_rinit``, ``xbar.stale_request`` and ``sys.hec_faults``,
listed before, pass since the crossbar testbench and ingress fixes and the
USB3 reassembly fixes.
``sys.pcie_rate`` and ``sys.pcie_rate_usb3_10g`` fail and are listed as
known (see "PCIe tunneling").

``sys.unplug`` once failed under Verilator. Its stimulus differs between the two
simulators, and under Verilator the cable was pulled while the device's
USB3 adapter was handing its link an item, which the router ends with a
zero beat (Upstream loss). The two-router scoreboard took that item for a
corrupted one. It now accepts exactly that form, once per pull, and
``sys.unplug_usb3_out`` pulls the cable in that window on purpose. The
two-router suite passes under both simulators after the change, apart
from the two known failures.

Under Verilator the whole suite ran at ``c383998`` (see "Coverage"), and
every listed test passed but the two known failures.

The traffic mixes of the top-level ``head_*`` tests (PCIe, USB3 and
control traffic sharing a lane egress) did not make ``a_head_kept`` fire
on the checker before its repair, so only ``buf.proto_cell_reuse`` shows
that case.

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
  spare at the 2222 ps clock, with the worst path through that gate. Both
  its layout and the proof of an earlier layout are of this RTL.
* When a path is set up again with a higher allocation while the reader
  still holds packets of the old path in shared cells, the partner counts
  those cells as dedicated from the SET on, but the receiver keeps them in
  its shared count until the reader frees them. In that time the pool has
  as many cells fewer than the partner expects, and a shared packet of
  another path can be dropped as Overflow if the pool is full. The window
  is the reader's drain time, and no test fills the pool in it.
* A lane receiver releases the cells of a cut allocation that the partner
  leaves unused only after two to three epochs of 2,048 working cycles
  (Credits, "Release of a replaced allocation"). That relies on the
  logical layer delivering a record and every packet sent before it within
  2,000 cycles. A logical layer or partner that holds a packet debited on
  the old allocation for longer, for example behind a ``tx_ready`` held low
  that long on a working link, can find its cell given to another path,
  and that packet can then be dropped as Overflow. Nothing in the router
  can see such a delay, and no test builds it.
* A packet that the partner sent on a removed path before it received
  SET(h, 0), and that arrives only after h is set up again, is classified
  against the new allocation, as "Path setup and removal" says. With a
  smaller new allocation and a full pool it is dropped as Overflow,
  although its credit was valid for the removed path. The credit model
  finds this case and allows exactly it (see the model notes); no
  simulation test builds it.
* Four device tests (``dev.disconnect``, ``dev.disconnect_s5``,
  ``dev.stray_load_q2`` and ``dev.loss_target``) set up 96 cells on one
  Lane 0 adapter, more than the 92 that the CM may give it. Their last
  path gets only what room is left. They pass, but they do not check how
  long that path waited.
* The device testbench's SYNC check (``check_sync``) expects every SYNC to
  carry the entry's Path Credits Allocated. A SYNC carries the lower of the
  target and the grant (Credits, "Link up and Link Recovery"), so a resync
  while a raise still waits for room would be flagged although the router
  is right. ``dev.cut_release_recovery`` resynchronizes with a raise
  waiting, so it turns the check off for that resync and checks those
  SYNCs itself.
* ``make model``'s Recovery configuration took 198 s of the 300 s that
  ``model/check.sh`` gives one configuration, at a low machine load with
  two threads, and one earlier run at a load of 15 to 38 ran out of time.
  On a busy machine it can fail that way.
* ``make model`` does not run allocation changes together with Link
  Recovery. One run of the credit model with both, by hand, failed with an
  overflow drop on a dedicated credit when the logical layer dropped a SET
  at Recovery and delivered the ADD behind it. The specification now
  forbids that ("Link up and Link Recovery": once a record is dropped, none
  presented after it is delivered), and with losses taken only as a tail
  the same run passed (11,357,305 states in 413 s). It is not in the
  Makefile because it takes longer than one configuration is given, and
  no testbench's logical layer drops a record ahead of a delivered one.
* The buffer queue proof is full at 2 cells and 2 queues only. At 4 cells
  it did not converge in ten minutes.
* If a SYNC record and the handover of a cut packet of the same HopID were
  applied to the lane egress credit state at the same clock edge, the
  shared count would end one credit low. The router cannot produce that
  pair, and the credit proof assumes it.
* A plug or unplug holds Sleep entry off for two cycles even with DHP set.
* The host interface adapter applies a path change only to descriptors
  read after it, and completes a descriptor whose packet a router clear
  dropped with OK status (the host build never raises a clear). When a
  rewrite moves a path to another Output Adapter or Output HopID, a
  packet of a descriptor read before it that reaches the buffer more than
  two cycles after the event is admitted to the new path's queue with the
  old pair, and the crossbar discards it as a stray at the old egress
  (LinkDiscard) instead of NoPath at adapter 5. The specification asks
  the CM to let the ring drain first. The crossbar keeps one egress per
  stray queue, that of the newest stray, so if a stray of the new path
  reaches the same queue before that late packet is drained, the late
  packet's discard and its LinkDiscard count go to the new path's egress
  instead of the old one. Mutant M145 (the drain's pick reading the table
  a cycle early) names the old egress in that case and survives for this
  reason. Keeping the egress of every stray would mend it.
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
    after the removal of its queue.
  * Fixed: a dequeue request that a scheduler made for a path before the
    path moved to another Output Adapter or Output HopID could wait at the
    ingress until the moved path had queued a packet, and then take that
    packet to the old egress with the new Output HopID, with its credit
    debited on the old HopID (``xbar.stale_request``). Without any wait,
    the old request could take a packet that was looked up on the old entry
    just before the event and admitted just after the flush, whose stray
    count then discarded a packet of the moved path (``xbar.stale_late``,
    which failed at lags of 0 and 1 cycles between the old flow's last
    enqueue event and the move). The ingress now marks the asks of a
    removed queue that it holds, or grants in the cycle the buffer detaches
    the queue or the next, withdraws them from the dequeue port and answers
    them as refused, so the egress refunds them. The specification says so
    under "Crossbar and egress".

  The rest of the read found nothing to fix: the room and credit
  bookkeeping of the schedulers (reservation, trimming, refunds, the
  kill of a spent flow), the weighted round robin and its give-back, the
  stray drain's rotation and gaps, the buffer's classification, shared
  count and allocation copy, the free list, the walker and the reader's
  cut-through rules.
* ``xbar.random_rinit`` failed from some random start states because of a
  race in the crossbar testbench, not a register left unreset. The model
  moved the credit counts, hold and discard with blocking writes at the
  rising clock edge, and the scheduler read them at that edge. With the
  crossbar in two states, as the random start runs it, the simulator ran
  the model first, so the scheduler took a credit return a cycle early and
  its checker's ``a_spent_not_repicked`` fired. Seed 32 failed the same
  way with every register of the crossbar started at zero. The testbench
  now drives these signals from copies made at the falling edge, and the
  test passes from the random start states of seeds 31 to 40.
* The mutant run passed ``random_init=MODULE`` on to the simulator as a
  file to read, so a test with a random start state could not run. A
  mutant run against the whole buffer suite (the seven ``buf.*`` rows), or
  against the whole crossbar suite once ``xbar.random_rinit`` was no longer
  known, could therefore be counted as killed by that test alone. The
  mutant run now starts such a test from its random state, as ``make
  test`` does. ``make mutants`` was not run in full after this change, so
  the ``buf.*`` and ``xbar.*`` rows were not run again.
* What was run for the crossbar fixes: the crossbar unit suite (40 of 40
  pass) in the simulator and under Verilator's coverage build (99.7% of
  lines and 98.5% of branches of the crossbar, every cover point hit),
  ``xbar.random_rinit`` from the random start states of seeds 31 to 40,
  both ingress proofs (``hu_xbar_ingress:grant`` and ``:progress``), the
  progress proof once more with the queue bound at 5 cycles (it fails, so
  the bound of 6 is still tight), the two crossbar runs with the proof
  checkers bound (``xbar.random_1``, ``xbar.contention``), the new mutant
  rows M109 to M111 alone (all killed), ``make lint``, ``make elab``, and
  in the simulator ``top.latency`` and ``dev.latency`` (13 cycles),
  ``top.throughput_69`` (22.97 bytes per cycle, as before the change),
  ``top.path_race_remove``, ``dev.path_race_remove``,
  ``dev.shared_output``, ``dev.shared_output_owner``,
  ``dev.takeover_weight`` and ``dev.unplug_sme`` (all pass). No other
  top-level or device test was run, and none of them under Verilator.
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
  listed as known in its ``tests.txt``. All of them are now fixed.
  ``xbar.stale_drain`` (a stray take that waited at the ingress across a
  move of its path discarded the first packet of the moved path) passes
  since the ingress refuses asks decided before their queue's removal.
  ``xbar.weights_lost`` (a Weight 4 flow whose asks lost at a contended
  ingress measured 3.47:1 against Weight 1) passes since each scheduler
  keeps a count per flow of the Weight turns that lost or refused requests
  gave back, which the flow's next decisions use whatever was decided in
  between. The specification now says so under "Crossbar and egress".
  The three PCIe faults are fixed and their tests pass. A TLP of 253 to 256
  bytes that ended badly in the beat holding its byte 251 sent its 3h and a
  7h (``pcie.pcie_nullify_seg0_beat``). A DLLP 3h of the wrong Length while
  a TLP was open counted twice in the model, and the specification now
  says it counts once (``pcie.pcie_dllp_short_open``). An adapter read not
  empty after upstream loss in the middle of a port TLP
  (``pcie.pcie_clear_port_mid`` and ``pcie.pcie_clear_port_mid_up``). A port that stopped
  in the middle of a TLP for link down or PERST# outside a loss left the
  packet open in the segmenter, which held ``sleep_idle`` low until the
  port's next packet. The specification now ends such a packet at once as
  nullified, and the segmenter does
  (``pcie.pcie_port_stop``, ``pcie.pcie_port_stop_up`` and
  ``pcie.pcie_port_stop_dn9``).

  ``buf.lane_setup_held`` passes since classification takes a raised
  allocation at once. When a path's allocation was raised while the reader
  still held a granted packet of it, the SET could go out as soon as the
  walker was done, but classification kept the old allocation until the
  last old cell was freed, so packets that the partner sent within the new
  allocation were dropped as Overflow. The buffer now classifies against
  the larger of the written allocation and the one its shared count is
  kept against, and the specification says when the second one follows
  (Receiver, in the Credits section). ``buf.lane_setup_shared`` covers the
  same change with the reader's packets above the old allocation in the
  pool. The buffer checker asserts that no packet within the written
  allocation is dropped for room while cells beyond the HopID 0 reserve
  are free, and that assertion fails on the design before the change.
  What was run for this change: the 23 buffer unit tests in the simulator
  and under Verilator (all pass), and in both ``top.path_writes``, the four
  ``top.path_race`` and four ``dev.path_race`` tests, ``top.latency`` and
  ``dev.latency`` (13 cycles), ``top.throughput``, ``top.throughput_64``,
  ``top.throughput_69`` (22.98 bytes per cycle), ``dev.throughput``,
  ``dev.throughput_64``, ``top.shared_revalid``, ``dev.revalid``,
  ``dev.revalid_shrink``, ``dev.valid_clear_live`` and ``dev.pca_lower``
  (all pass). The other ``top.throughput`` tests passed in the simulator
  only. The proofs ``hu_buf_free:cells4`` and ``hu_buf_queue:cells2``
  pass, as do ``buf.lane_path_removal``, ``buf.proto_clear_reset`` and
  ``buf.lane_setup_shared`` with the proof checkers bound, all four credit
  model configurations, ``make lint`` and ``make elab``. Synthesis was not
  run for this change alone, and the compare that now comes before the
  allocation test on the early side of classification is timed only in
  the builds' synthesis and layouts. No other test was run.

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

* The 17.8 bytes per cycle target is met by the adapter alone
  (``pcie.pcie_throughput``: 30.2 bytes per cycle transmit and 27.3
  receive) and through a USB4 port with no USB3 traffic, but not beside a
  USB3 tunnel on the paced cable of the two-router testbench. See "PCIe
  rate through a USB4 port" below. The PCIe stores are 16 cells, and the
  PCIe egress output buffers 24 beats.
* The receive proof (``formal/hu_pcie_rx.sby``) is bounded, and no
  unbounded proof of it was reached. From the head merge on, the ``join``
  jobs cover every packet that reaches the port within 24 cycles, which
  takes in TLPs of two and three segments and a lost middle segment, but
  they check the bytes themselves only within 16 cycles, so the bytes of a
  TLP of three segments are not covered by a proof. The whole unit,
  including the output buffer, is proved only for 14 cycles, where no TLP
  of two segments reaches the port. The join jobs assume the rules of the
  stream out of the head merge, which the whole-unit job proves for those
  14 cycles only. The bound checker carries the property without a bound
  in the 51 PCIe unit tests when they are run with the checkers, and in
  six of them in ``make formal``. PDR on the join cut without the data was
  undecided after 15 minutes.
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
* Elaboration warns of reads past the end of 10-entry arrays in ``hu_buf``,
  ``hu_buf_queue`` and ``hu_ctl_dec``, whose index can only name a real
  adapter. These were not changed.
* No PCIe adapter is proved equal to its RTL. Both builds are synthesized
  and laid out with the PCIe adapters and the seven-port crossbar
  (``pnr/README.rst``), and the proofs of the adapters' earlier layouts
  gave no answer (see "Missed targets").
* The two-router testbench sets the PCIe ports' LTSSM and link up pins from
  the test, with no LTSSM model, so training is checked only as TS1 and TS2
  sets arriving end to end in order. Credit records on the cable are never
  faulted.

PCIe rate through a USB4 port
-----------------------------

``sys.pcie_rate`` runs host ``pe0`` to device ``pe0`` and back at once
through the cable of the two-router testbench, which is paced at 80 Gb/s
with its headers and padding. Each port sends 278-byte TLPs (sequence
number, four-DW header, 256 payload bytes and LCRC) with a 6-byte Ack
DLLP (four bytes and its CRC) after every four, and its queue is kept two
packets deep. Beside it the USB3 tunnel carries 1,044-byte data packets
both ways. We count the bytes of packets delivered whole at each receiving
port over 20,000 cycles after 3,000 cycles of warm-up. Every packet is
checked end to end and arrives, no PCIe adapter counts a drop and the USB3
segments balance. The feeder gives each USB3 data packet a DPH with its
Data Length, since the reassembly discarded the earlier random ones as
Framing. The two tests with USB3 on a paced cable fail and are listed as
known. The other two pass.

==================================  ==========================  ========  =========  =======  =========  =======
Test                                USB3 load each way          Cable     PCIe down  PCIe up  USB3 down  USB3 up
==================================  ==========================  ========  =========  =======  =========  =======
``sys.pcie_rate``                   as fast as ``u0`` takes it  paced     3.00       2.98     17.58      17.58
``sys.pcie_rate_usb3_10g``          one packet per 376 cycles   paced     16.84      16.87    2.77       2.77
``sys.pcie_rate_no_usb3``           none                        paced     19.45      19.45    0          0
``sys.pcie_rate_usb3_10g_unpaced``  one packet per 376 cycles   unpaced   20.35      20.42    2.77       2.77
==================================  ==========================  ========  =========  =======  =========  =======

Figures are bytes per cycle. Three separate limits show.

* Priority. The router gives USB3 paths Priority 4 and PCIe paths
  Priority 2, so a USB3 tunnel that is loaded as heavily as its port
  allows takes most of the cable (17.6 of the 21.1 bytes per cycle that
  the cable carries with headers and padding), and PCIe gets the rest.
  With this priority no router can meet the figure under that load. The
  specification should say what "a loaded USB3 tunnel" means here, for
  example the 10 Gb/s of a USB3 Gen 2 link as in
  ``sys.pcie_rate_usb3_10g``.
* The cable model. It paces every packet to a whole number of cycles at
  22.2 bytes per cycle, so a 3h of 260 bytes on the cable takes 12 cycles,
  a 4h of 36 bytes takes 2 and an Ack of 16 bytes takes 1. A group of four
  TLPs and an Ack then needs at least 57 cycles for its 1,118 bytes, which
  caps PCIe alone at 19.6 bytes per cycle, and the model's random gaps take
  a little more (the 19.45 of ``sys.pcie_rate_no_usb3``). Beside USB3 at
  10 Gb/s the cable carries about 20.9 bytes per cycle each way and PCIe
  gets 16.84 and 16.87. The cells of the PCIe path then wait on the cable,
  not in either router. Even a cable paced exactly at 22.2 bytes per cycle
  would carry 17.8 bytes per cycle of PCIe (19.1 with headers and padding)
  beside 10 Gb/s of USB3 (2.85) with about 1% to spare, which is less than
  the model's gaps take. So ``sys.pcie_rate_usb3_10g`` stays known, and
  the target needs a cable model and a definition of the USB3 load that fit
  together.
* Egress room at the receiving PCIe adapter, now fixed. Until the PCIe
  egress output buffer grew from 16 to 24 beats, each direction moved only
  15.0 bytes per cycle even with no USB3. The earlier reading put the loss
  in the sending router, because its lane egress offered no beat in 43% of
  the cycles while the credit count at the pins showed credit left. Probes
  inside both routers showed that the sending lane egress's own credit for
  the PCIe HopID stood at 0 to 2 cells (the scheduler debits a packet
  before it reaches the pins) and that the receiving lane adapter held 9 to
  12 of the path's 16 cells. Those cells waited for the receiving PCIe
  adapter. The crossbar reserves 8 beats of egress room per request and
  returns the unused part only with the buffer's answer, and the adapter
  keeps each tunneled packet in its output buffer until the last beat is
  in. With 16 beats at most two packets were under way toward the port,
  and the scheduler's room was often zero. The adapter's unit
  testbench did not see this, because its crossbar model counts room by the
  beat. With the cable unpaced the two routers now carry 20.35 and 20.42
  bytes per cycle beside USB3 at 10 Gb/s, and 21.28 and 21.34 with no USB3
  (``sys.pcie_rate`` run by hand with ``+usb3_gbps=-1 +cable_full=1``), so
  the routers are no longer what limits the paced runs. A 32-beat buffer
  gave 25.4 by hand with the cable's pacing and random gaps both off, but
  24 beats are enough for the target and cost less area.

The budget of one tunneled packet through the sending router is below, for
the 3h of the first TLP of ``sys.pcie_rate_no_usb3`` on an idle host router
(cycle 0 is the port's start beat taken by ``in_valid`` and ``in_ready``).

=====  ===============================================================
Cycle  Step
=====  ===============================================================
0      start beat taken into the adapter's port queue
2      framing register holds it, and the rotator takes it
3      first beat of the 3h in the segmenter's output register
10     eighth and last beat of the 3h in that register
11     the segment complete in staging, and the sender picks it
12     first beat offered to the protocol store
13     the store admits the 3h to a cell
19     last beat offered to the store
21     the store marks the packet complete
22     enqueue event at the lane egress scheduler
23     scheduler commits (the idle path skips the select)
24     request to the crossbar ingress
25     dequeue request taken by the store
27     the store's grant
28     first beat out of the store
29     first beat at the lane egress
31     first beat at the lane pins
=====  ===============================================================

Under load the segmenter stages the next segment, and the store takes its
beats, while the crossbar reads the one before, so these cycles overlap and
back-to-back segments leave the adapter with no idle cycle between them.
The store's read side still leaves an occasional idle beat, where a read
loses its bank to the write of the next segment and between two packets
of the path. Those were not changed, since the routers already carry more
than the cable.

With the 24-beat buffer the four rate tests were also run under Verilator
(``dv/cov/run_cov.py --only sys.pcie_rate``). ``sys.pcie_rate_no_usb3``
(19.47 each way) and ``sys.pcie_rate_usb3_10g_unpaced`` (20.35 and 20.40)
pass, and the two known tests fail as in the simulator (3.00 and 3.00, and
16.84 and 16.88). The PCIe unit suite (63 tests) and the crossbar suite
(41, with ``xbar.weights_lost`` known) pass under Verilator too. In the
simulator the host (74 tests), device (111), two-router (14), PCIe (63),
crossbar (42) and buffer (22) suites were run with the 24-beat buffer, and
every test passes but the known ones.

The lane targets were not checked in these runs, because the cable is
paced below the 22.2 bytes per cycle of payload that they need. Device
adapter 9 was not measured. The testbench joins host adapter 8 to device
adapter 8, and a path from host adapter 8 to device adapter 9 would join
two Downstream adapters, each of which drops the other's PERST packets as
Framing, so the test would need its own counter checks.

USB3 over two routers
=====================

``sys.hec_faults`` passes. The reassembly now discards a data packet whose
length at its End is not the Data Length of its DPH plus 20, which catches
the joins that this test found (a lost Middle, or the Start of one packet
with the End of the next). A join whose bytes add up to that length, as
for two packets of the same length, still reaches the USB3 link, where the
link partner rejects it by its CRC. ``usb3.usb3_splice`` sends one such
join and expects it delivered. The segmentation does not check the Data
Length of items from the link. Besides its listed seed, ``sys.hec_faults``
passed in the simulator on seeds 2 and 3, and on seed 4 with 6% two-bit
header faults and 3% loss (``+flip2=6 +drop=3``), which are not in the
suite.

The second fault of that test, a new item started on ``u0_out`` inside an
open one, came from a Start that arrived while the DPH of a split data
packet waited alone in the holding register. The writer then marked the
Start's second beat as the first of an item as well. It is fixed, with
``usb3.usb3_held_start`` and the random loss tests ``usb3.usb3_loss*``.

An unplug shows the same splice. With the random streams shifted by two
extra testbench processes, ``sys.unplug`` (seed 1) delivered a 480-byte
data packet at the device's USB3 adapter after the cable was pulled 25 DWs
short of a packet's end, where a 475-byte packet with the same DPH had
been sent. The listed test keeps its original streams and passes.

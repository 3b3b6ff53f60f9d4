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
  load and driver of the constraints, at ``182b1ff`` (the RTL of this
  tree): -160.9 ps (host, a lane buffer's free list ``u_free.popped`` into
  a crossbar scheduler's ``s_slice``, a fan-out left to the layout) and
  -181.4 ps (device, the lane ingress's release state ``due_q`` to
  ``due_any_q``). Synthesis's estimate of the layout meets the clock by
  6 ps in the host build and misses it by 26 ps in the device build, on
  that lane ingress path. Its report of the paths between units still has
  the path tables' change event into the crossbar (``ev.new_entry`` to
  ``pathev``) 9.2 ps short in both builds, a path between two units whose
  layouts both pass. Every unit's own layout meets the clock but the
  crossbar's own logic (below), and the five lane ingresses meet it with
  51.9 ps or more at the slow corner.
* Layout. Every unit of both builds is laid out under the constraints with
  the port load and driver, at netlists whose unit RTL is that of this tree
  (``pnr/README.rst``, "Layouts of this tree"; ``make pnr``). All route
  clean with no DRC violation and meet hold at both corners, and all but
  the crossbar's own logic meet setup at both corners. The crossbar's own
  logic misses setup by 210.6 ps (host) and 209.4 ps (device) WC on its
  stray drain (``drain_queue`` to an output port), the path that earlier
  layouts missed by 223.4 and 221.1 ps. About 280 ps of it is the unit's own
  clock tree, which the boundary rule does not credit, and the fix would
  register the drain's outputs. This is a missed target after two
  attempts.
* Equivalence. ``make equiv`` proves every crossbar ingress and scheduler,
  both lane egresses and the five lane ingresses of this tree's layouts
  equal to their RTL, with the link units, counter merges, path tables
  and the device configuration unit from ``90a10d4``. The protocol
  buffers and the control units gave no answer in 20 minutes each, and
  the lane buffers, the host interface and the three PCIe adapters none
  in 20 and again in 30 minutes (exit 2, no relation found between the
  registers), as the three USB3 adapters gave none in 20 minutes at
  ``90a10d4``. The
  control buffers' proofs were still running when this tree was recorded,
  and the host configuration unit has none. The crossbar's own logic has
  no proof, since it is laid out by parts.
* Mutants. Four rows are waived where the target allows two. M92 (which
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

The last run of ``make synth`` is of this tree's RTL, at ``182b1ff``,
with the port load and driver:

======  =========  =========  ==========  ====================  =====================
Build   Cells      Registers  Area (um2)  Worst slack unplaced  Layout estimate
======  =========  =========  ==========  ====================  =====================
host    1,437,975  259,438    240,416     -160.9 ps             met by 6 ps
device  1,557,021  280,571    262,654     -181.4 ps             missed by 26 ps
======  =========  =========  ==========  ====================  =====================

The host build's worst path runs from a lane buffer's free list
(``u_free.popped``) into a crossbar scheduler (``s_slice``), and the device
build's lies in the lane ingress's credit unit (``due_q`` to
``due_any_q``). The estimate's worst path between units is still the path
tables' change event into the crossbar, missed by 9.2 ps. The run at
``c05012b``, before the release of a replaced allocation, gave -75.8 ps
(host, USB3 reassembly) and -116.4 ps (device, the lane ingress's ADD
pick), 1,432,315 and 1,548,448 cells. The paragraphs below record the
runs before these.

The run at ``d3da2e7``, before the port load and driver, gave:

======  =========  =========  ==========  ====================  =====================
Build   Cells      Registers  Area (um2)  Worst slack unplaced  Layout estimate
======  =========  =========  ==========  ====================  =====================
host    1,384,261  249,473    233,090     -115.2 ps             missed by 13.1 ps
device  1,479,224  265,757    251,859     -94.5 ps              missed by 12.5 ps
======  =========  =========  ==========  ====================  =====================

In both builds the worst paths are in the USB3 reassembly, from
``u_rsm.u_merge.out_sop`` to the commit pointer (``u_rsm.commit_ptr[7]``)
of every USB3 adapter. The layout estimate misses on the configuration
unit's ``sleep_ready`` to the host interface's ``asleep`` (host) and to
the device's PCIe adapter (``u_pcie_0/sleep``), and by 9.2 ps on the path
tables' change event into the crossbar (``ev.new_entry`` to ``pathev``).
The clock is a missed target after these attempts. The reassembly's
commit pointer would be the next fix, for example a commit decision
registered a cycle ahead from the merge's registered start flag.

Five runs of ``make synth`` were made on this tree as its changes landed,
each of both builds and each taking 4 to 13 minutes. The last, at
``d3da2e7`` (the lane egress fix for a start kept through an upstream
loss), gave the same worst paths as ``9cbf16b``:

===========  ================================================  ===========  ===========  ============================================
Commit       Change                                            Host         Device       Worst path
===========  ================================================  ===========  ===========  ============================================
``de2447a``  (start)                                           -1,043.5 ps  -366.0 ps    host: enqueue event ``in_hopid`` to every
                                                                                         scheduler's flow match; device: scheduler
                                                                                         ``req_queue`` to an ingress's grant
``2fa39f1``  HopID copies per flow group, reassembly data      -349.5 ps    -369.2 ps    scheduler ``req_queue`` to an ingress's
             from registers, ``sleep_ready`` registered                                  grant (both)
``db4e37a``  request copies per ingress, one-hot ingress       -178.3 ps    -200.6 ps    protocol buffer ``u_grant_fifo.rd_ptr`` to
             grant, Weight turns, 24-beat PCIe buffer                                    ``u_rd.inflight_meta`` (both)
``9cbf16b``  grant queue with a registered head                -115.2 ps    -94.5 ps     USB3 reassembly ``out_sop`` to
                                                                                         ``commit_ptr`` (both)
===========  ================================================  ===========  ===========  ============================================

Cells grew from 1,284,531 (host) and 1,374,724 (device) at ``de2447a`` to
the figures above, mostly from the HopID and request copies, the Weight
turn counts and the larger PCIe buffers. The paragraphs below record the
earlier runs and each change as it was made. Where they say that a build
was not synthesized with a change, the runs in this table have since done
so.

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
(``u_pcie_0/sleep``, -13.7 ps). The builds were not synthesized again
after the crossbar, USB3 and PCIe changes that followed ``fd7dee5``.

Three changes aimed at these paths followed, none of which adds a cycle,
and neither build has been synthesized with them. Every lane and protocol
buffer now registers eight copies of the event's input HopID for each
scheduler except the control egress's, one for each group of 16 flows,
with a keep attribute so that synthesis does not merge them, and each
scheduler matches a group against its own copy. In the USB3 reassembly
the stored beat and the holding register take their data from registers
alone, off the writer's decisions, and the segments of a faulty data
packet join the framing count through a register, which leaves the count
on its old cycle. The configuration unit drives ``sleep_ready`` from a
register of its own that it loads with the router state. We measured them
only with unit synthesis (``make synth-unit``), whose ideal input drivers
do not show the fan-out of a HopID input:

==============  ==================  =============  ============  ======================================
Unit            Parameters          Slack before   Slack after   Worst path after
==============  ==================  =============  ============  ======================================
hu_xbar_sched   host, ``Xp=5``      81.9 ps        41.5 ps       ``res_in_egress`` to ``sl_beats``
hu_buf          host, ``Adp=8``     170.2 ps       17.9 ps       ``deq.req_queue`` to ``u_desc``
hu_buf          host, ``Adp=1``     151.1 ps       154.4 ps      ``dq_queue`` to ``u_queue``
hu_usb3         device, ``Adp=7``   133.1 ps       67.0 ps       ``u_merge.out_sop`` to ``commit_ptr``
hu_cfg          device              51.8 ps        113.6 ps      ``req.req_adp`` to ``hold_adp_q``
==============  ==================  =============  ============  ======================================

The worst paths of the scheduler, the PCIe buffer and the configuration
unit are the same before and after and do not pass the changed logic, so
their moves come from synthesis choosing other structures. In the USB3
adapter ``store_wdata_q`` and ``hold`` have left the 20 worst endpoints,
which are now the narrow pointers. The copies add 336 registers to each
lane and protocol buffer (102.8 um2 in the PCIe buffer). The scheduler
synthesized with its event inputs driven by a register showed 22 loads on
a copy and 22 on its inverter, against 41 and 135 before, and 202 ps
instead of 345 ps before the flow match. At the configuration unit's
output ``sleep_ready`` now has 542.8 ps of slack, against 389.1 ps.

In a lane buffer the copies load the HopID straight from the lane
ingress's output register, 48 more loads on a net that classification
also reads late. A trial synthesis of the lane buffer with that input
driven by a register at the unit budget of 733 ps went from 182.3 ps to
-15.7 ps on the classification. In the build the input comes straight
from a register, well before that budget, so we expect it to hold, but a
run of ``make synth`` has to show it.

A later run at ``de2447a`` gave -1,043.5 ps in the host build, on the same
flow match, and -366.0 ps in the device build. The device build's worst 40
endpoints all started at a scheduler's request register
(``g_out[2].u_sched/req_queue[0]``), whose 100 loads in the seven ingresses
took 664 ps before the first gate, and ran through the grant of
``g_in[3].u_ingress`` to its ``deq_req_valid``, ``out_stale``, ``out_ask``
and ``out_adp`` registers, past two more nets of 40 and 29 loads. Each
scheduler now registers its request once per ingress, with the target
decoded before the register, and the copies carry ``keep`` so that
synthesis does not join them again. The ingress grants one-hot against a
mask of the egresses after the last winner, and the grant no longer
reaches the enables of its dequeue request register and queue entries.
Neither build was synthesized whole after this change. Synthesis of the
device build's parts alone (``make synth-unit BUILD=device`` with
``UNIT=hu_xbar_ingress PARAMS="Build=hu_build_pkg::BuildDevice Xp=3"`` and
``UNIT=hu_xbar_sched PARAMS="Build=hu_build_pkg::BuildDevice Xp=2"``)
gives these slacks under the unit budgets:

===============================================  ===========  ===========
Path                                             ``de2447a``  This change
===============================================  ===========  ===========
Ingress, request inputs to ``deq_req_valid``     380.4 ps     585.4 ps
Ingress, request inputs to any register          314.1 ps     470.8 ps
Ingress, worst (``head_ptr`` to ``head_valid``)  277.6 ps     274.6 ps
Scheduler, request outputs                       542.1 ps     541.8 ps
Scheduler, worst                                 81.4 ps      64.6 ps
===============================================  ===========  ===========

An input of a part counts as arriving 733 ps after the edge, so the path
between the parts shows as two halves. On this tree the ingress needs
824 ps from its request inputs to ``deq_req_valid`` and the scheduler's
request reaches its port by 91 ps. The scheduler's worst path moved from
the packet count (``shared_ok`` to ``count[77]``) to the flow match of the
enqueue event (``ev_in_hopid`` to ``s_slice``), which this change does not
touch, and its layout estimate has 7 ps to spare against 25 ps before.

To see the whole path, the device build's crossbar was also synthesized
alone with its ingresses and schedulers kept as modules with their ports,
as the build keeps them, under the unit budgets. At ``de2447a`` its worst
40 endpoints were the same request paths, worst -270.1 ps
(``g_out[5].u_sched/req_queue[2]``, 101 loads, 645 ps, to
``g_in[3].u_ingress/deq_req_valid``). On this tree the worst path from a
request register has +923.6 ps (to ``g_in[3].u_ingress/out_adp``), and
each copy drives only the 14 loads of one ingress. The crossbar's worst path is
then -109.1 ps, from the enqueue event input ``enqev[5].in_hopid`` to a
scheduler's ``s_slice``, the flow match above with its input counted at
733 ps.

The layout estimate of the run at ``de2447a`` also missed by about 9 ps on
two paths between units, both from registers. The device USB3 adapter's
``remote_term`` was joined in synthesis with ``keep``, an equal register
that the adapter reads inside, so the port carried those loads too (the
adapter synthesized alone showed ``remote_term`` driven by the flip-flop
of ``keep``). It now has a flip-flop of its own, kept apart by the
``keep`` attribute, and follows its inputs in the same cycle as before.
The same unit's worst path, in the reassembly (``u_rsm.u_merge.out_sop``),
went from 133.1 ps to 63.0 ps with this one flip-flop, another sign of how
far that logic moves with small changes. The path tables' event
(``ev.new_entry`` to the crossbar's ``pathev``, both builds) leaves a
register of its own already, and a further register would present the
event a cycle later than "Path tables" in the specification allows, so
that path is unchanged. Neither miss was measured again, since neither
build was synthesized whole.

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

Neither build was synthesized with the USB3 reassembly fixes (the DPH held
alone and the Data Length check, see "USB3 over two routers"). The host's
first USB3 adapter synthesized alone under the unit budgets (``make
synth-unit BUILD=host UNIT=hu_usb3 PARAMS="Build=hu_build_pkg::BuildHost
Adp=6"``) has a worst slack of 133.1 ps, against 187.1 ps at ``fd430f0``,
both from ``u_rsm.u_merge.out_sop``. With the length compare among the
write decisions it had 66.2 ps, so the compare now only holds back the
commit and the packet is rolled back in the next cycle. The held DPH fix
alone gave 24.7 ps, to ``hold``, so these figures move a long way with
small changes of this logic.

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

A run of ``make synth`` at ``db4e37a`` gave -178.3 ps (host) and -200.6 ps
(device), and in both builds the worst 40 endpoints were in a protocol
buffer's reader. They started at the grant queue's read pointer (86 loads),
ran through the select of its entry and the reader's load and issue
decisions, and ended at ``u_rd.inflight_meta`` behind issue enables of 76
and 69 loads. The grant queue now holds its head in a register, which a pop
loads from the second entry and which follows the input while the queue is
empty, so a waiting grant reaches the reader from flip-flops. The reader's
selects between a waiting and a direct grant use ``gq_select``, an equal
copy of ``gq_valid`` kept apart by ``keep`` (the buffer checker asserts the
two equal). ``u_rd.inflight_meta`` is loaded every cycle, because it is read
only while ``inflight`` is set, so it has no enable. A grant still reaches
the reader in the cycle after the decision, and ``dev.latency`` stays at 13
cycles. We measured this only with unit synthesis of the device PCIe
buffer (``make synth-unit UNIT=hu_buf BUILD=device PARAMS="Build=1
Adp=8"``), with a further report of the paths into ``u_rd.inflight_meta``:

==========================================  =============  ============
Path                                        Before         After
==========================================  =============  ============
Worst (``deq.req_queue`` to ``u_desc``)     73.7 ps        39.5 ps
Into ``u_rd.inflight_meta``                 303.5 ps       1,168.4 ps
Worst between registers                     194.8 ps       99.3 ps
==========================================  =============  ============

Before the change the path into ``u_rd.inflight_meta`` started at
``u_grant_fifo.rd_ptr``, and after it the worst one starts at ``dq_cell``
(a direct grant). The unit's worst path is an input path, and its worst
path between registers runs from the writer's input queue to ``u_desc``.
Neither passes the changed logic, so their moves come from synthesis's
other choices. Neither build was synthesized whole with this change.

Layout
======

``make pnr`` lays out each unit of a build at full size under the boundary
rule, and ``pnr/README.rst`` ("Layouts of the builds with the PCIe
adapters" and the sections after it) has every unit's figures and the
commit they are from.

Every unit module and crossbar part of this tree's RTL but the path
tables, link units and counter merges was laid out (42 layouts, listed in
``pnr/README.rst``, "Layouts of this tree"). All route every net with no
DRC violation and meet hold at both corners, and 39 meet setup at both
corners. The crossbar's own logic misses setup in both builds (-223.4 ps
host, -221.1 ps device, WC) from a stray drain's ``drain_queue`` register,
the path described under "Timing" at ``bdb0c8a``, whose likely fix is a
lookup of each group's first stray queue beside the group choice. The
device configuration unit misses by 1.4 ps WC from its input
``req.req_adp[0]`` to ``pt_wr_valid_q[9]``, where the host's passes with
30.4 ps. ``make equiv`` was not run on these layouts, which is a missed
target. ``make gate`` passes on the netlists of ``d3da2e7``. The
paragraphs below give the earlier layouts.

At ``fd7dee5``, the first tree with the PCIe adapters, fourteen unit
modules were laid out and pass: the three PCIe adapters, both control
units, both configuration units, the host interface, the protocol buffers
and lane egresses of both builds, and the scheduler of crossbar port 2 in
each build. The path tables, link units and counter merges elaborate as at
``4f7938a`` and their layouts stand. These have no layout at the RTL of
this tree, which is the miss of the layout target that remains: the lane
buffers, lane ingresses, control stores, USB3 adapters and
the other crossbar parts (seven ingresses, six schedulers and the own
logic in each build), and the PCIe adapters, crossbar ingresses and USB3
reassembly as changed after ``fd7dee5``. Of the proofs at ``fd7dee5``, the host PCIe adapter, the device
adapter 9 and the host control unit gave no answer in 20 minutes, the
device adapter 8's was stopped, and the rest did not run, so no routed
unit of this tree is proved equal to its RTL.

The entries below give the state at ``4f7938a``, before the PCIe
adapters. The layouts of ``5e17cf6`` and ``bdb0c8a`` stood for that
tree's units other than the control unit and its store.
The units laid out at ``4f7938a`` have the second hold repair after the
clock tree:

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
* Every unit of both builds but the crossbar ingresses and the crossbar's
  own logic has a layout that stands for this tree. The layouts of
  ``a7d90d7`` and earlier in ``pnr/README.rst`` are of older RTL and do
  not. The ingress changed after its layouts, when it began to refuse the
  asks that a removal made stale. It has two more inputs from the own
  logic, 11 more registers and a request queue of its own. Synthesis of
  the host ingress of port 1 alone (``make synth-unit
  UNIT=hu_xbar_ingress PARAMS="Xp=1"``) gives 1,757 cells and a worst slack
  of 279.2 ps before placement, and its estimate of the layout meets the
  clock with 146 ps to spare. Neither the ingresses nor the own logic were
  laid out or proved equal to a netlist at this RTL, and neither build was
  synthesized with it.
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

The last whole run is ``make coverage-all COV_JOBS=3`` at ``c2f275a``
(this tree's RTL), beside layouts and proofs. Of the 568 tests listed
then, 565 passed under Verilator. ``sys.unplug`` failed on its
scoreboard (see "Failing tests"), and ``sys.pcie_rate`` and
``sys.pcie_rate_usb3_10g`` failed as they do in the simulator. The 565 passing tests gave:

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

``sys.unplug`` failed under Verilator at ``c2f275a`` and before the
release of a replaced allocation. Its stimulus differs between the two
simulators, and under Verilator the cable was pulled while the device's
USB3 adapter was handing its link an item, which the router ends with a
zero beat (Upstream loss). The two-router scoreboard took that item for a
corrupted one. It now accepts exactly that form, once per pull, and
``sys.unplug_usb3_out`` pulls the cable in that window on purpose. The
two-router suite passes under both simulators after the change, apart
from the two known failures.

Under Verilator the whole suite ran at ``c2f275a`` (see "Coverage").
After that only the bounds of the latest RELEASE in the lane ingress,
host and device testbenches changed, and the lane ingress suite,
``top.cut_wait``, ``dev.cut_wait``, ``top.cut_release_recovery``,
``dev.cut_release_recovery``, ``top.pca_reuse``, ``dev.pca_reuse``,
``top.remove_reuse`` and ``dev.remove_reuse`` were run again under both
simulators and pass.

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
  spare at the 2222 ps clock, with the worst path through that gate. Its
  layout and proof predate this change.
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
  the CM to let the ring drain first.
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
  run, so the compare that now comes before the allocation test on the
  early side of classification has no timing figure yet. No other test was
  run.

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
  not reproduced by this command. At the tree before the 24-beat PCIe
  egress buffer the same command for device adapter 8 gave 249 ps, and
  with it 274 ps, with the receive side's decode register as the worst
  end both times. The adapter grew from 47,843 cells (13,273 registers,
  7,068 square micrometres) to 55,971 cells (15,717 registers, 8,319
  square micrometres). Host adapter 8 and the layout estimate were not
  run again.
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

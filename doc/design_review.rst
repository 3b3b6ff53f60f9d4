=============
Design review
=============

The architecture was reviewed before any RTL was written, by working
concrete cases through it: operations that meet on the same state, full
queues, and errors and resets in the middle of an operation. The plan was
then fixed. A second review of the fixed plan found five more cases, and
writing the protocol models found four more. Every row below gives the
failing case, its severity, the fix that is now in the specification
(``doc/interface.rst``) and the test or run that covers it. Test names are
``<folder>.<test>`` as ``make test`` prints them. "planned" marks a test that
does not exist yet (see ``doc/test_plan.rst``).

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The reference's field table puts Length at 7:0 and HEC at 15:8 but
       says the HEC covers bits 31:8. With that order a one-bit fault in
       Length has a zero syndrome and is delivered with a wrong length, and
       some two-bit faults look correctable.
     - Data corruption
     - HEC in 7:0 and Length in 15:8, the only order in which the coverage
       statement holds. The specification gives the reason.
     - ``lane_rx.hec_single``, ``lane_rx.hec_double``, ``top.hec_100k``,
       ``dev.hec_s1`` to ``dev.hec_s4``
   * - 2
     - An egress debits a credit, then loses the ingress grant to another
       egress or finds the queue drained by its previous pick. Nothing
       refunds the credit, so the flow's credits leak and the port stops.
     - Deadlock
     - One enqueue event per packet and a packet count per flow at the
       egress. A lost or refused request refunds the credit, and only a
       granted packet counts toward Weight.
     - ``xbar.contention``, ``xbar.weights_lost``, ``top.contend``
   * - 3
     - Two ESE paths share one shared credit. The second decision reads a
       stale shared count and both packets go, so the partner drops one.
       Excluding only the last pick also turns Weight 4:1 into 1:1.
     - Data loss
     - Every decision updates counts and credits before the next decision
       reads them.
     - ``xbar.ese_shared``, ``xbar.weights``
   * - 4
     - A two-DW write to a path entry lands one DW at a time, so traffic
       sees a mixed entry. Weight and ESE changes raise no event, so the
       egress keeps stale values.
     - Misrouting
     - Both DWs of an entry commit together, a one-DW write merges with the
       latest value, and any field change of a valid entry raises a path
       change event.
     - ``path_tab.directed``, ``path_tab.random_1``, ``top.path_writes``
   * - 5
     - All HopID 0 packets share one queue in the control unit, so a
       request going down waits behind, or leaves through the upstream
       adapter with, a response going up.
     - Misrouting
     - One queue per destination adapter in the control unit's store.
     - ``top.updown``, ``ctl.route_host``, ``ctl.route_device``
   * - 6
     - The duplicate filter compares a write only with the last write.
       After the sequence number wraps, a new write with the same number
       and target is skipped.
     - Misrouting
     - Remember sequence number and CRC of the last request of any type,
       and clear the record on reset, on upstream loss and on an error.
     - ``top.dup_write``, ``ctl.dup_host``, ``ctl.dup_device``
   * - 7
     - After Link Recovery the partner's grant charges a packet that is
       still in the egress buffer a second time, so the receiver gets more
       packets than cells. Treating Recovery as link down would throw away
       every path's backlog.
     - Credit inflation
     - SYNC subtracts what is pending for the HopID. Recovery holds flows
       instead of discarding them.
     - ``lane_tx.lane_tx_sync``, ``lane_tx.lane_tx_recovery``,
       ``top.recovery``, credit model
   * - 8
     - Cut-through shows a packet before its end. A packet shorter than its
       Length leaves the reader waiting for a word that never comes.
     - Hang
     - The delivered end is recorded at the last beat and bounds every
       read. The egress completes a short packet with zeros and poisons it.
       A link drop in mid-packet takes the same path.
     - ``lane_rx.framing``, ``lane_rx.link_drop``, ``buf.lane_early_end``,
       ``top.eop``, ``top.linkdrop``
   * - 9
     - With two maximum packets of egress buffer and a reservation of a
       maximum packet per decision, 64-byte payloads reach only 61 to 70
       Gb/s.
     - Throughput target missed
     - The grant returns the packet's length and the reservation is trimmed
       to it. The lane egress buffer holds 32 beats.
     - ``xbar.b2b64``, ``top.throughput``, ``top.throughput_64``,
       ``dev.throughput``, ``dev.throughput_64``
   * - 10
     - On an upstream disconnect, packets held in a stalled downstream
       egress and a part-built USB3 data packet outlive the 300-cycle
       budget and are later sent for paths that no longer exist.
     - Disconnect target missed
     - Upstream loss empties every egress buffer and reassembly buffer in
       the same cycle. A half-sent packet is completed with zeros and
       poisoned.
     - ``dev.disconnect``, ``dev.disconnect_s5``
   * - 11
     - The plan claimed that a CM misordering a revalidation affects no
       other path. Excess packets on an ISE path can take shared cells and
       cause drops on other pool users.
     - Minor
     - The claim is narrowed: with returns by HopID no credit is lost, but
       a path whose allocation shrinks while its packets are in flight can
       cause counted overflow drops on itself and on pool users.
     - ``dev.revalid_shrink``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - A packet that is poisoned at the egress is dropped by the logical
       layer and never reaches the partner's receiver, so its credit is
       never returned. After as many poisoned packets as the path has
       credits, the tunnel hangs with both links up.
     - Hang
     - A poisoned packet never reaches the partner's receiver, and the
       sender refunds the credit it debited when the logical layer takes
       the poisoned last beat.
     - ``lane_tx.lane_tx_poison``, ``dev.poison_refund``,
       ``dev.usb3_poison``, credit model
   * - 13
     - The CM clears Valid at the receiving hop while the sender still
       sends. Packets are dropped without a cell and no grant comes back,
       so the sender loses all shared credits and every other pool user
       stalls until a chance Link Recovery.
     - Deadlock
     - The receiver returns every dropped packet by HopID at once, and the
       sender keeps a signed credit per HopID, so it puts each return back
       into the right class.
     - ``lane_rx.credit``, ``dev.drop_return``, ``dev.valid_clear_live``,
       credit model
   * - 14
     - Sender and receiver charge one packet to different classes (the
       sender to the pool, the receiver to a dedicated cell freed in the
       meantime), so the pool drifts into one path's dedicated count.
     - Deadlock
     - Both ends classify from occupancy per HopID against the allocation,
       no class is stored per cell, and every cell is returned by HopID.
     - ``buf.lane_overflow``, ``dev.class_agree``, credit model
   * - 15
     - Link Recovery in the middle of a packet. The tail of the packet is
       sent afterwards and the partner reads payload as a header, and about
       13% of random tails pass the HEC check.
     - Misrouting
     - On Recovery the sender discards and counts the rest of a partly
       handed-over packet, treats it as not pending and resumes at a packet
       boundary.
     - ``lane_tx.lane_tx_recovery``, ``dev.recovery_mid``, credit model
   * - 16
     - Upstream loss empties a downstream egress buffer on a link that
       stays up. The packets never reach the partner, so their shared
       credits never come back.
     - Credit leak
     - After upstream loss the router pulses ``lr_req`` on every
       downstream port whose link stays up, so both ends resynchronize.
     - Credit model; ``dev.disconnect`` (``lr_req`` on both ports that
       stay up and their resynchronization)

Protocol models
===============

These were found by the credit model (``model/credit.m``) while it was
written, as counterexamples to the rules first drafted.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The output buffer hands over a packet that was pending before Link
       Recovery after the link comes back but before SYNC of its HopID. The
       packet is no longer pending at SYNC, and the partner's held count
       was taken before it arrived, so it is charged by neither and the
       credit inflates.
     - Credit inflation
     - The sender hands over no flow-controlled packet from the moment it
       sees Recovery or link down until SYNC_DONE.
     - Credit model; ``lane_tx.lane_tx_resync_hold``
   * - 18
     - The sender keeps its synced state until SHARED_SET arrives, so right
       after Recovery it schedules with stale credits and sends before the
       resynchronization.
     - Credit inflation
     - The sender leaves the synced state when ``link_recovery`` rises.
     - Credit model; ``lane_tx.lane_tx_resync_hold``
   * - 19
     - Credit records of a resynchronization sequence cut by Link Recovery
       reach the sender after it has left the synced state, and a late
       SYNC_DONE releases flows whose credits were never set.
     - Credit inflation
     - The sender takes SYNC only after SHARED_SET, once per HopID, and
       SYNC_DONE only when every SYNC of the sequence was taken. The
       logical layer settles credit records like packets before it
       reports Recovery.
     - Credit model; ``lane_tx.lane_tx_sync_order``
   * - 20
     - The CM revalidates a path with a different Path Credits Allocated
       while cells of its old queue are still being flushed. The shared
       count that the receiver keeps by increments no longer matches the
       occupancy, so it drifts and pool cells are lost for good or the
       counter wraps.
     - Credit leak
     - The shared count is kept against an allocation that follows the
       written one only where the count stays the same, and classification
       takes the larger of the two. SYNC and SET report the written value.
     - Credit model (``credit_realloc``); ``dev.revalid_shrink``

Review of the later changes
===========================

The changes to Sleep entry and wake, the Hot Plug Events at upstream loss,
two paths on one Output HopID, the lane egress credit settling, the unplug
walk, the host interface rings and the disconnect observation points were
reviewed the same way, by working cases through the specification alone.
The review found eight faults. None was found in the unplug walk's bound or
in the host interface changes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - Sleep is entered at c + 2 after ``sleep_idle`` is high in c, but a
       wake source counts only in Sleep, so a plug, a one-beat
       ``u0_in_valid`` or a ``wake`` pulse in c or c + 1 is lost and the
       router stays in Sleep with a Hot Plug Event queued.
     - Lost wake
     - An enabled wake source seen in c or c + 1 cancels the entry and
       acts as a wake.
     - ``cfg.sleep_race_device``
   * - 22
     - A Write Request that clears Sleep arrives just after ``sleep_idle``
       was high. The router enters Sleep and the write then runs in state
       3, which no rule leaves, so the router stays in Sleep with Sleep
       reading 0.
     - Hang
     - A write that clears Sleep in state 3 is a wake, and a wake wins over
       a CM write to ROUTER_CS_3 or ROUTER_CS_5 in the same cycle.
     - ``cfg.sleep_clear_device``
   * - 23
     - A downstream plug after upstream loss, or after reset before the
       upstream link is up, queues a Hot Plug Event that is sent to a down
       upstream adapter and discarded. With Notification Timeout at 0 it
       is never sent again, so it blocks every later event and
       ``sleep_idle``.
     - Hang
     - No Hot Plug Event is queued while the router is in state 0.
     - ``link.upstream_down``
   * - 24
     - Two packets of HopID 20 (allocation 2) wait behind a low
       ``tx_ready`` at upstream loss. The loss empties the buffer but keeps
       pending(20) at 2, so after the resynchronization c(20) stays 0 and
       a path set up again on that HopID never becomes eligible.
     - Credit leak
     - Upstream loss returns every credit counter, the shared count and
       every pending count of each lane egress to its link-down value, and
       the sender leaves the synced state.
     - ``lane_tx.lane_tx_clear_credits``, ``dev.loss_target``
   * - 25
     - A discard request for a packet of the path that does not own the
       flow is refused (poisoned, or its path removed meanwhile), and the
       egress refunds a credit that was never debited.
     - Credit inflation
     - Not reproduced: the ingress sends no answer to a scheduler for such
       a packet, so no refund can follow. The checker now asserts that no
       refund comes without a debit in flight.
     - ``xbar.stray_refuse``, ``a_refund_debited``
   * - 26
     - The CM rewrites Weight, ISE, ESE, CE or Counter ID of the path that
       does not own the flow. The event clears the count of its queued
       packets to discard, but the queue is not flushed, so they hold
       their cells until the path is removed.
     - Credit leak
     - The count is cleared only on an event that removes the path.
     - ``xbar.stray_event``
   * - 27
     - The disconnect target needs every lane egress credit counter at its
       link-down value, but a port that stays up kept its counters through
       the loss, so ``disconnect_clear`` never rose and its assertion was
       left unbound.
     - Target not verifiable
     - Fixed with row 24, and ``a_loss_clear`` is bound on.
     - ``dev.loss_target``, ``dev.disconnect``
   * - 28
     - A SET that lowers HopID h's allocation is applied in cycle s. The
       decision in s still sees ``ded_ok`` from the old count, and its
       debit in s + 1 is booked as shared on a flow without ESE.
     - Counted drop
     - ``ded_ok`` of h is held low in the cycle its SET is applied, and of
       every HopID in the cycle a SHARED_SET is applied.
     - ``lane_tx.lane_tx_set_ded_race``, ``a_dedicated_debit``

Review of the Sleep, walk, stray and pipeline changes
=====================================================

The next changes were reviewed by working cases through the specification
and then through the RTL, its checkers and the tests that cover it: Sleep
entry and wake in the host build, the priority of the unplug walk, the
crossbar stray drain and takeover, the lane egress credit pipeline, the
lane ingress and USB3 clear, and the packet buffer's registered admission.
One fault was found, in the stray drain. Where no fault was found, the row
names the cases that were worked and those that were not reached.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - Sleep entry and wake. Cases worked: a ``wake`` pulse in c - 1, c,
       c + 1 and c + 2 around ``sleep_idle`` high in c; a write that sets
       Sleep in the cycle of a wake (it keeps ``sleep_idle`` low, so the
       wake is never kept); TopologyID Valid cleared in the decision
       cycle; a plug first seen in c + 1 with DHP clear, whose event is
       queued in c + 2 and valid in c + 3, when the control unit's hold
       (Sleep a cycle late) is already up; the hold released a cycle late
       on wake; WAKE set in w + 1. Not reached: the host interface idle
       against a transmit doorbell in flight, USB3 wake from ``u1``, the
       VSEC version read.
     - None found
     - None needed
     - ``cfg.sleep_race``, ``cfg.sleep_hold``, ``cfg.sleep_clear`` (both
       builds), ``dev.wake_plug``, rerun and passing
   * - 30
     - Unplug walk priority. Cases worked: the registered ``ready_next``
       low in walk cycles 1 to 128 and the configuration unit's hold in
       2 to 129; a write to HopID 1 taken in walk cycle 1, which commits in
       walk cycle 2 as the walk reads that entry (the walk's bypass clears
       Valid and emits its own event, a cycle after the write's event); the
       60-DW write from DW 20h, whose held PATH_CS_0 waits for its partner
       until walk cycle 130; a second unplug restarting the walk.
     - None found
     - None needed
     - ``path_tab.unplug_writes``, ``path_tab.unplug_reads``,
       ``dev.walk_reads``, rerun and passing
   * - 31
     - Three queues of one busy ingress hold strays: 12, 15 and 17, where
       17 belongs to a path that took its flow over. A drain takes 12, and
       the rotation moves to 13. The egress of the taken-over flow then
       asks for 17, gets a discard of its oldest stray, and that take moves
       the rotation to 18. The next drain wraps round to 12 again, so 15 is
       skipped for as long as each drain gap holds one such ask. In the
       test the stray of queue 15 waited 7 drains and 199 open cycles.
       With Q = 3 and k = 1 the stated bound allows 2 drains and 99 cycles.
     - Spec mismatch (stray drain bound), cells held longer
     - The rotation moves only on drain takes, and the round robin rule
       of the specification says so.
     - ``xbar.stray_turns`` (passes in the simulator and under Verilator)
   * - 32
     - Lane egress credit pipeline. Cases worked: the example with
       c(h) = 2 and decisions in s and s + 2; a debit and a refund of one
       HopID registered together at c(h) = 0 (the debit is booked shared,
       the refund's delta gives the shared credit back, net zero); a
       refund that lifts c(h) from 0 registered with a debit presented in
       the same cycle (booked dedicated); the ``ded_last`` exclusion
       against the rule with ESE and ``shared_ok``. Not reached: Link
       Recovery and link down with a debit in its register, ADD and SYNC
       against a registered debit, the last shared credit taken by two
       flows on stale ``shared_ok``.
     - None found in the cases worked
     - None needed
     - ``xbar.last_credit``, rerun and passing
   * - 33
     - Lane ingress and USB3 clear. Cases worked: a USB3 item cut by the
       clear, whose later beats arrive without a start and are dropped
       until the next start; a beat taken in the clear cycle, dropped with
       the flush; an item committed in the cycle before the clear; the
       reassembly's cut item ended with a zero beat and ``empty`` held low
       for it. Not reached: the lane ingress credit record register and
       occupancy read.
     - None found in the cases worked
     - None needed
     - ``usb3.usb3_clear``, rerun and passing
   * - 34
     - Packet buffer. Case worked: the NoPath backlog at 254 with a walker
       free and a no-path drop in one cycle, after which the backlog reads
       255 and the walker is held in the next cycle, so no count is lost.
       Not reached: the precomputed admission, the counts and free list a
       cycle late, the registered ``flush_busy``, the ready no longer
       gated by clear, and the counter-set backlog.
     - None found in the case worked
     - None needed
     - Not covered (see "Known issues"), not rerun here

Review of the packed lane stream
================================

The lane stream was changed to pack packets at DW granularity, because a
64-byte payload behind its header took three beats on a beat-aligned stream
and left each USB4 port below 80 Gb/s of payload. A reviewer who had no
part in the change read the requirements and the revised plan and worked
cases through it. Rows 35 to 38 are the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - With the payload beat-aligned from byte 0 inside the router, a
       65-byte payload takes three internal beats, so a port moves 21.7
       bytes of payload per cycle at 65 bytes and 22.0 at 66, below 22.2.
       Measuring only 64, 68, 100 and 256 bytes hides it.
     - Throughput target missed
     - The first payload DW (head DW) travels in the descriptor beside
       the first beat and is kept with the buffer's descriptor, so a packet
       of D payload DWs takes max(1, ceil((D-1)/8)) beats. The tightest
       size becomes 69 bytes at 23.0 bytes per cycle.
     - ``top.throughput_sizes_a`` to ``top.throughput_sizes_f``,
       ``dev.size_64_111`` to ``dev.size_208_256``, ``top.throughput``,
       ``dev.throughput``, ``xbar.head_beats``, ``buf.lane_forms``
   * - 36
     - At 68-byte payloads the packet store's reads and writes each use two
       of every three cycles. A read that meets a write to its bank loses
       and retries, which costs the egress a cycle in about one packet of
       two, far beyond the 2% of headroom.
     - Throughput target missed
     - The read side fetches a word ahead into a three-word queue in front
       of its output register, and a word that finds the queue empty goes
       straight to the register, so a lost read is retried without an idle
       cycle at the egress and the idle latency is unchanged.
     - ``buf.lane_stream_68``, ``buf.lane_stream_69`` (fail on any idle
       cycle at the read port), ``top.throughput_68``,
       ``top.throughput_69``, ``dev.perm_68``, ``dev.perm_69``
   * - 37
     - A receive start that breaks the spacing rule is dropped before
       classification. The sender debited a credit for it that nobody
       returns, and no Link Recovery follows, so after Path Credits
       Allocated such drops the path stops.
     - Hang
     - The overrun packet's credit is returned at once, as for a NoPath
       drop, and the drop is counted as RxOverrun (none is returned for
       HopID 0).
     - ``lane_rx.overrun``, ``lane_rx.overrun_2``, ``top.overrun``,
       ``top.overrun_mix``, ``dev.overrun_repeat``
   * - 38
     - A poisoned packet that an egress sends or drops was debited at the
       next hop and never reaches the partner's buffer, so its credit
       would be lost on a healthy link.
     - Hang (claimed)
     - Already handled: the egress refunds the debit of a packet it sends
       poisoned, and a refused poisoned head is refunded. The plan now
       says so.
     - ``top.eop_credit``, ``dev.end_stream``, ``dev.end_stream_s2``

Review of PCIe tunneling and the unit boundary rule
===================================================

PCIe tunneling was added to both builds, and the rule against
combinational paths between units and crossbar parts was written down. A
reviewer who had no part in either change read the requirements and the
revised plan and worked cases through it. Rows 39 to 43 are the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - A 278-byte TLP fills its 3h after eight port beats, but its end, and
       with it the length that the Pre-Header needs, arrives in the ninth.
       Either the Pre-Header carries a wrong length or the TLP is stored
       whole, which breaks cut-through and the store sizing.
     - Wrong data or target missed
     - The port gives the byte length on the start beat (``in_len``), as
       the STP token does on a link, and the Pre-Header carries it.
     - ``pcie.tx_len_all``, ``pcie.rx_len_all`` (planned): every TLP
       length up to 4,128 bytes, and the cut-through latency of the first
       segment
   * - 40
     - The device's Upstream PCIe adapter asserts PERST#, the switch port
       takes nothing, the root port's replays fill the adapter's output
       buffer and the path's cells, and the later PERST Inactive and TS
       ordered sets wait behind them for ever.
     - Hang
     - The direction to the port has no ready, because a data link layer
       receiver takes packets at line rate. While link up is low or
       PERST# is asserted, the receive side drops and counts TLPs and
       DLLPs (LinkDiscard) and still acts on 1h, 2h, 5h and 6h.
     - ``sys.perst_load`` (planned): PERST asserted under full TLP load,
       then released, after which the port trains and traffic resumes
   * - 41
     - With 278-byte TLPs, losing 4h(A) and then 3h(B) leaves A open with
       26 bytes to go, and 4h(B) of exactly 26 bytes completes A with B's
       tail and no nullify.
     - Wrong data
     - Every 3h carries a 4-bit TLP tag, and every 4h and 7h a segment DW
       with the tag and the segment index. A tag or index that does not
       follow ends the open TLP with nullify and drops the segment.
     - ``sys.hec_faults``, ``sys.seg_loss_pairs`` (planned): header
       faults on the two-router testbench, and directed loss of every pair
       of consecutive segments
   * - 42
     - The reference's adapter table, which notes that its value rows are
       not settled, gives the Downstream PCIe adapter 10h/01h/02h and the
       Upstream PCIe adapter 0Eh/01h/01h, which a CM that expects other
       values would not recognize.
     - Interoperability
     - The requirements ask for the documented triplets, so the values are
       taken as the reference gives them. They sit in one table of the
       build package, and the known issues say where they come from.
     - ``top.adp_types``, ``dev.adp_types`` (planned): ADP_CS_2 read on
       every adapter of both builds
   * - 43
     - If the reset were registered again in each unit, the top's readies
       would rise a cycle before the units leave reset, and an AXI4-Lite
       write or a lane start in that cycle would be lost.
     - Lost transfer
     - The reset is not registered again. All of its paths end at
       registers, and the top's readies are gated by the same reset input.
     - ``top.first_cycle``, ``dev.first_cycle``: an access in the first
       cycle after reset at every top port

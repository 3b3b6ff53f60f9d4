=========
Test plan
=========

Every test is written from ``doc/interface.rst`` and checks the design
against an independent model: the transaction-level reference model in
``dv/ref`` at the top level, and a model inside each unit testbench. Expected
values never come from the RTL. ``make test`` runs every line of every
``tests.txt`` under ``dv`` with assertions on, and a test passes only when
the simulator exits cleanly and the log has a ``TEST PASSED`` line with a
nonzero check count. Bound checker modules (``rtl/chk``) watch every
handshake, FIFO and invariant in every test.

The invariants below are checked in every top-level test:

* per-path order is kept;
* every packet that enters a lane receiver ends exactly once, as given in
  the counters section of the specification (delivered, delivered
  poisoned, or dropped and counted once);
* cells in use never exceed Path Credits Allocated plus the shared pool,
  and the sender never sends a flow-controlled packet without a credit;
* each notification and Hot Plug Event is retired exactly once;
* every packet that the reference model predicts arrives, unless the test
  allowed it to be lost (a flush, a reset, a link drop), and each packet
  is counted once as delivered or lost.

Test names are ``<folder>.<test>`` as ``make test`` prints them, where
``top`` is the host build testbench and ``dev`` the device build testbench.
The status column says "listed" for a test that is in a ``tests.txt`` and
"planned" for one that is not written yet. Whether a listed test passes is
what ``make test`` says, and failing tests are in ``doc/known_issues.rst``.

Unit tests
==========

Only the harder units have testbenches of their own. Each runs directed
and random traffic on fixed seeds, with backpressure, errors, ``clear`` and
reset in mid-traffic, and a transfer in the first cycle after each.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - Cover points
   * - lane_rx
     - ``hec_single``, ``hec_double``, ``lengths``, ``framing``, ``link_drop``, ``credit``, ``random_*``, ``clear``, ``clear_start``, ``drop_record``, ``link_edge*``, ``*_pins``, ``room_parts``, ``raise_wait``, ``remove_set``, ``sync_grant*``, ``owed_link*``, ``release_*``
     - syndrome of each of the 32 bits corrected; a one-beat packet starting in the cycle the registered clear acts, lost with it; two-bit faults on every pair class dropped with ``lr_req``; each ingress outcome of the checks table; Length 00h; each resync record with nonzero held; return by dequeue, flush and drop; ADD of more than one credit; a record ready in the cycle the link stops or enters Recovery (``drop_record``), never one after it; with the link unit's state a cycle behind the pins (``link_edge`` and ``+pins``), a start in the first cycle of link up or after Recovery taken, and a one-beat start or a middle beat in the first cycle of link down or Recovery not counted; with the room driven four cycles late from the testbench's own committed count, which must never pass 92: a raise that waits with no room and then goes out a cell at a time as the cells of a cut come home, and at once when a removal gives its cells back (``room_parts``); raises owed together, each picked only once the room shows the one before, while a cut and ADDs go out in between (``raise_wait``); SET(h, 0) after the flush of a removal, one SET for a path set up again before it, and a waiting raise settled by removal (``remove_set``); SYNC of the lower of target and grant, and a raise cut short by the room that goes on after SYNC_DONE (``sync_grant*``); owed SETs kept over link down and Recovery (``owed_link*``); every RELEASE checked against a model of the release states, given to the buffer alone with the return count as it stands, and never two in a row while an ADD is due; the RELEASE of a cut that the partner leaves unused 2,048 to 4,400 cycles after its SET, which gives a waiting raise its room (``release_time``); returns that wait in the counter carried by the RELEASE and still by the next ADD (``release_count``); a stop while old restarting the wait from the SYNC (``release_recovery``); a path change event while young, old or due holding the RELEASE back until the owed SET (``release_event``); twelve RELEASEs lowest first with an ADD between each two (``release_order``)
   * - path_tab
     - ``directed``, ``random_*``, ``unplug``, ``unplug_reads``, ``unplug_writes``, ``clear``
     - two-DW commit, one-DW merge of each DW, entry 0 write ignored, each Priority class, event on each field, no event on no change, lookup in the commit cycle and the next, unplug walk, back-to-back reads and back-to-back writes held through a walk with the walk's bound and event cycles exact, an access in the cycle after the unplug, a walk started again in its middle
   * - buf
     - ``lane_*``, ``proto_*``, ``ctl_*``
     - dedicated, shared and reserve enqueue; overflow; refusal for detached, empty and poisoned head; flush while reading; short and long packets; free list empty; a cell freed at its last word and admitted again while its packet still waits at the output (``proto_cell_reuse``); clear and reset mid-packet; an allocation raised while the reader holds one packet of the path, or three packets above the old allocation, after which every packet the partner may send within the new allocation is dedicated and the store drains empty; an Output HopID rewrite with a first beat offered at each offset from two cycles before the event to four after, and with two first beats waiting in a protocol store's input FIFO, where every packet looked up on the old entry is counted once as NoPath and gives no enqueue event after the crossbar's window (``lane_rewrite_race``, ``proto_rewrite_race``); a cell dedicated only by the allocation bound, with random ADD, SET and SYNC records, some of them above the written allocation (``lane_backpressure``, ``lane_full``); with the ingress credit unit and a partner sender that spends every credit, an allocation lowered while the store holds packets of the path (``lane_lower``), while the partner has unused credit (``lane_lower_unused``), and through three rewrites in a row, 3 and 20 cycles apart (``lane_lower_rewrites``, ``lane_lower_spaced``). In each the partner sends more packets than the new allocation before it sees the SET, none is dropped as Overflow, every packet is taken, flushed or dropped as NoPath, and after the drain the partner's credit equals the new allocation and its shared count the pool; the committed count against the testbench's own sum of max(G, B), with C never above 92, for a cut whose cells come home by ADD (``lane_commit_cut``) and a removal (``lane_commit_removal``); a RELEASE of an idle cut path taking C from 92 to 62 with the room showing it from the third cycle (``lane_release``), lowering B(h) to the cells held plus its count and a later ADD lowering it further (``lane_release_count``), changing nothing while the bound is held (``lane_release_held``), the invalid-path rule on a path that is not valid (``lane_release_invalid``), and RELEASEs right behind a record of the same HopID and in the cycle of its path change event (``lane_release_bypass``)
   * - xbar
     - ``weights``, ``weights_lost``, ``priority``, ``ese_shared``, ``last_credit``, ``contention``, ``removal``, ``b2b64``, ``discard``, ``hold``, ``random_*``, ``clear``, ``reset``, ``*_device``, ``stray*``, ``takeover*``, ``stale_*``
     - each Priority level; Weight 0, 1 and 15; loser of an ingress decides again; Weight 4:1 held within 10% while another egress makes over 100 asks of the Weight 4 flow lose at its ingress; refund on refusal; ESE flow on the last shared credit; a decision every second cycle while a Weight 4 flow keeps spending its only dedicated credit; room exhausted; discard and hold; strays of two queues drained within the stray bound while other paths keep their ingress at line rate; a stray path that takes over a free flow by a rewrite of each of Weight, ISE, ESE, CE and Counter ID discards its earlier packets and sends the later ones in order; a path moved while one to three of its requests wait at a busy buffer, each request refused and refunded and every later packet sent at the new output; a move that meets the old flow's last request at each stage from the scheduler to the buffer, with a packet looked up on the old entry after the flush drained as a stray; strays of four queues of one ingress on four egresses drained in turn, arriving as another queue's drain is taken, and on a path removed with strays queued and set up again on another egress, every drain naming the egress of its own path (``stray_egress``)
   * - lane_tx
     - ``lane_tx_frame``, ``lane_tx_frame_backpressure``, ``lane_tx_credit``, ``lane_tx_shared``, ``lane_tx_sync``, ``lane_tx_poison``, ``lane_tx_down``, ``lane_tx_recovery``, ``lane_tx_all``, ``lane_tx_clear``, ``lane_tx_clear_recovery*``, ``lane_tx_pace``, ``lane_tx_recovery_decision*``, ``lane_tx_first_record``
     - padding for 1 to 8 DWs; HEC regenerated; each record kind; SYNC with pending; poisoned refund; Recovery with a half-sent packet; hold until SYNC_DONE; link down with a full buffer; a SHARED_SET in the first cycle the pin shows the link up, while the link unit's copy is still low, after which the resync completes and the granted packets leave; a packet decided on the shared pool in the first Recovery cycle, debited after the sender has left synced, pending through the resync and sent after SYNC_DONE; a start kept on the lane through a clear and withdrawn by Recovery before it is taken, of one beat and of several, dropped whole with nothing offered until SYNC_DONE; ``ded_ok``, ``ded_last`` and ``shared_ok`` read at the crossbar's pace, a decision every second cycle with its debit in the next
   * - ctl
     - ``crc_*``, ``route_*``, ``request_*``, ``dup_*``, ``notif_*``, ``clear_*``, ``mix_*``, ``hold_*``, ``share_*``, ``reset_one_*``
     - each PDF local and forwarded; a destination whose share of the control store is used up, with its packets dropped and counted as Ctl while other destinations go on; each error code; bad CRC and bad Length; duplicate hit and miss after wrap; retransmit; stale, repeated and wrong-kind acknowledgements; event queue full; Hot Plug Event held in Sleep while an error Notification goes out, then sent after the wake; an event taken in the cycle Sleep begins, which waits in the control unit and keeps it busy until the wake; a reset of exactly one cycle while a Hot Plug Event waits for its acknowledgement, after which the event is gone and the next one carries sequence number 0
   * - cfg
     - ``regs_*``, ``state_*``, ``counters_*``, ``path_*``, ``reset_*``, ``sleep_*``
     - every register read after reset, the version included; every RW field written; every write restriction; each router state transition in both builds; counter saturation and clear with increment in one cycle; each wake source swept from one cycle before to three cycles after c, with its enable set and clear; a port change in each cycle around entry; wakes kept through ROUTER_CS_5 writes that hold entry off, and dropped by a write that clears Sleep; each answer four cycles after its DW is taken, a DW held in the skid register behind a waiting path DW; a reset of exactly one cycle in Sleep (``sleep_reset_*``), with Sleep Ready low after it
   * - usb3
     - ``usb3_tx``, ``usb3_rx``, ``usb3_seq``, ``usb3_enable``, ``usb3_tx_bad``, ``usb3_abort``, ``usb3_term``, ``usb3_clear``, ``usb3_all_backpressure``, ``usb3_loss*``, ``usb3_held_start``, ``usb3_splice*``
     - each item kind; data packets of 17, 256, 257, 512 and 1044 bytes; each reassembly discard case; remote termination on each of its inputs; ``empty`` in the first cycle after a clear, with and without an item cut on its way to the link; 1,500 items whose segments are lost (12%) or poisoned (2%) at random, against a model of the receive rules; a Start after a DPH that waits alone in the holding register; a lost Middle, a lost End before the next Start, the Start of one packet with the End of the next and a Data Length past 1024, each discarded with one Framing count per segment, and a join of two packets of equal length, which is delivered
   * - hia
     - ``basic``, ``traffic*``, ``lengths``, ``tx_pad``, ``flags``, ``irq``, ``err_*``, ``inflight``, ``restart``, ``sleep_idle``, ``wake``
     - as given in the host interface adapter section; every transmit buffer holds nonzero bytes past LENGTH up to the end of its last beat, and every byte of the router beats past LENGTH is checked to be zero (``tx_pad`` fills them with A5h over lengths 1 to 72); the idle flag against the AXI4 and router ports cycle by cycle, with read-ahead receive descriptors, a packet waiting for a buffer and a transmit descriptor; WAKE and SLEEP around a wake, with an access in its first cycle
   * - link
     - ``link_states``, ``loss_clear``, ``upstream_down``, ``reset_fall``
     - Down, Up, Recovery and back; plug and unplug events with DHP set and clear; upstream loss pulse; a link that falls in a reset of exactly one cycle, with no event or unplug pulse after it

Top-level tests
===============

Each top-level test checks the invariants above, and ends with every
buffer empty and the credit balance check (for every path, the sender's
credits, the pending packets and the occupied cells add up to the
allocation).

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it does and checks
     - Status
   * - ``top.enum``, ``dev.enum``
     - both
     - enumerate through the HIA (host) or the upstream lane (device), read every register, set TopologyID
     - listed
   * - ``top.usb3``, ``dev.usb3``
     - both
     - one USB3 tunnel across a lane, every item kind, data packets of every size class
     - listed
   * - ``top.lane``, ``top.priority``
     - host
     - lane-to-lane traffic on several paths; measured service ratio against Priority and Weight (for example Weights 4 and 1)
     - listed
   * - ``top.latency``
     - host
     - one 64-byte packet at a time from port 0 to port 1 at each receive start DW 0 to 7, idle latency from the receive start beat to the transmit start beat at most 14 cycles; the test prints each figure and the worst
     - listed
   * - ``top.reset``, ``dev.reset``
     - both
     - reset in mid-traffic, then a control packet and a tunneled packet in the first cycle after reset
     - listed
   * - ``top.len256``
     - host
     - Length 00h carries 256 bytes
     - listed
   * - ``top.back2back``, ``dev.back2back``
     - both
     - a 256-byte packet followed directly by a 4-byte one. In ``top.back2back`` 16 of the 256-byte packets start in DW 6, so each ends in DW 6 and its 4-byte packet starts in DW 7 of the same beat, which the test confirms for every pair, and 16 more pairs follow packed freely
     - listed
   * - ``top.read60``
     - host
     - 60-DW read of path space; reads that cross the end of a capability; 60-DW read of router space answered with EvErrAddr
     - listed
   * - ``top.hec``, ``top.hec_100k``, ``dev.hec_s*``
     - both
     - header fault campaign, 100,000 one- and two-bit faults over all 32 header bits on a packed stream: every one-bit fault delivered on its path, every other dropped and counted, nothing on a wrong path. One fault in 8 moves a HopID into another valid path and about one in 10 more is a single bit of Length, whose corrected value sets the spacing window
     - listed
   * - ``top.throughput``, ``top.throughput_64``
     - host
     - both ports loaded at line rate on a permutation, four paths each, tightly packed. Each run first parks 0 to 3 packets per port on a path whose next hop grants nothing and sends a few of random size, so the stores' cells start at random parity, and it releases the parked ones after the window. Payload bytes leaving each port (headers and padding not counted) must reach 22.2 a cycle: over 20,000 cycles of the 64 to 256-byte mix, and over 4,000 cycles at 64 bytes
     - listed
   * - ``top.throughput_sizes_a`` to ``top.throughput_sizes_f``
     - host
     - the same load at every payload size from 64 to 256 bytes, split in six ranges, with 300 cycles to settle and 1,000 measured at each size, and random parity before each size. Every size must reach 22.2 on both ports, and each test prints its worst size, port and figure
     - listed
   * - ``top.throughput_68``, ``top.throughput_69``
     - host
     - the same load at 68 and at 69 bytes, six runs of 2,000 measured cycles, each after its own random parity
     - listed
   * - ``dev.disconnect``
     - device
     - upstream loss with traffic and a downstream ready held low; all paths gone and all buffers free within 300 cycles
     - listed
   * - ``top.notify``, ``top.retry``
     - host
     - notification retry with lost and repeated acknowledgements, CM retries of requests
     - listed
   * - ``top.path_writes``, ``top.shared_revalid``
     - host
     - path writes under traffic, one-DW and two-DW; Weight and ESE changes; Valid cleared and rewritten with old packets in the shared buffer
     - listed
   * - ``dev.unplug_sme``
     - device
     - unplug during a Start-Middle-End sequence with a notification outstanding
     - listed
   * - ``dev.sleep``, ``dev.dev_sleep``
     - device
     - Sleep entry with buffers empty, wake
     - listed
   * - ``dev.dev_enum``
     - device
     - enumeration through the upstream lane, every router and adapter register read, then traffic between the downstream ports at 70% transmit ready
     - listed
   * - ``dev.dev_loss``, ``dev.dev_loss_s*``, ``dev.dev_loss_stalled``, ``dev.dev_loss_held_eop``
     - device
     - upstream loss in mid-traffic at 30% (or 0%) downstream transmit ready. No packet of the old traffic leaves a downstream port intact after the loss cycle, except one whose eop beat was already presented and waiting for ready in that cycle, which must then leave unchanged. ``dev_loss_held_eop`` forces that case on port 1. ``lr_req`` on both ports within 300 cycles, no cell held at their resync, every register at reset when the upstream port returns
     - listed
   * - ``dev.loss_target``
     - device
     - traffic on every adapter, a Start and two Middles of a USB3 data packet at the reassembly and an unacknowledged notification, then upstream loss. The test reports the first cycles after the loss in which ``u_state_chk.stores_clear`` and ``u_state_chk.disconnect_clear`` are high, and fails if ``disconnect_clear`` is not high within 300 cycles
     - listed
   * - ``dev.loss_clear_two_partners``
     - device
     - a 254-byte packet from port 2 to port 1, whose partner takes two beats and then holds ``tx_ready`` low, then upstream loss. Port 2's partner answers ``lr_req`` at once with a Recovery of 10 cycles, port 1's partner answers 5 cycles later and raises ``tx_ready`` after its Recovery, so port 2's credits are set again before port 1's egress lets go of the packet. ``stores_clear``, each bit of ``credits_clear`` and ``disconnect_clear`` must each be high within 300 cycles of the loss, and the packet must reach port 1's partner poisoned or cut. The router is then enumerated again and carries traffic
     - listed
   * - ``dev.reset_loss_streaming``
     - device
     - adapter 9 active with entry 8 to port 1's Lane 0 adapter, and ``pe1`` streaming a 4,000-byte TLP at a beat per cycle. Upstream loss after 10 beats, the port streams the rest, and both downstream partners answer ``lr_req`` with Recovery 30 cycles after the loss. ``stores_clear`` must be high within 30 cycles of the loss and stay high until the port has ended the TLP. After the router is enumerated again, adapter 9 must show no NoPath or Framing count, and its tunnel must carry a TLP and a DLLP each way
     - listed
   * - ``dev.loss_unplug``, ``dev.loss_unplug_queued``
     - device
     - both downstream ports unplugged in the cycle of upstream loss, or three cycles ahead of it so that their events are queued. No Hot Plug Event from before the loss reaches the CM after it, and each port raises one plug event when it returns
     - listed
   * - ``dev.sleep_busy``
     - device
     - Sleep set while the ingress buffer and the output buffer of port 2 hold packets. ``u_state_chk.sleep_idle`` rises only after the last packet has left, ``sleep_ready`` rises exactly two cycles after it, and no beat leaves a downstream port after that
     - listed
   * - ``dev.sleep_cancel``
     - device
     - Sleep set and cleared again before the stores empty. The router stays Enumerated and Sleep Ready never rises
     - listed
   * - ``dev.sleep_loss``
     - device
     - upstream loss in Sleep. ``sleep_ready`` falls in the second cycle after the first cycle in which ``p0_link_up`` is low, and the wake pin is ignored afterwards
     - listed
   * - ``dev.wake_access``
     - device
     - a Read Request of ROUTER_CS_0 to 7 whose first beat arrives in the first cycle after the wake pulse, answered with state 1
     - listed
   * - ``dev.wake_pin``, ``dev.wake_plug*``, ``dev.wake_unplug*``, ``dev.wake_usb3*``
     - device
     - each wake source in Sleep, with its enable bit set (``sleep_ready`` falls one cycle after the event, two for a plug or unplug) and with it clear (the router stays in Sleep until the wake pin). A plug or unplug in Sleep raises its Hot Plug Event either way
     - listed
   * - ``top.sleep_entry``
     - host
     - Sleep requested through the host interface with the router idle: ``sleep_ready`` two cycles after an idle cycle, ROUTER_CS_6 in state 3, traffic and AXI4-Lite accesses in Sleep (CTRL reads SLEEP), then the wake pin with an INT_STATUS read presented in the first cycle in state 1. WAKE reads as the specification gives for the cycle the read was accepted, ``irq`` is high from the cycle after the wake, and the interrupt service reads WAKE once and clears it
     - listed
   * - ``top.sleep_cancel``
     - host
     - Sleep set while packets for port 1 are held, then cleared before the router is idle. The router stays Enumerated and Sleep Ready never rises
     - listed
   * - ``top.wake_pin``, ``top.wake_plug0*``, ``top.wake_plug1*``, ``top.wake_usb0*``, ``top.wake_usb1*``
     - host
     - each wake source of the host build in Sleep, with its enable bit set (``sleep_ready`` falls one cycle after the event, two for a plug) and clear (the router stays in Sleep and no Hot Plug Event is sent until the wake pin). WAKE is set and cleared by the interrupt service after every wake, a plug's event is written to the receive ring only after the wake, and for the pin a CTRL read presented in the first cycle in state 1 reads SLEEP as ``sleep_ready`` of the cycle before it was accepted
     - listed
   * - ``top.entry_race``, ``dev.entry_race``, ``top.entry_race_hold``, ``dev.entry_race_hold``
     - both
     - a packet held for a downstream port while Sleep is requested, then released. The wake pin is swept over the cycles around the first idle cycle c, and each round is checked against the entry rule and the kept wake: Sleep from c + 2, for exactly one cycle when the pin was kept, and not left when the pin came before the window. The ``_hold`` variants add a DHP-set unplug first seen in cycle c, so a kept wake must last until the later entry in cycle c + 4. A last round wakes the router by a write that clears Sleep in Sleep. A write to ROUTER_CS_5 taken in cycle c + 1 cannot be made from the ports, because a request in progress keeps ``sleep_idle`` low, so no test holds entry off that way
     - listed
   * - ``top.hpe_entry_c``, ``top.hpe_entry_c1``, ``dev.hpe_entry_c``, ``dev.hpe_entry_c1``
     - both
     - Wake on Plug and DHP clear, an unplug first seen in cycle c or c + 1 of Sleep entry. No Hot Plug Event leaves the router in Sleep: in cycle c the router stays Enumerated until the event is acknowledged, in cycle c + 1 it enters Sleep and the event follows the next wake, exactly once
     - listed
   * - ``top.version``, ``dev.version``
     - both
     - VSEC DW 0Fh reads version 2.0 (00000200h)
     - listed
   * - ``top.adp_types``, ``dev.adp_types``
     - both
     - ADP_CS_2 of every adapter of the build (0 to Max Adapter) against the type triplet table of the specification, the PCIe rows included
     - listed
   * - ``top.pcie_cap``, ``dev.pcie_cap``
     - both
     - the PCIe Adapter Configuration Capability of each PCIe adapter: header and chain, PE and RST written and read back (RST read-only in the Upstream adapter, where it shows the PERST# it drives), LTSSM, Link Up and TX EI following the port pins
     - listed
   * - ``top.pcie_traffic``, ``dev.pcie_traffic``
     - both
     - one TLP and one DLLP each way through each PCIe adapter over a USB4 port, the tunneled packets on the lane predicted by the PCIe reference model and the packets at the port checked against it. The 2h (and in a Downstream adapter the 6h) must repeat every 1,024 cycles within 128 cycles, and an Upstream adapter must send no PERST packet
     - listed
   * - ``top.pcie_os``, ``dev.pcie_os``
     - both
     - six ordered sets from the port of each PCIe adapter, each expected on the lane as a 1h built by the PCIe reference model, and six 1h packets sent into the tunnel from the lane, each expected at the port's ``os_out`` in order. The repeat checks of ``pcie_traffic`` apply
     - listed
   * - ``dev.pca_lower``
     - device
     - Path Credits Allocated lowered on a path whose packets wait for a held port. The queued packets are flushed and counted, the partner's credit view never exceeds the new allocation, and packets in equal packets out plus counted drops
     - listed
   * - ``dev.walk_reads``
     - device
     - 60-DW reads of a path table one after another while the unplug walk clears it. Valid never comes back, a read issued 132 cycles or more after the unplug finds every entry invalid (the walk's 128 cycles, which reads do not extend, and four for the link unit to see the link go down), and only Valid is cleared
     - listed
   * - ``dev.walk_writes``
     - device
     - three 60-DW writes to the path table of port 1, posted back to back so that their commits fall in the unplug walk; a read of HopIDs 120 to 127 issued 132 cycles after the unplug finds them invalid, and every entry ends as the writes and the walk leave it
     - listed
   * - ``dev.stray_load``, ``dev.stray_load_q2``
     - device
     - port 0 at line rate on four paths, with bursts of four 256-byte strays on one (or two) stray paths to Output HopIDs of adapter 5 that paths of port 1 own. Every stray's credit comes back within 33Qk cycles of the first arrival of its burst, plus 12 cycles a take and 40 for the header check, the discard and the ADD record, and LinkDiscard at adapter 5 counts every stray
     - listed
   * - ``dev.takeover_*``
     - device
     - a stray path of port 0 among line-rate load, its owner removed, then only Weight, ISE, ESE, CE or Counter ID of the stray path rewritten. Its packets leave as a run of discarded ones followed by sent ones in order, LinkDiscard counts the discarded ones, and every packet sent after the rewrite was answered arrives
     - listed
   * - ``dev.shared_output``, ``dev.shared_output_owner``
     - device
     - two paths from adapters 3 and 1 to Output HopID 20 of adapter 5. The first one set up owns the flow and every packet of the other is discarded and counted as LinkDiscard. Removing the stray changes nothing for the owner, and removing the owner leaves the stray discarded until the owner is set up again
     - listed
   * - ``dev.counter_sets``
     - device
     - every counter set field against the reference model
     - listed
   * - ``dev.size_64_111``, ``dev.size_112_159``, ``dev.size_160_207``, ``dev.size_208_256``
     - device
     - four paths per port, every port loaded on a permutation at full rate with random start DWs, and a few packets parked on a path without credit so that cells of both parities are in use. One run of 400 cycles to settle and 1,200 measured at each payload size of the range. Payload bytes leaving each port must reach 22.2 a cycle at every size, and the test prints the worst size and port
     - listed
   * - ``dev.perm_68``, ``dev.perm_69``
     - device
     - the same load at 68-byte and at 69-byte payloads, measured over 6,000 cycles
     - listed
   * - ``dev.throughput``, ``dev.throughput_64``
     - device
     - the same load with 64 to 256-byte payloads (or 64 bytes only) over 20,000 cycles. Payload bytes leaving each port must reach 22.2 a cycle, and the test prints each port's figure and the worst
     - listed
   * - ``dev.latency``
     - device
     - one 64-byte packet at a time at each receive start DW 0 to 7 on each port, idle latency from the receive start beat to the transmit start beat at most 14 cycles
     - listed
   * - ``dev.hec_s*``
     - device
     - the header fault campaign on a packed stream at full rate, so a dropped header is followed at once by a start that only the earlier window governs, with every eighth fault a corrected bit of Length
     - listed
   * - ``dev.back2back_beat``
     - device
     - 48 pairs of a 256-byte packet ending in DW 0 to 6 and a 4-byte packet starting in DW 7 of the same beat; each pair is seen at the receive pins and delivered
     - listed
   * - ``dev.rx_drop_beat``, ``dev.rx_drop_beat_s2``
     - device
     - port 1 drops in place of the end beat of a 256-byte packet, which also holds the start of the next packet. The cut packet is counted once as Framing and ends once as Poisoned or NoPath, the next packet never arrives, and after the plug the same paths carry traffic with every credit home
     - listed
   * - ``dev.tx_drop_beat``
     - device
     - port 2 drops while a transmit beat that ends one packet and starts the next waits on ready. LinkDiscard at adapter 5 counts every packet that did not arrive, the partner sees one packet cut, and traffic resumes after the plug
     - listed
   * - ``dev.overrun_repeat``
     - device
     - 44 receive starts inside the spacing window on one path of four cells, four of them control packets on HopID 0. Overruns seen at the pins by the reference spacing rule and by the partner agree, RxOverrun (counters DW 07h of adapter 3) counts each, the partner's credits are all home, and the path then carries 60 packets
     - listed
   * - ``dev.end_stream``, ``dev.end_stream_s2``
     - device
     - 120 packets on one path, half of them ending up to three DWs early or late. Each of those is counted as Framing and Poisoned once. With the partner of the next hop then holding every cell, exactly its allocation of packets arrives, and the rest follows when the cells are freed
     - listed
   * - ``top.axi_err``
     - host
     - AXI error response stops a ring
     - listed
   * - ``top.linkdrop_beat``
     - host
     - port 0 drops in place of the end beat of a 256-byte packet that starts in DW 0 to 6, a beat that also holds the start of the next packet, four times. The next packet never reaches the wire, the cut one ends once as counted, and after the plug the paths carry traffic with the balance kept
     - listed
   * - ``top.overrun``
     - host
     - 24 pairs on one path: 37 to 56 bytes from DW 0, then a packet started right behind it, one cycle inside the window. Each is dropped and counted as RxOverrun at adapter 1, the partner's credits of the path are all home, and the path then carries 40 packets, five times its allocation
     - listed
   * - ``top.overrun_mix``
     - host
     - random traffic both ways at line rate with the spacing rule ignored and 30% of starts behind idle DWs, so overruns fall among good packets at every size and start DW. Each overrun is predicted from the lane model's start and counted as RxOverrun, and the balance holds
     - listed
   * - ``top.lane_aligned``
     - host
     - ``top.lane`` with every packet starting in DW 0 of a new beat, the legal special case of the packed stream
     - listed
   * - ``top.eop_credit``
     - host
     - 40 packets on one path that end up to three DWs early or late, among good ones, with two cells granted at the next hop. Each faulty packet is counted as Poisoned once, and 24 packets after them still arrive, so the egress gave back every debit of a poisoned packet and none twice
     - listed
   * - ``top.first_cycle``, ``dev.first_cycle``
     - both
     - every input busy while ``rst`` is high: a control packet on every lane, credit records, an item on every USB3 input, an AXI4-Lite write and read (host) and ``wake``. Every ready and valid output is low in every reset cycle, and nothing sent in reset is answered or forwarded. In the first cycle after reset each lane starts a control packet (at DW 0 and 5 in the host build, 3, 6 and 0 in the device build), each partner presents SHARED_SET, each USB3 item and both register accesses are still presented and ``wake`` is high, which the test confirms at the pins. The control packets reach the host or the upstream port unchanged (the Read Request is answered as the model predicts), each USB3 item is counted once as NoPath at its inactive adapter, the write of TX_BASE_HI reads back and the read returns the ID, each with exactly one response, ``sleep_ready`` stays low, and traffic on every port then needs the senders synced from that SHARED_SET. ``top.reset`` also confirms that its lane start and register read fall in the first cycle after reset
     - listed
   * - ``top.pcie_first_cycle``, ``dev.pcie_first_cycle``
     - both
     - a 100-byte TLP, then a 6-byte DLLP, and an ordered set held at every PCIe port (host ``pe0``, device ``pe0`` and ``pe1``) while ``rst`` is high. ``in_ready`` and ``os_in_ready`` are low in every reset cycle, and the TLP's first beat and the ordered set are taken in the first cycle after reset, which the test confirms at the pins. Reset leaves PE clear and every path invalid, so no path can be set up for that cycle: nothing is sent or presented, ``ei_out`` stays 1, ``tunnel_up`` 0, and each adapter counts the TLP and the DLLP once each as NoPath. Then one TLP and one DLLP go each way through every PCIe adapter as in ``pcie_traffic``
     - listed
   * - ``top.reset_outputs``, ``dev.reset_outputs``
     - both
     - 30 resets of 2 to 5 cycles, each at a random point of traffic both ways on every lane, USB3 and PCIe port and the host ring, with ``tx_ready`` and the USB3 output ready drawn at random also while ``rst`` is high, credit records flowing and, in the host build, AXI4-Lite reads back to back up to the reset. In the host build every third reset rises in the middle of a cycle in which a lane ingress presents a credit record at the pins. Every valid output, ``lr_req``, ``irq`` and ``sleep_ready`` is low and the PCIe levels are at their reset values in every reset cycle, sampled at the pins. The test counts the resets that caught a unit's lane valid, credit record or RVALID high in the first reset cycle and requires each count to be nonzero, and the router carries traffic after the last reset
     - listed
   * - ``top.path_race_setup``, ``top.path_race_remove``, ``dev.path_race_setup``, ``dev.path_race_remove``
     - both
     - one HopID sends a small packet every other cycle from 80 cycles before the Write Request that makes its path valid (or removes it) until 80 cycles after the response, in four rounds whose request is one cycle later each time. Each packet is predicted at its start from the model: before the request the old entry holds, after the response the new one, and in between, or for a removal from 64 cycles before the request because of the flush, either outcome is allowed. The outcomes in start order must change exactly once, nothing arrives on another path, per-path order holds and packets in equal packets out plus counted drops. The specification does not give the commit cycle as seen from the ports, so the test does not pin it and prints where the outcome changed
     - listed
   * - ``top.path_race_weight``, ``top.path_race_ese``, ``dev.path_race_weight``, ``dev.path_race_ese``
     - both
     - the same stream while Weight or ESE of the valid entry is rewritten, four times; every packet is delivered in order and nothing is counted as a drop
     - listed
   * - ``top.first_record``, ``dev.first_record``
     - both
     - port 0 comes up (after upstream loss in the device build) with the partner's SHARED_SET 0, 1, 2 and 3 cycles after the first cycle in which ``p0_link_up`` is high, then SYNCs with HopID 50 at allocation 2 and SYNC_DONE. Of four packets sent to Output HopID 50 of port 0, with the partner keeping every cell, exactly two leave, and a SET to 4 lets the other two go
     - listed
   * - ``top.rewrite_load``, ``dev.rewrite_load``
     - both
     - forty packets of 1 to 256 bytes at line rate on one lane path (PCA 30) toward the other downstream port, whose logical layer takes a third of the beats, and 10 to 50 cycles after the first the entry is rewritten to a new Output HopID, thirty times with fresh HopIDs. A packet that started before the rewrite was issued may leave on the old HopID or be flushed, one that started after the response must leave on the new one, each in order and once. Per round, packets delivered plus NoPath at the source adapter equal the forty sent, and LinkDiscard at the egress stays zero
     - listed
   * - ``top.pca_drop``, ``dev.pca_drop``
     - both
     - a lane path with PCA 8 and ISE clear whose next hop grants nothing, so its packets stay queued. The partner sends 8 packets of 16 bytes and holds 22 for lack of credit, and the entry is then rewritten with PCA 1. The 8 queued packets may be flushed, but none that the partner sends after within its credit is dropped (Overflow stays zero), every one of them arrives once the next hop grants, and the partner ends with credit and allocation 1
     - listed
   * - ``top.pca_reuse``, ``dev.pca_reuse``, ``top.remove_reuse``, ``dev.remove_reuse``
     - both
     - HopIDs of one Lane 0 adapter commit all 92 cells. A cut whose flushed cells the partner fills again on its old allocation keeps them committed, so a new path gets no credit until those cells come home, and then all of it; a removal gives its cells back at once with SET(h, 0). The partner's credit never covers more cells than the store has (checked after every record and debit), no packet is dropped as Overflow, and every path ends with the partner holding its written allocation
     - listed
   * - ``top.cut_wait``, ``dev.cut_wait``, ``top.cut_release_recovery``, ``dev.cut_release_recovery``
     - both
     - HopIDs 32 (PCA 52) and 30 (PCA 40) commit all 92 cells, the partner sends 20 packets on 32 and none on 30, the CM cuts 30 to PCA 10 and sets up 31 with PCA 30 and 30 packets waiting. HopID 31 gets no credit before 2,048 cycles after SET(30, 10) and its whole 30 within 4,406, and every packet arrives with no Overflow. The ``_recovery`` variant puts port 1 in Link Recovery 1,000 cycles after the cut, checks the resync's SYNCs (10, 0 and 52) and the same window counted from SYNC(30)
     - listed
   * - ``dev.pcie_loss_stream``
     - device
     - adapter 9 active with entry 8 to port 1, ``pe1`` sending a 4,000-byte TLP at one beat a cycle, and upstream loss after 10 beats. The port streams the rest back to back, and ports 1 and 2 answer ``lr_req`` with Link Recovery 30 cycles after the loss. ``stores_clear`` must be high before the port finishes its TLP, ``disconnect_clear`` within 300 cycles (so ``a_loss_clear`` holds), and after enumeration the downstream ports carry traffic with the balance kept
     - listed
   * - ``top.ese_recovery``, ``dev.ese_recovery``
     - both
     - an ESE path granted one cell at a partner that keeps every cell it gets. After the path's idle latency is measured, two 200-byte packets arrive back to back (one dedicated, one on the pool) and the egress port enters Link Recovery for 5 cycles from one cycle before the first beat would be presented. No assertion fires, both packets arrive after the resync, and with the partner keeping every cell exactly 1 + 32 packets leave until the cells are freed
     - listed
   * - ``top.hia_pad``
     - host
     - every transmit buffer filled with A5h before the CM posts four LENGTH 16 Read Requests on HopID 0 down to the router behind port 0, then data packets of LENGTH 1 to 255 (13 among them) on a path from the HIA to port 0. Every packet arrives unchanged, and the port model finds every idle DW of ``p0_tx`` and every padding byte zero
     - listed
   * - ``top.head_pcie``, ``dev.head_pcie``
     - both
     - 278-byte TLPs from a PCIe port into its active adapter, whose entry 8 leads to a lane whose egress also carries a USB3 tunnel (host) and lane packets from another port, with the egress taking four beats in five (host 65% in ``+ready``). Every tunneled packet and every lane packet arrives in order as the models predict, and no checker fires
     - listed
   * - ``top.head_usb3``
     - host
     - USB3 data items of 17 to 1,044 bytes into adapter 6 toward port 0 in bursts while the HIA sends packets of whole beats to the same lane, port 0 taking half the beats. Everything arrives as predicted and no checker fires
     - listed
   * - ``top.head_ctl``
     - host
     - control packets down to both ports and local Read Requests through the transmit ring while both ports send control packets up, both egresses taking seven beats in ten. Every packet down arrives at its port, every request is answered as the model predicts and every packet up reaches the host unchanged
     - listed
   * - ``top.notif_reset``
     - host
     - 0 to 3 acknowledged notifications, then one left unacknowledged and sent again, then a reset of exactly one cycle with the host bus quiet, four times. After each reset the two plug events and a new notification take the next numbers from 0, the notification is sent again until acknowledged and then no more, and no checker fires
     - listed
   * - ``dev.loss_first``
     - device
     - ``p0_link_up`` first low in cycle 0, 1, 2 and 3 after reset. Each time ``stores_clear`` and ``disconnect_clear`` are high within 300 cycles of the loss, and from cycle 1 on ``lr_req`` is pulsed on both downstream ports; the CM then enumerates again, sets up paths and the balance holds
     - listed
   * - ``dev.reset_loss``, ``dev.reset_loss_s8``
     - device
     - reset 0, 1, 2, 7 and 60 cycles into an upstream loss under downstream traffic, released with the upstream link still down. ``disconnect_clear`` is high within 300 cycles of the loss, and after the link comes back the CM enumerates, sets up paths and the balance holds. No port hands over a packet of a nonzero HopID from Recovery or reset until the partner's SYNC_DONE. In the simulator, seed 8 has a beat with an end and a start held on port 1 at the loss, still waiting when the Recovery that answers ``lr_req`` begins
     - listed
   * - ``dev.loss_skid``
     - device
     - a one-DW write that makes HopID 40 of adapter 3 valid, held in the configuration unit while port 1's unplug walk runs, then upstream loss. No entry is valid after the loss until the CM writes one again
     - listed
   * - ``dev.discard_merge``, ``dev.discard_merge_28``
     - device
     - port 1's output buffer full behind a low ``tx_ready`` and 120 packets in all sent toward it, then port 1 unplugged, so the lane egress and the crossbar discard for the same port together. LinkDiscard plus Poisoned at adapter 3 reads exactly 120
     - listed
   * - ``dev.discard_loss_4``, ``_10``, ``_20``
     - device
     - the same load with upstream loss 4, 10 or 20 cycles after the unplug. After re-enumeration LinkDiscard at adapter 3 reads 0, so no count owed from before the loss arrives after it
     - listed
   * - ``dev.u3_framing_both``, ``dev.u3_nopath_both``
     - device
     - undefined USB3 items from the link while port 0 sends a 41-segment partial data packet cut by a new Start and stray Ends (Framing), or both directions with Path Enable and Valid clear (NoPath). The counters read exactly the sum of both directions, and the test confirms that both counted in one cycle
     - listed
   * - ``dev.u3_owed_loss``
     - device
     - upstream loss while the reassembly still owes Framing counts. After re-enumeration Framing at the USB3 adapter reads 0
     - listed
   * - ``dev.u3_set``
     - device
     - a USB3 path with CE set and Counter ID 0 carries 20 items. Set 0 of the USB3 adapter counts 20 packets
     - listed
   * - ``dev.ctl_poison``, ``dev.ctl_poison_long``
     - device
     - Write Requests of 1 and 60 DWs that run one DW past their Length. Neither is executed or answered, and each is counted once as Poisoned at adapter 0
     - listed
   * - ``dev.ctl_hol_up``, ``dev.ctl_hol_down``
     - device
     - the upstream partner (or port 1's partner) holds ``tx_ready`` low while 80 control packets wait for it. A control packet to another destination still leaves within the idle latency, and a local Read Request is still answered, since each destination has its own share of the control store
     - listed

Review cases
------------

Each row of ``doc/design_review.rst`` has a test. The ones not listed above
are these.

.. list-table::
   :header-rows: 1

   * - Test
     - Review
     - What it does and checks
     - Status
   * - ``top.contend``
     - 2
     - two egresses contend for one ingress with credit-limited paths for 20,000 cycles, then the credit balance check
     - listed
   * - ``top.ese_shared``
     - 3
     - two ESE paths on a single shared credit
     - listed
   * - ``top.updown``
     - 5
     - a downward request and an upward response issued together
     - listed
   * - ``top.dup_write``
     - 6
     - write, three reads, then the same register written with the same sequence number and new data
     - listed
   * - ``top.recovery``
     - 7
     - Link Recovery with a full egress buffer, then the balance check
     - listed
   * - ``top.eop``, ``top.linkdrop``
     - 8
     - early and late end from the logical layer; link drop in mid-packet during cut-through
     - listed
   * - ``dev.revalid_shrink``
     - 11
     - revalidation with a smaller allocation under traffic; drops only counted, balance holds
     - listed
   * - ``dev.poison_refund``, ``dev.usb3_poison``
     - 12
     - more poisoned packets than the path has credits, then the path still carries traffic
     - listed
   * - ``dev.drop_return``, ``dev.valid_clear_live``
     - 13
     - Valid cleared at the receiving hop under traffic on a shared-only path; other pool users keep their throughput
     - listed
   * - ``dev.class_agree``
     - 14
     - sender and receiver classes disagree on a packet; pool is intact at quiescence
     - listed
   * - ``dev.recovery_mid``
     - 15
     - Link Recovery with four of nine beats handed over; the tail is never sent and the packet is not charged twice
     - listed
   * - ``dev.disconnect``
     - 16
     - upstream loss with a downstream ready held low; ``lr_req`` pulsed on both ports that stay up and their resync ends with no cells held (shared-credit packets in the egress buffer at the loss are not forced yet)
     - listed

Model counterexamples
---------------------

Each counterexample that the protocol models found becomes a test.

.. list-table::
   :header-rows: 1

   * - Test
     - Review
     - What it does and checks
     - Status
   * - ``lane_tx.lane_tx_resync_hold``
     - 17
     - packets held in the egress buffer through Recovery with the logical layer ready; no beat is offered until SYNC_DONE, HopID 0 included
     - listed
   * - ``lane_tx.lane_tx_resync_hold``
     - 18
     - ``ded_ok`` and ``shared_ok`` are low from the first Recovery cycle until SYNC_DONE
     - listed
   * - ``lane_tx.lane_tx_sync_order``
     - 19
     - records out of sequence: a stray SYNC and SYNC_DONE while synced, the tail of a sequence cut by Recovery, SYNC_DONE before the last SYNC, a repeated SYNC, ADD and SET before a HopID's SYNC; the sender stays unsynced until a whole sequence arrives
     - listed
   * - ``dev.revalid_shrink``
     - 20
     - revalidation with a smaller allocation; the credit balance holds at quiescence (a larger allocation while the old queue still flushes is covered only by the buffer unit tests ``buf.lane_setup_held`` and ``buf.lane_setup_shared``)
     - listed


Coverage
========

``make coverage`` builds each testbench under Verilator with line, branch
and user coverage, runs the tests that ``dv/cov/selection`` names, and
merges the data with ``verilator_coverage``. It is meant to run last in
``make ci``, which it is not part of yet (see "Coverage" in
``doc/known_issues.rst``), and ``make coverage-all`` runs every listed test
the same way. The
figures are counted per unit, which is a folder of ``rtl/`` (``common`` and
``top`` included), from the merged data with each point summed over the
instances of its module. Checkers in ``rtl/chk`` and the macro models are
left out. A line counts as hit only when every coverage point on it was
hit. We do not use the lcov file that the merge also writes for the
figures, because it counts every point once per instance and lists line
blocks as branches.

The selection holds every listed test today: the unit suites, the
two-router suite and both top-level suites. Coverage is to have 40 minutes
of the 100 that ``.ci/run`` may take. Once it no longer fits, every unit
and two-router test stays, and the selection names only the top-level tests
that still hit a line of ``rtl/top`` or a cover point that no unit or
two-router test hits.

Each testbench is compiled once per run, and every test of that testbench
runs the same binary with its own seed and plusargs. The compiles and the
tests share one pool of job slots (``--jobs``, all cores under ``make``),
and the top-level builds start first because they take longest. A test
that waits for a slot goes before a new build, so the long top-level tests
start as soon as their build is done. Verilator
normally inlines every task into its caller, which turned each top-level
testbench into one function of some 600,000 lines that took gcc most of an
hour, and the PCIe adapter's testbench into one C++ file of 20 MB. So every
build keeps tasks as functions (``-fno-inline-funcs``), and its C++ splits
into many small files that compile in parallel at ``-O1``. For the PCIe
adapter's testbench this halved the compile's processor time (300 s to
146 s, both on the loaded development machine). The configuration unit's
testbench is the exception and stays inlined, because its
``cfg.sleep_race_device`` test crashed in Verilator's runtime when built
the other way. Its largest files are compiled at ``-O0``. Compiling
everything at ``-O0`` took slightly more processor time for the device
testbench and ran its ``mix`` test five times slower. Each run writes the
build and test times to ``times.txt`` in its output folder.

The build stops when a cover module is bound to a signal that does not
exist (Verilator would otherwise create an implicit net and the points fed
by it would read as never hit) or to a signal with no driver. The target
fails when any of these holds:

* a selected test fails under Verilator and is not under a ``# known:``
  line of its ``tests.txt``;
* a unit is below 90% of its lines or of its branches, and that miss is not
  listed in ``dv/cov/misses``;
* a cover point below was never hit, and is not listed there;
* a cover property or coverpoint bin declared in ``dv/cov`` is missing from
  the merged data (for example because Verilator removed it), and is not
  listed there;
* a rule in ``dv/cov/exclusions`` or ``dv/cov/misses`` has no reason, a
  rule of the exclusions matches no line, or a line of the selection
  matches no test.

Every listed miss needs its reason on its line, and the report prints
every unit's figures, every miss that is listed and every listed one that
is no longer missed. With ``--only`` the script runs a part of the suite,
and then only a failing test fails the run. ``--report-only`` merges and
reports the data of the tests that passed in an earlier run in the same
``--out`` folder, for example after a run was stopped. Code is excluded
only where it can never run in simulation (constant functions, tie-offs,
assertion-only code), and the reason stands beside each rule.

Cover points
------------

The cover modules in ``dv/cov`` are bound to the units, so the unit and
top-level tests both count towards them. Only the coverage build compiles
them. Each point is a covergroup bin (with plain crosses only) or an SVA
cover property, and the report lists its hit count summed over all
instances and tests.

.. list-table::
   :header-rows: 1

   * - Point
     - Bound to
     - Form
   * - Every packet type into and out of each adapter type: the control
       adapter, a lane on HopID 0, a lane on a tunneled path, the host
       interface adapter and the USB3 adapters of both directions
     - ``hu_xbar``
     - covergroups, direction crossed with PDF
   * - One-bit header fault corrected at each of the 32 bit positions
     - ``hu_lane_rx``
     - covergroup
   * - Two-bit header fault, Length 00h, a 256-byte packet followed directly
       by a 4-byte one, Link Recovery and link loss in mid-packet
     - ``hu_lane_rx``
     - cover properties
   * - Every receive start DW and end DW, a beat with an end and a start,
       a receive overrun
     - ``hu_lane_rx``
     - covergroup and cover properties
   * - Every transmit start DW and end DW, a beat with an end and a start
     - ``hu_lane_tx``
     - covergroup
   * - A head DW moved back into the payload at each kind of egress that is
       not a lane (USB3, host interface, control)
     - ``hu_head_merge``
     - cover properties per instance (``hu_cov_merge``): a head-form start,
       a start without a head DW, and a spilled last beat
   * - Each credit record type sent, and ADD of one and of several cells
     - ``hu_lane_rx``
     - covergroup
   * - Each credit record type received, and SYNC with and without held
       cells
     - ``hu_lane_tx``
     - covergroup
   * - Last beat of 1 to 8 DWs, clean and poisoned
     - ``hu_lane_tx``
     - covergroup
   * - Link Recovery with part of a packet handed over, back-to-back packets
     - ``hu_lane_tx``
     - cover properties
   * - Every control packet type, local and forwarded
     - ``hu_ctl_dec``
     - covergroup, PDF crossed with route
   * - Every error code of an error Notification
     - ``hu_ctl_dec``
     - covergroup
   * - Bad CRC, bad Length, a duplicate Write Request answered again, a
       60-DW read past the end of the last capability of router or adapter
       space, a read across the end of the TMU capability
     - ``hu_ctl_dec``
     - cover properties
   * - A notification and a Hot Plug Event each retired after one copy, two
       copies and more than two
     - ``hu_ctl_notif``
     - covergroup, copies crossed with kind
   * - Stale, wrong-kind and unexpected acknowledgements, event queue full
     - ``hu_ctl_notif``
     - cover properties
   * - Every router state transition, upstream loss in Plugged, Enumerated
       and Sleep
     - ``hu_cfg_rtr``
     - cover properties
   * - Each wake source while asleep with it enabled: Wake on Plug (a
       downstream port comes up), Wake on USB3 (an item from the USB3 link)
       and the wake pin
     - ``hu_device_router``
     - cover properties
   * - Buffer arrival taken in the HopID 0 reserve, dedicated or shared, or
       refused for overflow, no path or a stall
     - ``hu_buf``
     - covergroup
   * - Dequeue request granted, poisoned head discarded, refused for a
       detached queue, an empty queue or an incomplete head
     - ``hu_buf``
     - covergroup
   * - Free list empty, walker freeing while a packet is read, Valid
       cleared and written again while the old packets still hold shared
       cells
     - ``hu_buf``
     - cover properties
   * - Link Down to Up, Up to Recovery and back, Recovery and Up to Down,
       upstream loss, Hot Plug queue full
     - ``hu_link``
     - cover properties
   * - Plug and unplug with DHP clear and set
     - ``hu_link``
     - covergroup, event crossed with DHP
   * - Every USB3 item kind each way, data packets of 17, 256, 257, 512 and
       1044 bytes, remote termination
     - ``hu_usb3``
     - covergroups and a cover property
   * - A corrected bit that turns one valid HopID into another, unplug in
       the middle of a Start-Middle-End sequence with and without a
       notification outstanding
     - ``hu_core``
     - cover properties
   * - Every PCIe PDF (1h to 7h) sent into the store and received from the
       crossbar
     - ``hu_pcie``
     - covergroup, direction crossed with PDF
   * - A TLP that ends nullified in its first segment, a middle one (index 1
       to 15) and index 16, each way. Sent means ``in_nullify`` from the
       port. Received means a poisoned or short 3h, or a 7h that follows
       (an EDB)
     - ``hu_pcie``
     - covergroup, direction crossed with the segment
   * - Electrical idle entry and exit, and PERST Active and Inactive, each
       sent and received (PERST received only at an Upstream adapter)
     - ``hu_pcie``
     - covergroups, direction crossed with the level or state
   * - Every row of the receive case table under "PCIe tunneling", with
       the link loss and PERST# rows apart
     - ``hu_pcie``
     - cover properties
   * - PERST# of an Upstream adapter asserted again after a release, and
       released
     - ``hu_pcie``
     - cover properties

Verilator ignores ``binsof`` and returns 0 from ``get_coverage()``, so the
crosses hold only bins that can all be reached and the report reads the
bins from the coverage data. Every covergroup is sampled in every cycle
with a valid flag, and each coverpoint and cross has ``iff (valid)``. We do
this because Verilator writes garbage counts for a covergroup whose
``sample()`` call is folded away as dead code in one of its instances.


Protocol models
===============

``make model`` runs the two Murphi models in ``model/`` as part of
``make ci``. Each must finish in under five minutes and find no error and
no deadlock. ``model/README.rst``
says what each one checks and leaves out.

.. list-table::
   :header-rows: 1

   * - Model
     - Configuration
     - States
   * - notify
     - six events, Path 0 of depth 3 each way, loss and duplication
     - 54,199
   * - credit_recovery
     - Link Recovery once, output buffer of 2
     - 1,644,844
   * - credit_down
     - link down once
     - 654,059
   * - credit_loss
     - upstream loss once at either end
     - 1,572,913
   * - credit_realloc
     - path A revalidated with one cell more or fewer
     - 281,970

PCIe adapter
============

The PCIe adapter has a testbench of its own in ``dv/unit/pcie``. It drives
``hu_pcie`` with a port model on both streams (random ``in_valid`` gaps
inside a TLP on the way in), a packet store model on ``enq`` with a random
ready, a crossbar model that sends into ``egr`` only the room the adapter has
returned, with 30% of its packets in head form (80% in ``pcie_random_2``),
and a path table model that answers the lookup of entry 8. Expected values
come from the reference model in ``dv/ref/hu_pcie_ref_pkg.sv``, which is written from the PCIe
tunneling section of the specification and shares no code with the RTL
packages. It cuts each port packet into the tunneled packets the adapter
must enqueue, puts tunneled packets back together into the port packets it
must present (a nullified TLP as a range of allowed byte counts), and keeps
the error counts, PERST#, ``ei_out`` and the ordered sets.

Every tunneled packet is checked whole against the model (PDF, Length, first
DW, bytes, zero padding, the descriptor's HopIDs and adapters), and so is
every port packet (kind, ``out_len``, bytes, ``out_last`` and nullify).
``os_out``, ``ei_out`` and ``perst_n_out`` are checked at every change,
``tunnel_up`` and ``sts`` in every cycle once their inputs have been still
for 8 cycles, and the error counters and the counter set of entry 8 at every
point where the test lets the adapter drain, and ``empty`` there too.
Ordered sets and 2h packets are matched in their own orders, because one
taken a cycle before the other may leave second. A Downstream adapter's
PERST packets must carry the state of the last 16 cycles, follow a change
within 16 cycles, and repeat exactly every 1,024 cycles when nothing else is
sent. Under traffic a due repeat may wait behind two segments, so it must
leave within 32 cycles in which the store was ready. Every adapter's 2h
repeats follow the same period and slack. A 2h that the model did not ask
for must carry the level of the last 2h sent.

Each test ends by checking that it matched at least as many items as it
sent. Each test runs on three tops: ``tb_hu_pcie`` (host adapter 8,
Downstream), ``tb_hu_pcie_up`` (device adapter 8, Upstream, names ending in
``_up``) and ``tb_hu_pcie_dn9`` (device adapter 9, Downstream, ``_dn9``).
A fourth top, ``tb_hu_pcie_pair``, joins host adapter 8 to device adapter 8
through a store model and runs ``pcie_late_pe`` only.
``pcie_nullify_seg0_beat``, ``pcie_dllp_short_open`` and
``pcie_count_backlog`` run on ``tb_hu_pcie`` alone, and
``pcie_clear_port_mid`` on ``tb_hu_pcie`` and ``tb_hu_pcie_up``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does and checks
   * - ``pcie_lengths_tx``, ``pcie_lengths_rx``
     - every TLP length in DWs from 4 to 4,128 bytes, every byte count below
       600 and the odd counts around each segment boundary, then every DLLP
       length from 1 to 252, through transmit and through receive. Each test
       first checks cut-through on a 4,128-byte TLP at full rate: its 3h is
       taken before its last port beat, and it starts at the port before its
       last 4h is sent
   * - ``pcie_nullify_tx``, ``pcie_nullify_rx``
     - a nullified TLP whose end falls in each of the 17 segments, at a random
       byte and at the segment's first and last byte (dropped whole in segment
       0, a 7h otherwise), and a 7h in place of each segment after the 3h of a
       4,128-byte TLP
   * - ``pcie_bad_tx``
     - ``in_len`` of 0 and over 4,128, a DLLP over 252 bytes, a TLP that ends
       early or runs past its length with its end in each segment, a new
       ``in_sop`` before the end, beats outside a packet, and DLLPs that end
       early or run past, each counted as Framing
   * - ``pcie_errors_rx``
     - each row of the receive error table with its counter: 4h and 7h with no
       TLP open, wrong tag and wrong index, 3h while open, a segment past the
       length, poisoned 3h (with and without a TLP open), 4h, 7h, 1h, 2h and
       DLLP, short 3h and 4h, short DLLP, Pre-Header lengths out of range,
       wrong Length of 1h, 2h and 7h, unknown PDFs,
       the lost 4h and 3h of two 278-byte TLPs, and 5h and 6h at a Downstream
       adapter
   * - ``pcie_dllp_after_nullify``
     - a DLLP right behind a 7h, a TLP dropped whole and a nullify for a bad
       index, in each direction
   * - ``pcie_cut``
     - PE cleared and entry 8 turned invalid in the middle of a TLP in each
       direction, and the output adapter's link lost in the middle of a
       receive TLP, then the rest of the old TLP and new traffic
   * - ``pcie_link_down``
     - ``link_up`` low, and at the Upstream adapter PERST# asserted by a 5h,
       with a TLP open and during receive traffic: TLPs and DLLPs dropped as
       LinkDiscard while 1h, 2h, 5h and 6h are acted on
   * - ``pcie_perst``
     - Downstream: the state sent on activation, on every change of
       ``perst_n_in`` and RST and every 1,024 cycles, nothing while PE is clear
       or entry 8 is invalid, and the repeat under traffic. Upstream: 5h, 6h,
       PE clear, Sleep and a 6h in Sleep, with ``perst_n_in`` ignored and
       ``sts.perst`` following PERST#
   * - ``pcie_os_ei``
     - ordered sets and electrical idle both ways beside TLP traffic, with
       LTSSM changes read back through ``sts``
   * - ``pcie_random_1``, ``pcie_random_2``
     - random TLPs, DLLPs, nullified TLPs, ordered sets and idle changes both
       ways at once, with the store ready 50% and 30% of cycles. The crossbar
       starts with 40 TLPs of 278 bytes at full rate, which the receive side
       drains in ten cycles for every nine beats, and the test ends with a
       run of two-beat TLPs from the far side, after each of which the port
       spends a cycle, so the output buffer fills whatever the random streams
       do. Each test must see ``in_ready`` fall and the crossbar run out of
       room, and prints how many cycles the crossbar waited
   * - ``pcie_throughput``
     - 278-byte TLPs and one 8-byte DLLP per four TLPs in both directions at
       once with the store always ready and the crossbar at full rate. Each
       direction must move at least 17.8 bytes per cycle of data link layer
       bytes over 20,000 cycles, and the test prints both figures
   * - ``pcie_clear``
     - upstream loss with a receive TLP open, which ends it with nullify, resets
       the tag and asserts PERST#, then traffic both ways
   * - ``pcie_reset``, ``pcie_first``
     - reset in the middle of traffic both ways, and a port packet and a
       tunneled packet in the first cycle after reset, both dropped as NoPath
       since PE is clear
   * - ``pcie_tag_hold``
     - PE cleared and entry 8 turned invalid while a TLP's 3h waits behind a
       store that holds an ordered set and a DLLP, and again with the
       adapter active before the rest of that TLP arrives. Nothing of the TLP
       may leave, and the next TLP must carry the tag the model gives it
       after taking the dropped 3h back
   * - ``pcie_os_stream``
     - an unbroken stream of ordered sets beside 278-byte TLPs with the store
       ready half the time. Between the 10th and the 50th TLP, control
       packets and segments must leave strictly in turn, and the test prints
       both counts
   * - ``pcie_nullify_seg0_beat``
     - TLPs of 253 to 256 bytes nullified in their last beat, and a 600-byte
       TLP cut to the same sizes, each followed by a 100-byte TLP. Nothing of
       the first may leave, and the 100-byte TLP must carry its tag
   * - ``pcie_dllp_short_open``
     - a DLLP 3h shorter than its Pre-Header while a TLP is open, which ends
       the TLP with nullify and counts one Framing, then a 50-byte TLP
   * - ``pcie_clear_port_mid``
     - upstream loss after the port has sent four beats of a 1,000-byte TLP,
       with the port silent after it. ``empty`` must be high within 300
       cycles, and a new TLP from the port must then pass
   * - ``pcie_count_backlog``
     - PE clear, 400 one-beat DLLPs from the port and 400 one-beat packets
       from the crossbar, each back to back and at the same time, so both
       halves count NoPath in every cycle. All 800 counts must arrive, and
       the port must see ``in_ready`` low while the backlog is full
   * - ``pcie_port_stop``
     - the port stops inside a packet for ``link_up`` low or, at the
       Upstream adapter, PERST# asserted by a 5h: a 1,000-byte TLP after 1,
       8, 16 and 31 beats, a 4,128-byte TLP after 63 beats (every segment so
       far complete) and a 200-byte DLLP after 3 beats. After 8 beats and
       after 31 the port sends the rest from the stop cycle on, which must
       be dropped. What leaves must match the model, ``empty`` must be high
       with the port silent and no count may change, and a new TLP and DLLP
       must pass once the link is back or PERST# released. At a Downstream
       adapter ``perst_n_in`` falls in the middle of the packet instead and
       must not stop it
   * - ``pcie_clear_port_stream``
     - upstream loss, then ``link_up`` low, after the port has sent seven
       beats of a 4,000-byte TLP, with the port streaming the rest back to
       back. Once the model expects nothing more, ``empty`` must be high
       within 16 cycles (8 to settle and up to 8 for a cut segment to be
       discarded) and stay high while the rest streams. A new TLP and DLLP
       must then pass
   * - ``pcie_late_pe``
     - on the pair, PE set first at the host, then 300 cycles later at the
       device, and the other way round. The early side's activation 2h and
       PERST packet must be dropped as NoPath at the late side, which must
       then show the early port's ``ei_in`` and ``perst_n_in`` within 1,056
       cycles of its own PE. Later changes each way must arrive within 32
       cycles


Two-router tests
================

The testbench in ``dv/sys`` (``hu_sys_tb``) holds both builds in one
simulation. Port 0 of the host build is cabled to the upstream port of the
device build through a model of the two logical layers (``hu_sys_link``).
Each direction of the cable takes the sender's transmit stream and packs
its packets again onto the receiver's stream under the spacing rule, with
random idle DWs and a transmit ready that can be throttled. The credit
records of each router go to the other router's ``crec_in`` a few cycles
later, and both ends see one link state. A ``lr_req`` from either router
puts both ends through Link Recovery. The cable first stops taking packets,
drops a packet that was cut in the middle and delivers everything else it
holds, and only then raises ``link_recovery``. The cable can flip one or two
header bits of a packet, lose a packet whole (and then asks for Recovery
itself, because the sender's credit for it is gone), and be unplugged and
plugged at any cycle.

The cable waits for both senders to reach a packet boundary before the
Recovery that follows a lost packet, so a directed loss of two packets
loses those two and nothing else.

The CM sits on the host interface as in ``top``, with its AXI4 memory, and
reaches the device router with route string 01h. Every register it reads
is checked against a reference model of the router that answers, and a
request to the device must also be forwarded to port 0 by the host model.
USB3 items go in at host ``u0`` and device ``u0``. Each direction keeps the
items sent in order, and an item that comes out must equal the next one
sent or a later one. The items it skips count as discarded, which only the
fault and unplug tests allow, and an item that equals none was cut or
spliced. The one exception is the item that the device's USB3 adapter is
handing to its link when a cable pull clears the device. The clear ends it
with a zero beat, so an item made of whole beats of a discarded item and a
zero beat is taken as that item, once per pull. The fault tests then
balance USB3 segments against the counters of both routers. Every segment
sent must be in a delivered item, discarded by the reassembly (Framing),
dropped for its header (HecDropped), discarded by the sending egress in
Recovery (LinkDiscard) or lost by the cable.
HecCorrected and HecDropped must equal the cable's own count of one-bit
and two-bit faults, and LinkDiscard its count of packets cut by Recovery.

Events reach the CM from both routers, each carrying its own route string
and numbered by its own router, so the CM keeps one sequence number per
route string. An event with the last number of its router is a copy, and a
new event must have that router's next number. The CM forgets the device's
number when it enumerates the device. The host's port 1 and the device's
ports 1 and 2 have no partner, but a test can raise their ``link_up`` to
plug them in. The event tests predict every Hot Plug Event and error
Notification of a router with its model, sequence number included, and
compare the events the CM takes in order per router. A copy must equal the
newest event of its router. The CM can hold back its acknowledgements to
one router, and a resend must then follow the one before it by the
router's Notification Timeout, within 16 cycles.

PCIe port models (``hu_sys_pcie``) sit on host ``pe0`` (the root port),
device ``pe0`` (the upstream port of the dock's switch) and device ``pe1``,
which has no path and must receive nothing. They send packets back to back
unless a test asks for idle cycles between packets or inside a TLP. TLPs and DLLPs are checked like USB3
items, and a TLP that arrives nullified stands for one that the tunnel
lost, which only the loss tests allow. A DLLP never arrives nullified.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does and checks
     - Status
   * - ``sys.enum``
     - Hot Plug Event of the plug at the host, both router spaces and capability chains, the basic registers of every adapter of both builds against the adapter tables, the device enumerated through the host, and an EvErrConn from the device for a route through its port 1, which is down
     - listed
   * - ``sys.usb3``
     - the USB3 tunnel set up in the documented order (host entries, device entries, then Path Enable and Valid on the host adapter and on the device adapter), 40 items each way with data packets of 20 to 1044 bytes, each with its Data Length in the DPH and backpressure on both links, every item delivered in order, then Path Enable cleared and remote termination withdrawn at both ends
     - listed
   * - ``sys.hec_faults``
     - 120 items each way while 6% of the USB3 packets on the cable take a one-bit header fault, 3% a two-bit fault and 1% are lost, then 10 items with no faults that must all arrive, and the balance above in both directions
     - listed
   * - ``sys.hec_single``
     - as ``sys.hec_faults`` with one-bit faults only, so every item must arrive and no Recovery happens
     - listed
   * - ``sys.unplug``
     - cable pulled while a packet is halfway onto the device's receive stream with the tunnel loaded both ways: the device clear (``disconnect_clear``) within 300 cycles, remote termination withdrawn at both ends, the host's unplug and plug Hot Plug Events, the device read back at its defaults in Uninitialized Plugged before it is enumerated again, the host's path from port 0 gone, then the tunnel set up again and 20 items each way delivered
     - listed
   * - ``sys.unplug_usb3_out``
     - as ``sys.unplug``, with the cable pulled while the device's USB3 adapter is handing an item to its link with at least six beats to go: that item is cut by the device clear and ended with a zero beat
     - listed
   * - ``sys.pcie``
     - the PCIe path each way and PE on both adapters with the ports in electrical idle, PERST# released at the device, both ports out of electrical idle and then TS1 and TS2 sets both ways in order, then 80 TLPs and DLLPs each way (TLPs of 4 to 4,128 bytes) all delivered whole and in order, with no new NoPath, Framing or LinkDiscard at either PCIe adapter
     - listed
   * - ``sys.pcie_gaps``
     - as ``sys.pcie`` with one idle cycle between packets and ``in_valid`` low before 30% of the beats after the first of a TLP
     - listed
   * - ``sys.perst_load``
     - 278-byte TLPs and a DLLP per four TLPs both ways at full load, then PERST# asserted at the host adapter: PERST# asserted at the device, the device's port in reset while the host keeps sending for 2,000 cycles, then released, both ports train again and 30 packets each way all arrive
     - listed
   * - ``sys.seg_loss_pairs``
     - for each pair of consecutive TLP segments (3h, 4h or 7h) on the cable toward the device in a round of six TLPs of 1 to 4 segments, a round in which the cable loses exactly that pair: every TLP without a lost segment arrives whole, the others arrive nullified or not at all, nothing arrives spliced, and a TLP after the round arrives whole
     - listed
   * - ``sys.unplug_tlp``
     - cable pulled while a TLP segment is halfway onto the device's receive stream under load both ways: PERST# asserted at the device and both tunnels down, unplug and plug Hot Plug Events, the device enumerated again and the PCIe path set up anew, PERST# released by the host adapter's periodic PERST state, training, then 20 packets each way all arrive
     - listed
   * - ``sys.events``
     - the device's first Hot Plug Event (plug of port 1) numbered 0 like the host's plug of port 0 before it, then three rounds in which the host's port 1 and one device port change in the same cycle, so that both routers' events 1, 2 and 3 meet at the CM, then a read past router space at each router, answered at once by EvErrAddr numbered 0 after the wrap, and one more round. Every event matches its router's model and no copy comes while every event is acknowledged at once
     - listed
   * - ``sys.event_retry``
     - Notification Timeout 2 at the host and 4 at the device. Both routers' Hot Plug Events numbered 1 are held unacknowledged for 3,300 cycles, so the host sends its event at least six times 512 cycles apart and the device at least three times 1,024 cycles apart. The host's is then acknowledged and its copies stop, while the device goes on until its own is acknowledged. Then the device's EvErrAddr numbered 2 is held and sent again while the host's EvErrAddr numbered 2 is answered and acknowledged, and both routers' unplug events are numbered 3. At most one copy may follow a release
     - listed
   * - ``sys.event_reenum``
     - two EvErrAddr from the device (0 and 1) and a host plug, then the cable pulled and plugged again: the host's unplug and plug events (2 and 3), the device enumerated again, and its next events, plugs of ports 1 and 2, numbered 0 and 1 again, the first in the same cycle as the host's event 0 after its wrap
     - listed
   * - ``sys.pcie_rate``
     - 278-byte TLPs (sequence number, four-DW header, 256 payload bytes and LCRC) with a 6-byte Ack DLLP (four bytes and CRC) after every four, from host ``pe0`` and device ``pe0`` at once with each port's queue two packets deep, beside 1,044-byte USB3 data packets both ways as fast as the USB3 ports take them. After 3,000 cycles the bytes of packets delivered whole at each receiving PCIe port are counted over 20,000 cycles and must reach 17.8 per cycle. Every packet arrives and is checked end to end, no PCIe adapter counts a drop and the USB3 segments balance. The test prints the USB3 rate, the cable's use and, from debits and ADD records at the pins, how often each lane egress lacked credit for the PCIe HopID. ``+usb3_gbps=N`` sends one USB3 data packet per N Gb/s period instead, and a negative N none. ``+adapter_cells`` and ``+lane_cells`` set the PCIe paths' allocations (8 and 16), and ``+cable_full=1`` takes the 80 Gb/s pacing off the cable
     - listed as known
   * - ``sys.pcie_rate_usb3_10g``
     - as ``sys.pcie_rate`` with one USB3 data packet each way every 376 cycles (10 Gb/s)
     - listed as known
   * - ``sys.pcie_rate_no_usb3``
     - as ``sys.pcie_rate`` with no USB3 traffic
     - listed
   * - ``sys.pcie_rate_usb3_10g_unpaced``
     - as ``sys.pcie_rate_usb3_10g`` with the cable unpaced, so that the routers rather than the cable set the rate
     - listed

=====================================
Huahine-USB4 interface specification
=====================================

Huahine-USB4 is the transport and configuration layers of a USB4 version 2
router. Packets arrive on 256-bit lane streams from a logical layer, on a
USB3 link, on internal PCIe ports and, in the host build, on AXI4
descriptor rings. Each adapter
that carries traffic checks its packets, looks up the path table, stores
them in its own packet buffer and offers them to one shared crossbar, which
sends them to the egress adapter of the path. Control packets on HopID 0 go
to the control unit, which reads and writes the configuration spaces and
sends responses and notifications. Everything runs on one clock.

This document is what verification works from. A field that the reference
document "USB4 v2 configuration space and tunneling" gives is implemented
exactly as given and cited by section. Everything marked *own* is this
router's own choice and is not the standard's.

Builds and adapters
===================

Two builds come from one source. They differ only in which adapters exist.

=======  ==========================================  ==========================================
Adapter  Host build (``hu_host_router``)             Device build (``hu_device_router``)
=======  ==========================================  ==========================================
0        Control unit                                Control unit
1        USB4 port 0, Lane 0                         USB4 port 0 (upstream), Lane 0
2        USB4 port 0, Lane 1                         USB4 port 0 (upstream), Lane 1
3        USB4 port 1, Lane 0                         USB4 port 1 (downstream), Lane 0
4        USB4 port 1, Lane 1                         USB4 port 1 (downstream), Lane 1
5        Host interface adapter (HIA)                USB4 port 2 (downstream), Lane 0
6        Downstream USB3 adapter (``u0``)            USB4 port 2 (downstream), Lane 1
7        Downstream USB3 adapter (``u1``)            Upstream USB3 adapter (``u0``)
8        Downstream PCIe adapter (``pe0``)           Upstream PCIe adapter (``pe0``)
9        none                                        Downstream PCIe adapter (``pe1``)
=======  ==========================================  ==========================================

Max Adapter is 8 in the host build and 9 in the device build. The Upstream
Adapter is 5 in the host build and 1 in the device build, so both USB4 ports
of the host build are downstream ports. Lanes are always bonded. A USB4 port
carries one stream on its Lane 0 adapter, and the Lane 1 adapter exists in
configuration space only, with no path table and no buffer.

The adapters with a crossbar port are the control unit, the Lane 0 adapters
and the protocol adapters, seven in each build (0, 1, 3, 5, 6, 7 and 8 in
the host build, 0, 1, 3, 5, 7, 8 and 9 in the device build).
Adapters with a path table are the Lane 0 adapters and the protocol
adapters.

=====================================  ===========  =====================
Buffer figure                          Value        Where
=====================================  ===========  =====================
Cells per Lane 0 adapter               128          one cell holds one packet of up to 256 payload bytes (32 KiB in all)
Non-flow-controlled reserve (HopID 0)  4 cells      Lane 0 adapters
Shared pool                            32 cells     Lane 0 adapters
Cells per protocol adapter store       16           HIA, USB3 and PCIe adapters
Cells of the control unit store        16           adapter 0
Lane egress output buffer              32 beats     internal beats
Protocol egress output buffer          16 beats     HIA and USB3 adapters, internal beats
PCIe egress output buffer              24 beats     PCIe adapters, internal beats
USB3 data packet, largest carried      1044 bytes   16-byte DPH, 1024 data bytes, 4-byte CRC
PCIe TLP, largest carried              4128 bytes   see PCIe tunneling
=====================================  ===========  =====================

The CM must keep the sum of Path Credits Allocated over the paths of a Lane
0 adapter at or below 92 (128 cells less the reserve and the pool). The
router does not check this. It never grants the partner more than 92
dedicated cells in all (see Credits, Committed cells), so an excess shows
up as a raise that waits for room. Within the rule, a raise waits only for
cells that the partner holds or can still fill on an allocation it has not
yet seen replaced, and for a cut path that the partner leaves idle at most
until its RELEASE (see Credits, Release of a replaced allocation).

Ports
=====

Both tops have flat ports. All inputs are sampled and all outputs change on
the rising edge of ``clk``. A signal called ``valid`` with a ``ready``
beside it transfers a beat in every cycle where both are high.

Common ports
------------

=================  =====  =====  =============================================
Port               Dir    Bits   Meaning
=================  =====  =====  =============================================
``clk``            in     1      The only clock, 450 MHz target
``rst``            in     1      Synchronous reset, active high
=================  =====  =====  =============================================

USB4 ports
----------

Port ``p<n>`` is USB4 port n: ``p0`` and ``p1`` in the host build, ``p0``
(upstream), ``p1`` and ``p2`` in the device build. Port n uses adapters
2n+1 (Lane 0) and 2n+2 (Lane 1).

=========================  =====  =====  ==============================================
Port                       Dir    Bits   Meaning
=========================  =====  =====  ==============================================
``p<n>_rx_valid``          in     1      Receive beat present (no ready)
``p<n>_rx_sop``            in     1      A packet starts in this beat
``p<n>_rx_sop_dw``         in     3      DW of the start (the header), read with ``sop``
``p<n>_rx_eop``            in     1      A packet ends in this beat
``p<n>_rx_eop_dw``         in     3      Last DW of the packet that ends, read with ``eop``
``p<n>_rx_data``           in     256    Beat, DW k in bits 32k+31:32k
``p<n>_tx_valid``          out    1      Transmit beat present
``p<n>_tx_ready``          in     1      Logical layer takes the beat
``p<n>_tx_sop``            out    1      A packet starts in this beat
``p<n>_tx_sop_dw``         out    3      DW of the start, read with ``sop``
``p<n>_tx_eop``            out    1      A packet ends in this beat
``p<n>_tx_eop_dw``         out    3      Last DW of the packet that ends, read with ``eop``
``p<n>_tx_data``           out    256    Beat, same layout as receive
``p<n>_tx_poison``         out    1      With ``eop``: the logical layer must drop the packet that ends on the link
``p<n>_crec_in_valid``     in     1      Credit record from the partner's receiver
``p<n>_crec_in``           in     26     The record (``crec_t``)
``p<n>_crec_out_valid``    out    1      Credit record for the partner's sender
``p<n>_crec_out``          out    26     The record (``crec_t``)
``p<n>_link_up``           in     1      Link is up
``p<n>_link_recovery``     in     1      Link is in Link Recovery (only meaningful while ``link_up`` is high)
``p<n>_lr_req``            out    1      One-cycle pulse, request Link Recovery
``p<n>_lane_disable``      out    1      Lane Disable bit of the Lane 0 adapter
=========================  =====  =====  ==============================================

USB3 ports
----------

Port ``u<n>`` is a USB3 adapter: host ``u0`` is adapter 6 and ``u1`` is
adapter 7 (both downstream), device ``u0`` is adapter 7 (upstream).

=========================  =====  =====  ==============================================
Port                       Dir    Bits   Meaning
=========================  =====  =====  ==============================================
``u<n>_in_valid``          in     1      Item beat from the USB3 link
``u<n>_in_ready``          out    1      Router takes the beat
``u<n>_in_sop``            in     1      First beat of an item
``u<n>_in_eop``            in     1      Last beat of an item
``u<n>_in_kind``           in     4      Item kind, valid on sop (see the USB3 section)
``u<n>_in_data``           in     256    Item bytes, byte 4k+j at bits 32k+31-8j : 32k+24-8j
``u<n>_in_bytes``          in     6      Valid bytes on this beat, 1 to 32 (32 on every beat but the last)
``u<n>_out_*``             out    as in  The same seven signals, router to USB3 link (``ready`` is an input)
``u<n>_remote_term``       out    1      Remote termination presented to the USB3 link
=========================  =====  =====  ==============================================

PCIe ports
----------

Port ``pe<n>`` is the internal PCIe port of a PCIe adapter: host ``pe0`` is
adapter 8 (Downstream), device ``pe0`` is adapter 8 (Upstream) and device
``pe1`` is adapter 9 (Downstream). Bytes are ordered as on the USB3 ports,
byte 4k+j at bits 32k+31-8j to 32k+24-8j. A packet starts at byte 0 of a
beat, and every beat but its last is full. Only the direction from the port
has a ready. A data link layer receiver takes packets at line rate, so the
port must take every ``out`` beat and ordered set in the cycle it is
presented, and a port in reset or retraining can never hold the adapter up.

==========================  =====  =====  ==================================================
Port                        Dir    Bits   Meaning
==========================  =====  =====  ==================================================
``pe<n>_in_valid``          in     1      Beat of a TLP or DLLP from the port
``pe<n>_in_ready``          out    1      Router takes the beat
``pe<n>_in_sop``            in     1      First beat of a packet
``pe<n>_in_eop``            in     1      Last beat of a packet
``pe<n>_in_kind``           in     1      0 TLP, 1 DLLP, read with ``sop``
``pe<n>_in_len``            in     13     Byte length of the packet, read with ``sop``
``pe<n>_in_data``           in     256    Packet bytes
``pe<n>_in_last``           in     5      Index of the last valid byte of the beat, read with ``eop``
``pe<n>_in_nullify``        in     1      With ``eop`` of a TLP: the TLP is nullified
``pe<n>_out_*``             out    as in  The same eight signals without ``ready``, router to port
``pe<n>_os_in_valid``       in     1      Ordered set from the port
``pe<n>_os_in_ready``       out    1      Router takes the ordered set
``pe<n>_os_in_data``        in     128    The 16 bytes of a TS1, TS2 or EIOS
``pe<n>_os_out_valid``      out    1      One-cycle pulse per ordered set to the port (no ready)
``pe<n>_os_out_data``       out    128    The 16 bytes, read with ``os_out_valid``
``pe<n>_ei_in``             in     1      Level: the port's transmitter is in electrical idle
``pe<n>_ei_out``            out    1      Level: the far end is in electrical idle (1 from reset and while PE is clear)
``pe<n>_ltssm``             in     5      The port's LTSSM state in the port's own encoding, read by the CM only
``pe<n>_link_up``           in     1      The port's data link is up
``pe<n>_tunnel_up``         out    1      PE set, entry 8 valid and the link of its Output Adapter up
``pe<n>_perst_n_in``        in     1      PERST# from the platform, active low (Downstream adapter only)
``pe<n>_perst_n_out``       out    1      PERST# to the port, active low (Upstream adapter only, high in a Downstream one)
==========================  =====  =====  ==================================================

``in_valid`` may be low between the start and end of a TLP, and so may
``out_valid``. The ordered set fields hold byte 4k+j at bits 32k+31-8j of
the 128-bit field.

Host interface ports
--------------------

The host build has an AXI4 master with 64-bit addresses, 4-bit IDs and
256-bit data, an AXI4-Lite register slave with 12-bit addresses and 32-bit
data, and one interrupt. Their use is given in the host interface adapter
section.

========================  =====  =====  ==============================
Port                      Dir    Bits   Channel
========================  =====  =====  ==============================
``m_axi_arvalid``         out    1      AXI4 read address
``m_axi_arready``         in     1      AXI4 read address
``m_axi_arid``            out    4      AXI4 read address
``m_axi_araddr``          out    64     AXI4 read address
``m_axi_arlen``           out    8      AXI4 read address
``m_axi_arsize``          out    3      AXI4 read address
``m_axi_arburst``         out    2      AXI4 read address
``m_axi_rvalid``          in     1      AXI4 read data
``m_axi_rready``          out    1      AXI4 read data
``m_axi_rid``             in     4      AXI4 read data
``m_axi_rdata``           in     256    AXI4 read data
``m_axi_rresp``           in     2      AXI4 read data
``m_axi_rlast``           in     1      AXI4 read data
``m_axi_awvalid``         out    1      AXI4 write address
``m_axi_awready``         in     1      AXI4 write address
``m_axi_awid``            out    4      AXI4 write address
``m_axi_awaddr``          out    64     AXI4 write address
``m_axi_awlen``           out    8      AXI4 write address
``m_axi_awsize``          out    3      AXI4 write address
``m_axi_awburst``         out    2      AXI4 write address
``m_axi_wvalid``          out    1      AXI4 write data
``m_axi_wready``          in     1      AXI4 write data
``m_axi_wdata``           out    256    AXI4 write data
``m_axi_wstrb``           out    32     AXI4 write data
``m_axi_wlast``           out    1      AXI4 write data
``m_axi_bvalid``          in     1      AXI4 write response
``m_axi_bready``          out    1      AXI4 write response
``m_axi_bid``             in     4      AXI4 write response
``m_axi_bresp``           in     2      AXI4 write response
``s_axil_awvalid``        in     1      AXI4-Lite write address
``s_axil_awready``        out    1      AXI4-Lite write address
``s_axil_awaddr``         in     12     AXI4-Lite write address
``s_axil_wvalid``         in     1      AXI4-Lite write data
``s_axil_wready``         out    1      AXI4-Lite write data
``s_axil_wdata``          in     32     AXI4-Lite write data
``s_axil_wstrb``          in     4      AXI4-Lite write data
``s_axil_bvalid``         out    1      AXI4-Lite write response
``s_axil_bready``         in     1      AXI4-Lite write response
``s_axil_bresp``          out    2      AXI4-Lite write response
``s_axil_arvalid``        in     1      AXI4-Lite read address
``s_axil_arready``        out    1      AXI4-Lite read address
``s_axil_araddr``         in     12     AXI4-Lite read address
``s_axil_rvalid``         out    1      AXI4-Lite read data
``s_axil_rready``         in     1      AXI4-Lite read data
``s_axil_rdata``          out    32     AXI4-Lite read data
``s_axil_rresp``          out    2      AXI4-Lite read data
``irq``                   out    1      Interrupt, level
========================  =====  =====  ==============================

Sleep ports
-----------

Both builds have these two ports.

=================  =====  =====  =============================================
Port               Dir    Bits   Meaning
=================  =====  =====  =============================================
``wake``           in     1      Wake event, taken while the router is in Sleep
``sleep_ready``    out    1      The router is in Sleep (same as Sleep Ready in ROUTER_CS_6)
=================  =====  =====  =============================================

Clock and reset
===============

There is one clock domain, so a reset of the domain is a reset of the whole
router. ``rst`` is synchronous and active high. While ``rst`` is high:

* every ready output (``u<n>_in_ready``, ``pe<n>_in_ready``,
  ``pe<n>_os_in_ready``, ``m_axi_rready``, ``m_axi_bready``,
  ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``) is low, and
  every valid output, ``lr_req``, ``irq`` and ``sleep_ready`` is low;
* ``pe<n>_perst_n_out`` of an Upstream PCIe adapter is low, ``pe<n>_ei_out``
  is high and ``pe<n>_tunnel_up`` is low;
* lane receive inputs, credit records and ``wake`` are ignored;
* every register of every configuration space takes its reset value, every
  path is invalid, every packet store, output buffer and reassembly buffer
  is empty, credit state is cleared (not synced) and no notification is
  pending.

The first cycle after ``rst`` falls accepts a transfer on every port. A
packet whose first beat arrives on a lane in that cycle is handled like any
other, and ``u<n>_in_ready`` and the AXI4-Lite ready outputs may be high in
that cycle. A lane whose ``link_up`` is high in that cycle counts as having
just come up, so it starts the credit resynchronization at once. Nothing in
the router relies on initial values.

``rst`` is also the reset of the AXI4 master and AXI4-Lite slave
interfaces, so the interconnect resets its side of both with the router and
no response to a transaction from before the reset reaches the router.

Every output named in the first two items above is combinational from
``rst``. Each is its unit's output gated with ``rst`` in the top
(``hu_host_router``, ``hu_device_router``), so it takes its reset value in
the cycle in which ``rst`` rises and follows its unit again from the first
cycle after ``rst`` falls. The units' own registers clear only at the end of
the first reset cycle, so without the gate a valid could be high in that
cycle, and a logical layer that holds ``tx_ready`` high would take a beat
that the reset then forgets. ``m_axi_rready`` and ``m_axi_bready`` are high
in every cycle outside reset.

Inside the router neither a ready nor a valid is gated by the reset. Every
unit shares ``rst``, so a sender's valid is low from the second reset cycle
on, and each receiving unit's checker asserts this from then (the first
reset cycle still shows the state from before it). A transfer between units
in the first reset cycle is lost with the reset.

Design note: timing budget between units (*own*). The router is laid out
unit by unit (``pnr/README.rst``), so a path from one unit into another is
checked in two halves, and the halves add up only under one boundary rule.
Every unit input may arrive as late as 733 ps after the clock edge (a third
of the 2222 ps cycle, 733.26 ps exactly). Every unit output that another
unit reads must arrive by 633 ps: the receiving unit's 733 ps less 100 ps
for the wire between the two units. In the constraints that is an output
delay of the period less the receiving unit's input arrival, plus the wire
allowance, less the 50 ps setup uncertainty, which the check at an output
already takes off and the receiving unit counts once for the whole path:
2222 - 733.26 + 100 - 50 = 1538.74 ps. For hold, an output must not change
before 10 ps, the earliest any unit input is assumed to change (output
minimum delay 15 - 10 = 5 ps, the hold uncertainty less that 10 ps). So a
combinational path from a unit input to an output that another unit reads
always misses, by at least 100 ps, and one side of every such path must
register it. Outputs that only the router's own outputs read keep the
router's budget of 733 ps outside, and outputs that nothing reads are not
timed. The clock is taken to reach every unit's clock port at the same time.

Streams
=======

Lane stream
-----------

On the lane stream packets are packed at DW granularity. A packet is its
transport header followed by its payload, padded with zero bytes to a whole
DW, so a packet of L payload bytes has 1 + ceil(L/4) DWs, and it occupies
consecutive DWs of consecutive beats. DW k of a beat occupies bits
32k+31:32k, and byte 0 of a DW is its bits 31:24, so payload byte 4m+j
(payload DW m) sits at bits 31-8j:24-8j of the DW that holds payload DW m.
For example, a packet that starts in DW 6 has its header in DW 6, payload
bytes 0 to 3 in DW 7 (byte 0 in bits 255:248 of the beat), and payload
bytes 4 to 7 in DW 0 of the next beat.

Each beat with ``valid`` high carries at most one start and at most one
end:

=========  ==========================================================
Signal     Meaning
=========  ==========================================================
``sop``    a packet starts in this beat, its header in DW ``sop_dw``
``eop``    a packet ends in this beat, its last DW in DW ``eop_dw``
=========  ==========================================================

The DWs of a beat belong to packets as follows. A packet is open from its
start until its end.

==================================  ====================================================
Beat                                DWs
==================================  ====================================================
neither ``sop`` nor ``eop``         all eight continue the open packet
``eop`` only                        0 to ``eop_dw`` end the open packet, the rest are idle
``sop`` only                        ``sop_dw`` to 7 start a packet, those before are idle
``sop`` and ``eop``,                0 to ``eop_dw`` end the open packet, ``sop_dw`` to 7
``eop_dw`` below ``sop_dw``         start the next one, those between are idle
``sop`` and ``eop``,                a packet of one beat in ``sop_dw`` to ``eop_dw``,
``eop_dw`` at or above ``sop_dw``   the rest are idle
==================================  ====================================================

A packet that is still open when a beat with ``sop`` arrives and that beat
holds no end for it (the last row, or ``sop`` only) ends early at the end of
the previous beat (see Ingress). An end that belongs to no open packet
(``eop_dw`` below ``sop_dw`` with no packet open) is ignored and not
counted. A stream that starts every packet in
DW 0 of a new beat, with ``eop_dw`` giving its last DW, is a legal special
case of this format in both directions.

Receive
~~~~~~~

The receive side has no ready. Once a packet starts, its beats arrive on
consecutive cycles. Receive beats count only while ``link_up`` is high and
``link_recovery`` is low.

The logical layer keeps receive starts apart by the internal size of the
earlier packet (the spacing rule). A start in cycle t whose header passes
the HEC check (zero syndrome or corrected) with a Length of L bytes has
D = ceil(L/4) payload DWs and takes B = max(1, ceil((D-1)/8)) internal
beats, and the next start must come in cycle t + B or later. So a 64-byte
payload (D = 16, 17 DWs on the lane) allows the next start two cycles
later, which a packed stream meets at 2.125 beats a packet, and a 69-byte
payload (D = 18, B = 3) needs three cycles, although its 19 DWs take
only 2.375 beats. A start whose header fails the HEC check opens no window
and leaves the earlier window in force. A start that comes sooner is an
overrun: that packet is dropped whole and counted (see Ingress), and the
earlier packet is not affected. An overrun start still opens its own window
from its own Length.

Transmit
~~~~~~~~

The transmit side has a ready, and a beat is taken in a cycle where
``tx_valid`` and ``tx_ready`` are both high. The router packs its output: a
packet starts in the DW right after the previous packet's last DW when it is
ready by the time that beat is built, unless that beat already holds a start
or the packet would end in a beat that already holds an end, and then it
starts in DW 0 of a later beat. A packet that is not ready in time starts in
DW 0 of the first beat built after it is. Idle DWs are sent as zero, and
``tx_valid`` may be low between two beats of a packet. ``tx_poison`` is
read with ``eop`` and applies to the packet that ends in that beat. The
logical layer drops a poisoned packet on the link, so it never reaches the
partner's receiver.

The router presents transmit beats only while ``link_up`` is high and
``link_recovery`` is low. Once ``tx_valid`` is high, the beat stays
unchanged until ``tx_ready`` takes it, with two exceptions: the beat is
withdrawn in the cycle ``link_up`` falls or ``link_recovery`` rises,
because the logical layer takes nothing more then. A packet interrupted that
way is not continued (see Credits), so the first beat the logical layer sees
after Recovery starts a packet with no packet open, and the interrupted
packet never gets an end. A packet whose start was in the withdrawn beat was
not handed over: after Recovery it is sent whole from its header. On
upstream loss a packet whose first beat has been presented on a port that
stays up is completed with zero DWs up to its Length and poisoned, so no
beat is withdrawn then.

Internal stream
---------------

Inside the router the header travels as a descriptor (``pkt_desc_t``)
beside the first internal beat, and the payload is beat-aligned. A packet
may also carry its first payload DW (payload bytes 0 to 3) in the
descriptor as the head DW (``head``, with ``head_valid`` set), with byte 0
in bits 31:24. Internal beat i then carries payload DWs 8i+1 to 8i+8, in
beat DWs 0 to 7, and a packet of D payload DWs takes
B = max(1, ceil((D-1)/8)) beats: one beat for payloads up to 36 bytes, two
for 37 to 68 bytes, eight for 256 bytes. Without a head DW internal beat i
carries payload DWs 8i to 8i+7 and a packet takes ceil(L/32) beats. Bytes
past Length, in the head DW and in the beats, are zero. A packet whose
payload fits the head DW (L of 4 or less) still has its one beat, of zeros.

The lane ingress always sends the head form, so a packet with a 65-byte
payload is two internal beats, where without the head DW it would be three.
The protocol adapters and the control unit may send either form, marked by
``head_valid``. In this router the USB3 segmentation, the host interface
transmit ring and the control unit (responses, notifications, Hot Plug
Events and forwarded control packets, whatever form they arrived in) send
the form without a head DW. Every egress takes both forms. The lane egress puts the head
DW right behind the header on the lane, and the other egresses move a head
DW back into the payload through one shared module (``hu_head_merge``)
before the payload reaches their own logic. ``poison`` is read on sop
(poisoned at start) and on eop (final).

The buffer keeps the head DW with the packet's descriptor, and a dequeue
grant returns the head packet's Length and form, from which the egress
counts its internal beats. Under the spacing rule an internal beat of a lane
packet is complete one lane beat after the lane beat that holds its last
DW, and the next packet's first internal beat is never ready before the
current packet's last, so the lane ingress sends one internal beat per
cycle with no buffer beyond the DWs it carries to the next beat.

Transport header
================

==========  =======  =================================================
Bits        Field    Meaning
==========  =======  =================================================
31:28       PDF      Protocol Defined Field
27          SuppID   Supplementary ID
26:23       rsvd     Zero on transmit, ignored on receive
22:16       HopID    Path on this link
15:8        Length   Payload bytes without padding, 00h = 256
7:0         HEC      CRC-8 over bits 31:8
==========  =======  =================================================

The reference ("USB4 v2 configuration space and tunneling", section 1)
lists Length at 7:0 and HEC at 15:8, and it also says that the HEC covers
bits 31:8. A check byte cannot cover itself, and with the table's order a
one-bit fault in Length would pass with a zero syndrome. Only the order
above satisfies the coverage statement, so we implement that order.

The HEC is a CRC-8 with polynomial 07h, initial value 00h, XorOut 55h, not
reflected. It is fed header bits 31 down to 8, most significant bit first.
Its check value over the ASCII string "123456789" (bytes fed most
significant bit first) is A1h. The 24 covered bits and the 8 check bits form
a code of distance 4, so each single-bit error has its own nonzero syndrome
and no two-bit error has a zero syndrome or the syndrome of a single-bit
error.

Worked headers:

======================================  ============
Header                                  DW0
======================================  ============
Read Request: PDF 1h, HopID 0, Len 10h  ``10001087h``
Write Request of 2 DWs: PDF 2h, 18h     ``2000185Eh``
USB3 header packet: PDF 3h, HopID 8,    ``30081470h``
Length 14h
USB3 Start: PDF 4h, HopID 8, Len 00h    ``4008007Bh``
======================================  ============

The syndrome is the received HEC xor the HEC computed over the received bits
31:8. A flip of bit i gives the syndrome of bit i alone, for example bit 0
gives 01h, bit 8 gives 07h, bit 16 gives 15h and bit 31 gives 0Bh.

Ingress
=======

A lane receiver checks each packet in the order below, and a drop ends the
checks for that packet. A packet of L payload bytes must have exactly
1 + ceil(L/4) DWs from its start to its end. Counters are the adapter's
error counters (see the counters space).

====  ======================================  ===========================================  ================
#     Check                                   Outcome                                      Counter
====  ======================================  ===========================================  ================
1     Syndrome zero                           accept                                       none
2     Syndrome of a single-bit error          correct the header, accept                   HecCorrected
3     Any other syndrome                      drop the packet, pulse ``lr_req``,           HecDropped
                                              no credit returned
4     HopID h (not 0), entry not valid        drop, return one credit for h at once        NoPath
5     Start inside the spacing window of the  drop the packet whole, return one credit     RxOverrun
      previous start (see Lane stream)        for h at once (none for HopID 0)
6     HopID 0                                 take a reserve cell, or drop if none free    Overflow on drop
7     HopID h, no credit class has room       drop, return one credit for h at once        Overflow
8     Accepted: the packet ends before its    record the delivered end, poison             Framing
      Length
9     Accepted: the packet runs past its      cut at its Length, poison, ignore the rest   Framing
      Length
====  ======================================  ===========================================  ================

The correction happens before the HopID is used, so a corrected bit that
turns one HopID into another delivers on the corrected (original) path, and
a corrected bit in Length sets both the spacing window and the packet's
size. The credit of an overrun is returned as for a dropped packet, because
the sender debited it and no Link Recovery follows to recount it. Checks 8
and 9 can only be seen after the cell is taken, because a lane packet is
cut-through. A packet also ends early, with the outcome of check 8, when
``link_up`` falls, ``link_recovery`` rises, a beat with ``sop`` arrives that
holds no end for it, or a cycle without ``valid`` comes before its end. Its
delivered end is then the last DW it received. DWs of a beat without
``sop`` outside a packet are ignored, and such a beat is counted once as
Framing.

Reserved header bits and SuppID are carried but not checked. Padding bytes
are discarded without a check.

A protocol adapter (USB3, PCIe or HIA) looks up its own path table in the
same way. A packet whose entry is not valid is dropped and counted as NoPath.
Instead of dropping for lack of room, the adapter holds its input back while
its store has no free cell or the packet's path already holds Path Credits
Allocated cells, so the CM must give every path of a protocol adapter at
least one cell. HopID 0 is limited only by the free cells.

Credits
=======

One credit is one buffer cell. A Lane 0 adapter's receiver grants credits
to the partner's sender, and the sender sends a flow-controlled packet only
with a credit. Path 0 (HopID 0) is not flow controlled. The rules of this
section are checked by the credit model in ``model/``, which found the
sync and allocation rules below.

Credit records
--------------

Records travel on ``crec_out`` (our receiver to the partner's sender) and
``crec_in`` (the partner's receiver to our sender), at most one per cycle,
with no ready. The logical layer carries them in link-management packets.

============  ======  ======================
Bits          Field   Meaning
============  ======  ======================
25:23         op      Record kind
22:16         hopid   HopID
15:8          count   Count or allocation
7:0           held    Cells held (SYNC only)
============  ======  ======================

===========  ===  ==============================  ======================================================
Record       op   Fields used                     Meaning
===========  ===  ==============================  ======================================================
ADD          0    hopid, count                    count cells of hopid were freed or dropped
SET          1    hopid, count                    the allocation of hopid is now count
SHARED_SET   2    count                           the shared pool is count cells, resynchronization starts
SYNC         3    hopid, count, held              allocation of hopid is count, the receiver holds held cells
SYNC_DONE    4    none                            resynchronization finished
RELEASE      5    hopid, count                    the partner can spend no allocation of hopid but the last one granted
===========  ===  ==============================  ======================================================

Fields that a record does not use are sent as zero and ignored. RELEASE is
the receiver's word to its own buffer (see Release of a replaced
allocation) and never appears on ``crec_out``.

Receiver
--------

Every packet that arrives on HopID h (h not 0) with a good or corrected
header was debited by the sender. The receiver returns exactly one credit
for it, by HopID, as part of an ADD(h, n). The credit is returned when the
packet's cell is freed (dequeue, or flush of a removed path), or at once
when the packet is dropped for no valid path or overflow. A packet dropped
for an uncorrectable header returns nothing, because the Link Recovery it
requests resynchronizes both ends.

Returns accumulate in a counter per HopID. In each cycle where no other
record is due, one ADD is sent with the whole count of one HopID, round
robin over the HopIDs whose count is nonzero. The return count of h is
the number of cells of h freed or dropped that no presented ADD has
returned yet. While the link is down no
record is sent. The link inputs are registered on the way in and the
record on the way out, so a record decided before the receiver saw the
change can still be presented in the first two cycles after ``link_up``
falls or ``link_recovery`` rises. The logical layer does not take a record
in those cycles, and nothing is lost, because the sender clears its credit
state on link down and the resynchronization that ends Recovery recounts
every cell.

The receiver classifies each arriving packet from occupancy. occ(h) is the
number of cells held by HopID h, including cells of a detached queue that
the flush has not freed yet and cells of packets that the reader still
holds. PCA(h) is Path Credits Allocated as last written, B(h) is the
allocation bound and L(h) = max(PCA(h), B(h)) the limit, both described
below, and A(h) is the allocation that the shared count is kept against.
The rules use occ(h), L(h) and A(h) as they stand at the start of the
cycle.

* HopID 0 takes a reserve cell if one of the 4 is free, or is dropped.
* Otherwise, if occ(h) < max(L(h), A(h)), the cell is dedicated.
* Otherwise, if ISE of the entry is set and shared_used < 32, the cell is
  shared.
* Otherwise the packet is dropped as overflow.

shared_used is the sum over h of max(0, occ(h) - A(h)). It grows by one
on a shared enqueue, and it shrinks by one when a cell of h is freed while
occ(h) > A(h) before the free. No class is stored per cell, so a cell
taken as shared can come back as dedicated and the other way round, and
both ends still agree once the traffic settles.

A(h) follows L(h) only where shared_used stays the same, because a change
of A(h) alone would make the counter above drift and lose pool cells for
good. At the end of a cycle that starts with occ(h) below both values, or
equal to the lower one with no packet of h admitted, A(h) takes L(h).
Otherwise a packet of h that is dedicated only because L(h) is higher
(A(h) <= occ(h) < L(h)) raises A(h) by one as it is admitted, so its cell
counts within A(h) and shared_used does not move. SYNC and SET report
the granted allocation G(h), described below.

Grants and the allocation bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

G(h) is the allocation granted to the partner: the count of the last SET
or SYNC of h presented on ``crec_out``, zero after reset and the router
clear. The partner spends the allocation it last received, and a new one
reaches it only with its SET, behind every record sent before it. B(h)
keeps an allocation that a later SET replaced for that time.

* A path change event of h that removes or sets up a path (see Path setup
  and removal) raises B(h) to G(h), if that is higher, and holds it.
* A SET or SYNC of h whose allocation is at most PCA(h) releases the hold.
  One whose allocation is above PCA(h) was formed before a later removal,
  so it raises B(h) to its allocation and holds it.
* ADD(h, n) lowers B(h) by n, not below zero, unless B(h) is held.
* RELEASE(h, n) lowers B(h) to occ(h) + n as it stands in that cycle, if
  that is lower, unless B(h) is held.
* A record of h presented while the entry of h is not valid lowers B(h)
  to occ(h) as it stands in that cycle, if that is lower, and releases the
  hold. This takes the place of the rules above, so an ADD does not take
  the same cells off again. Such a path takes no new cell, since every
  packet that arrives on it is dropped.
* Reset and the router clear set B(h) to zero and release it. A link
  going down leaves it as it is.

A record presented on ``crec_out`` in cycle t, or a RELEASE presented to
the buffer in cycle t, and a path change event that the path table
presents in cycle t all reach B(h) and L(h) in cycle t + 2, the record
first.

This keeps every packet that the partner sends within its credit
dedicated. The sender sends a dedicated packet of h only while its
outstanding count is below its allocation, and records reach it in
order. Take a packet sent while the partner still acted on an allocation
a that a later SET replaced. No ADD that we sent after that SET had
reached the partner, so all of those returns were still outstanding to
it, and the packet finds occ(h) below a less those returns. That is what
B(h) keeps, because the path change event raised it to a and held it
there until the SET, and only the ADDs sent after the SET lowered it. A
packet sent on the newest allocation finds occ(h) below that, and it is
PCA(h) or was taken into B(h) by a later event. The returns that a SYNC
folds into held are not taken off B(h), and a link that goes down leaves
B(h) as it is. Both leave B(h) higher than it needs to be until the
RELEASE that follows the SYNC, which only accepts more than the partner
will send.

A raised allocation therefore applies from the second cycle after the path
table presents the change event, well before the SET that grants it can go
out. A lowered one applies once B(h) has fallen to it and h holds no more
cells than it, and until then the receiver accepts every packet that the
partner can still send on the old one.

Release of a replaced allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ADDs bring B(h) down only as cells of h come home, and a path that the
partner leaves idle returns nothing, so on its own B(h) would keep the
cells of a cut allocation for good. Once the partner can no longer spend
any allocation of h but the last one granted, the receiver therefore tells
its buffer with RELEASE(h, n), and B(h) falls to what the partner still
holds on h.

The logical layer must deliver a record presented on ``crec_out`` to the
partner's sender, and hand our lane ingress every packet that this sender
debited before it applied the record, within 2,000 cycles while the link
stays up and out of Recovery. A cycle in which the link is up and not in
Recovery is a working cycle. The receiver counts working cycles in epochs
of 2,048. The count restarts from zero in every cycle that is not working,
at reset and at the router clear, and an epoch ends when it reaches 2,048.
Each HopID 1 to 127 is idle, young, old or due:

* A SET or SYNC of h presented on ``crec_out`` makes h young.
* At the end of an epoch a young HopID becomes old and an old one due.
* In a cycle that is not working an old HopID becomes young again.
* A path change event of h that removes or sets up a path makes h idle,
  since the SET that it owes makes h young again, and so does the pick of
  the RELEASE of h.
* Reset and the router clear make every HopID idle.

Where several apply in one cycle, reset and the clear go first, then the
path change event, then the SET or SYNC, then the pick, then the epoch and
working rules. A due HopID gets a RELEASE, picked in the
pick stage with the ADDs and SETs. A SET goes first, then a RELEASE of the
lowest due HopID, unless the record picked in the cycle before was a
RELEASE and an ADD is due. No RELEASE is picked in the two cycles after a
SET is picked, so a HopID that was due when its raise SET was picked is
young again before a RELEASE can be picked. RELEASE(h, n) carries the return count of h in
the cycle it is presented, it leaves the counter as it is, and it is
presented to the buffer alone, so ``crec_out_valid`` is low in that
cycle.

A RELEASE of h is thus presented at least 2,048 working cycles after the
last SET or SYNC of h and after the last cycle that was not working, when
every packet that the partner sent on an older allocation has arrived.
occ(h) + n is then what the partner holds on h, less the cells whose ADD is
still on its way to the partner and the packets in flight that it sent on
the newest allocation, which G(h) covers. While the link keeps working,
the RELEASE follows the SET or SYNC within 4,400 cycles, plus three cycles
for every SET picked after it, since a SET goes first and holds RELEASEs
back for two cycles. SETs are owed only for path change events and for
the parts of a raise, so the CM's writes bound that term.

Committed cells
~~~~~~~~~~~~~~~

The receiver grants no more credit than its store has cells for, however
the paths are rewritten and whatever the partner sends. K(h) = max(G(h),
B(h)) is the most cells that the partner can fill on h with the
allocations it has been granted, and the committed count C is the sum of
K(h) over HopIDs 1 to 127. A lane store has 92 dedicated cells (its 128
less the 4 reserve cells and the 32 pool cells; see Builds and adapters),
and C never exceeds 92:

* The target of h is PCA(h) if the entry of h is valid, else 0. A SET
  that lowers G(h) to its target, or keeps it, goes out as SET(h,
  target) whenever it is owed.
* A SET that raises G(h) is sent only while the room R = 92 - C is above
  zero, and carries min(target, G(h) + R). A raise that the room does not
  cover goes out in parts, a SET for each, as the room grows, and the SET
  stays owed until one carries the target. The room is a register that
  follows C: after a raise SET is picked, no other raise is picked until
  the room reflects it (see below).
* The first SET owed after a path change event of h goes out even when
  the room is zero, and then carries G(h). The event holds B(h), and only
  a SET or SYNC releases it, while the cells under B(h) may be the very
  room that the raise waits for. For example, with C = 92, a path set up
  again while the reader still holds one cell of its old path has B(h) = 1
  and G(h) = 0, and without that SET it would wait for ever.
* A SYNC never raises G(h) (see Link up and Link Recovery), a path change
  event raises B(h) only to G(h), and ADDs, RELEASEs and records of an
  invalid path only lower B(h), so nothing else raises C.

With the 32 pool cells, every packet that the partner sends within its
credit therefore finds a cell, and HopID 0 keeps its 4 reserve cells. C
falls as the cells of a cut allocation come home: after a cut from a to
a', K(h) stays a until the ADDs sent after the SET have lowered B(h) to
a', or until the RELEASE of h lowers it to the cells that the partner
still holds on h. A raise that needs the cells of a cut allocation that
the partner leaves unused therefore waits at most for that RELEASE.
Removing h gives them back sooner, since its SET(h, 0) and every later
record of it lower B(h) to the cells that the path still holds.

The buffer keeps G(h), B(h) and C from the records that the receiver
presents and from the path change events, and presents R to the receiver
as a register. A record presented in cycle t reaches G(h) at the end of
cycle t + 1 and C and R at the end of cycle t + 2, so it shows in R from
cycle t + 3. A SET of h picked in cycle t is presented in cycle t + 2 and
takes the target and G(h) of cycle t. The receiver registers R, so a
raise is picked in cycle t only if R was above zero in cycle t - 1, and
that R sizes it. Its SET shows in R from cycle t + 5, and the receiver,
which allows the room one cycle more, picks no other raise SET in cycles
t + 1 to t + 6. The receiver tells a raise from a SET that lowers or keeps
G(h) only in the stage after the pick, so it picks no SET in the cycle
right after another, and none in a cycle in which it acts on a path change
event either. ADDs go on being picked in all of these cycles, RELEASEs
from cycle t + 3, and SETs that lower or keep G(h) from cycle t + 2.

For example, a path with PCA 1 and ISE set is set up again with PCA 8
while the reader holds three of its packets, one in a dedicated cell and
two in shared ones, and the room is 7 or more. A(h) stays 1 and
shared_used keeps the two cells. The partner's SET(h, 8) leaves it
c(h) = 5, and each of the five packets it sends is dedicated and raises
A(h), to 6 with occ(h) = 8. As the reader frees its three cells, two
leave the pool and one is dedicated, and at occ(h) = 5 A(h) takes 8.
Until the reader frees those two shared cells, the partner counts them as
dedicated while the receiver still counts them in shared_used, so the
pool has two cells fewer than the partner expects.

In the other direction, HopID 11 has PCA 84 with ISE set and HopID 10 has
PCA 8 with ISE clear, both granted in full, so C = 92. The partner has
sent 116 packets on HopID 11 (84 dedicated, 32 in the pool) and 8 on
HopID 10, and the egress of both sends nothing. The CM writes PCA 1 for
HopID 10. The event raises B(10) to 8 and holds it, and the flush frees
the 8 cells and returns them by ADD ahead of SET(10, 1). The partner,
still at allocation 8, gets c(10) = 8 and sends 8 packets, each of them
dedicated since occ(10) < L(10) = 8, while A(10) stays 8. The SET
releases the hold and takes the partner to c(10) = 1 - 8 = -7, and K(10)
stays 8, so C stays 92. The CM then sets up HopID 12 with PCA 7. Its SET
is owed, but R = 0, so the partner gets no credit on HopID 12 and keeps
its packets. As the egress frees the 8 cells of HopID 10, their ADDs take
B(10) down to 0, the partner back to c(10) = 1 and C down to 85, A(10)
follows L(10) down to 1, and SET(12, 7) goes out, in parts if the cells
come home one by one. The packets of HopID 12 then find their cells.

Sender
------

The sender (``hu_lane_tx``) keeps, per output HopID h, the allocation a(h)
last granted and a signed credit c(h) = a(h) - outstanding(h), and one shared
free count S. It keeps S = 32 - sum over h of max(0, -c(h)) at all times.

==================  =========================================================
Event               Effect
==================  =========================================================
Debit of h          if c(h) > 0 the debit is dedicated, else shared (S -= 1), then c(h) -= 1
ADD(h, n)           if h is synced, S += min(n, max(0, -c(h))), then c(h) += n
Refund of h         as ADD(h, 1), and pending(h) -= 1 in every case
SET(h, a)           if h is synced, c(h) += a - a(h) and a(h) = a, then S = 32 - sum of max(0, -c)
SHARED_SET(p)       S = p, the sender enters the syncing state and no HopID is synced
SYNC(h, a, held)    only while syncing and h is not yet synced, a(h) = a and c(h) = a - (held + pending(h)), then S -= max(0, -c(h)) and h is synced
SYNC_DONE           only while syncing and every HopID 1 to 127 is synced, the sender is synced
==================  =========================================================

The crossbar may schedule a flow on HopID h when the sender is synced and
c(h) > 0 (``ded_ok``), or when its path has ESE set, the sender is synced
and S > 0 (``shared_ok``). The sender registers every event before it
applies it. A debit or refund presented in cycle t is applied at the end of
cycle t + 1, and a credit record presented in cycle t at the end of cycle
t + 2. A debit and an ADD, SET or refund of the same HopID applied in the
same cycle both apply, and the debit is shared exactly when c(h) is at or
below zero as it is applied. All of these operations commute, so the order
in which ADD and SET records of one HopID arrive does not matter.

A SET can lower c(h) under a decision that read the old value. ``ded_ok``
of h is therefore held low in cycles t + 1 and t + 2 after a SET of h is
presented in cycle t, and every ``ded_ok`` is held low in the same way after
a SHARED_SET. Without this, the debit of a decision in either cycle could
find c(h) at or below zero and be booked as shared on a flow with ESE clear.
``shared_ok`` is held low from cycle t + 1 to t + 3 after any SET, and in
cycle t + 4 too when that SET deepens an overdraft, because the change
reaches S only then. No decision can therefore spend a shared credit the
SET has taken.

pending(h) counts packets of h that were debited but whose last beat the
logical layer has not accepted. An accepted last beat is handed to the
counters in the next cycle and applied in the one after, so pending(h)
falls two cycles after ``tx_ready`` takes it. A refund comes from the
crossbar when a debited packet is refused by its buffer or loses its
ingress to another egress. A poisoned packet is dropped by the logical
layer, so the sender refunds the credit it debited (as an ADD(h, 1) to
itself) at the same time.

The sender has three states. It is unsynced after reset, when the link goes
down, in the cycle ``link_recovery`` rises and after upstream loss.
SHARED_SET takes it to syncing, and SYNC_DONE to synced. A record that does
not apply in the current state is ignored, and a refund of a HopID that is
not synced only lowers pending(h), because the next SYNC of that HopID
recomputes c(h) from pending. From the cycle the sender leaves the synced
state until it is synced again, it hands no flow-controlled packet to the
logical layer. Its output buffer keeps order, so a HopID 0 packet queued
behind one waits too.

Link up and Link Recovery
-------------------------

When the link comes up, first or at the end of Link Recovery, the receiver
sends SHARED_SET(32), then SYNC(h, a, occ(h)) for every h from 1 to 127
in order, then SYNC_DONE, where a is the lower of G(h) and the target of h
(see Receiver), and G(h) takes a. A SYNC therefore carries a lowered
target at once, and a raise that was still owed goes out as SETs after
SYNC_DONE, within the room. A SYNC that carries the target settles a SET
owed for h, and one below the target leaves it owed. A link that goes down
keeps the owed SETs. At one record per cycle the sequence takes at least
129 cycles. The return counter of h is
cleared in the cycle SYNC(h) is sent, and held is occ(h) in that same cycle,
so every cell is either in held or returned later by an ADD, never both. No
ADD is sent during the sequence. If the link goes down or enters Recovery
during the sequence, the sequence starts again at the next link up. While
``link_recovery`` is high the receiver sends no record, and its returns wait
in the counters, apart from the one record described under Receiver.

When a link goes down, the sender clears all credit state (c = 0, S = 0, not
synced) and drops its output buffer, counting each dropped packet as
LinkDiscard. The sender is unsynced from the cycle after ``link_up`` falls,
and its counters read zero from the cycle after that. It ignores every
debit, refund and record presented while the link is down, and a record
presented in the cycle before. A record is judged by ``link_up`` in its own
cycle, so one presented in the first cycle in which ``link_up`` is high
counts, and the receiver's SHARED_SET may come in that cycle. From the
cycle after ``link_up`` falls, the crossbar egress takes and discards every
packet offered to it, without credits, counted as LinkDiscard. Flows of
HopID 0 are also discarded while the link is down. A packet decided in the cycle ``link_up`` falls is sent to
the egress as usual and dropped there, also counted as LinkDiscard.

While the link is in Recovery, flows are held and not discarded, from the
cycle after ``link_recovery`` rises. A packet decided in the first Recovery
cycle waits in the egress output buffer and stays pending. The logical layer
settles everything handed to it (delivers or drops it), packets and credit
records alike, before it raises ``link_recovery``. Records are delivered in
order, and once the logical layer drops a record it delivers none that
was presented after it until Recovery has ended, because a later ADD delivered without an earlier
SET would give the partner credit on an allocation that the SET took
away. On entering Recovery the
sender discards the rest of a packet whose first beats were already handed
over, counts it as LinkDiscard, treats it as not pending (pending(h) -= 1
with no refund) and resumes at a packet boundary. Packets wholly in the
output buffer stay and remain pending, so SYNC charges them once.

Path setup and removal
----------------------

A SET of h is owed from a path change event that sets up or removes a
path of h, and goes out once the flush of its old queue has finished, with
the value and the wait for room given under Receiver. Packets of the old
path that the reader still holds may be freed later, and the SET does not
wait for them, because classification already takes a raised allocation
(see Receiver). A removal is answered by SET(h, 0), which ends the
partner's allocation. Every cell of the removed path is returned by ADD as
the flush frees it, and every packet that arrives while the path is
invalid is dropped and returned at once. These ADDs go out ahead of the
SET of the new allocation, so the partner can spend its old allocation
once more. The allocation bound keeps every such packet dedicated, and
the commitment keeps its cells (see Receiver). The sender's S can go
below zero after a SET that shrinks an allocation while packets of that
HopID are outstanding, and it then sends nothing on shared credits until
S is positive again.

If h is set up again before its SET(h, 0) has gone out, the setup raises
B(h) to the old G(h) and holds it, as for a rewrite. Once SET(h, 0) has
gone out, a packet that the partner sent on the old allocation before it
received that SET, and that arrives after h is set up again, belongs to
the removed path: B(h) has fallen to the cells that the path held, so the
packet is classified against the new allocation like any other.

A write that changes the Output Adapter, Output HopID or Path Credits
Allocated of a valid entry is a removal followed by a setup, and owes one
SET of the new allocation. Weight, ESE and ISE changes take effect at
once. The receiver acts on a path change event in the cycle after the path
table presents it, in the same cycle as the buffer and the crossbar (see
Path tables for the order against lookups).

Upstream loss
-------------

In the device build, the upstream port going down (``p0_link_up`` falling)
is upstream loss. If ``p0_link_up`` is first low in cycle t, the link
unit's loss register is high in cycle t + 1. That register drives the
router clear, and every unit that takes the clear registers it once more at
its input and acts only on its own copy, so every unit sees the clear in
cycle t + 2, the loss cycle. At the end of the loss cycle every register
returns to its reset value, every path becomes invalid, every packet store,
egress output buffer and USB3 reassembly buffer is emptied, pending
notifications are dropped and the duplicate filter is cleared, so all of
this shows from cycle t + 3. The receivers' return counters are cleared.
Nothing of this is counted, since the counters return to zero too.
``u<n>_in_ready`` does not fall for the loss, so a beat that the USB3 link
hands over up to the loss cycle is dropped with the store, and
``u<n>_remote_term`` is low from cycle t + 3 at the latest. An item that
``u<n>_out`` has begun to hand over and not finished when the clear acts
is ended with one all-zero beat that carries its end, so the USB3 link
finds its CRC wrong and drops it.

Pending notifications include the Hot Plug Events that still wait in the
link units, so no event raised before the loss is sent after it. A plug or
unplug of a downstream port in the cycle of the loss raises no event
either.

While the device build is in state 0, after reset or after upstream loss,
a downstream plug or unplug queues no Hot Plug Event. The event could only
go to the upstream adapter, which is down, and with a Notification Timeout
of 0 it would wait for an acknowledgement for ever and hold back every later
event and Sleep. The CM reads the downstream ports when it enumerates the
router anyway. If ``p0_link_up`` is first high in cycle t, the router is in
state 1 from cycle t + 2, and a downstream change first seen in cycle t + 1
or later is queued as usual.

A packet that has started on a port that stays up (its first beat has been
presented, whether or not it was taken) is completed with zero beats and
poisoned. The router then pulses ``lr_req`` on every downstream port whose
link stays up, so both ends resynchronize their dedicated and shared credits
before new paths carry traffic. The logical layer must answer ``lr_req``
with Link Recovery.

In the loss cycle every lane egress sets each c(h), a(h), pending(h) and S
to zero and leaves the synced state, as on link down, although its link
stays up and nothing is counted as LinkDiscard. The packets removed from its
output buffer are thereby written off. The packet completed with zero beats
is written off too. Its remaining beats carry no credit event, and the
logical layer drops it as poisoned, so the partner holds no cell for it. The
SYNC of the resynchronization then sets every counter from what the partner
holds. For example, with a(h) = 2 and two packets of h waiting behind a low
``tx_ready``, the loss leaves c(h) = 0 and pending(h) = 0, and SYNC(h, 2, 0)
gives c(h) = 2 again. Records and refunds that arrive between the loss and
the next SHARED_SET find no synced HopID and only lower a pending count that
is not zero.

The Recovery that answers ``lr_req`` can start while the first beat of the
completed packet still waits for ``tx_ready``. That beat is then withdrawn
like any other, and the egress drops the packet whole with the rest of its
zero DWs, along with the end of an open packet that shares the beat. Nothing
of it is sent after Recovery, because the loss has written it off and a
start of HopID h would reach the partner before SYNC_DONE. The drop is not
counted. For example, a beat that holds the end of one packet and the start
of a packet on HopID 19, and is still waiting when ``link_recovery`` rises
two cycles after the loss cycle, never reaches the logical layer, and the
first beat after Recovery starts a new packet.

All paths are gone and all buffers free within 300 cycles of upstream loss.

Crossbar and egress
===================

Each egress serves the highest Priority that has an eligible flow, and
within a level it gives the current flow Weight packets in a row (Weight 0
counts as 1) while it stays eligible, then moves round robin to the next
eligible flow. A flow is eligible when its path is valid, it has a packet
counted and it has a credit, as given above. The egress makes a decision at
most every two cycles, and a decision updates the packet count and the
credits before the next decision reads them.

The crossbar registers a path change event at its input and applies it to
the flow tables and stray counts at the end of the next cycle, the cycle in
which the buffers and the lane ingresses apply it too. A decision made up to
that cycle uses the old Weight and ESE, and its debit appears one cycle
later. For example, a flow that runs on shared credits may still be debited
in the second cycle after the event that clears its ESE, and that debit is a
valid shared debit. Enqueue events from the second cycle after a path's event
on are matched against the new entry, and the path table holds a new entry
back from lookups until then (Path setup and removal).

An ingress streams one packet at a time. A decision leaves the scheduler as
a registered request, the ingress grants it in the next cycle, and the grant
reaches the scheduler from a register a cycle after that. When several
egresses request the same ingress, it grants them round robin and the losers
refund and decide again. The ingress keeps a pointer one past the crossbar port it granted
last, and grants the first asking egress at or after the pointer, counting
ports upward and wrapping around. With egresses 0, 2 and 4 asking and the
pointer at 3, egress 4 wins and the pointer moves to 5. Only a granted packet counts toward Weight. A request that
loses or is refused gives one packet of Weight back to its flow when its
outcome arrives, whatever the egress has decided in the meantime. The
flow's next decision made after that cycle uses it without counting
toward Weight. For example, when the fourth packet of a Weight 4 turn loses
after the egress has moved on to a Weight 1 flow, the Weight 4 flow is
decided five times in its next turn if none of those loses. A buffer
refuses a request when the queue is detached, empty, or its head packet is
poisoned and complete. It discards such a head packet, counts it as
Poisoned and returns its cell. On a refusal the egress refunds the credit
it debited.

A request that an egress decided before the crossbar applied the removal of
its queue is refused too, because the queue may by then hold packets of the
path that replaced the removed one. The buffer refuses such a request if it
takes it in the cycle of the path change event or the next. The ingress
withdraws any later one from the dequeue port, even while it is presented,
and answers it as refused itself. For example, when a path whose request
waits at a busy buffer is moved from Output HopID 20 to 21, that request is
refused, the credit of HopID 20 comes back, and the path's next packet
leaves on HopID 21.

A poisoned packet that has started at the egress leaves with ``tx_poison``
set and is counted as Poisoned at the egress adapter. A packet that ends
short of its Length is completed with zero beats by the egress. The egress
rewrites the HopID to the Output HopID of the path, regenerates the HEC,
puts the header in DW0 and pads the payload with zeros to a whole DW. PDF,
SuppID and Length are carried unchanged, and reserved bits are sent as zero.

Strays
------

Each egress flow belongs to one path. The first path that becomes valid
with a given Output Adapter and Output HopID owns the flow (of two set up
in the same cycle, the one at the higher crossbar port), and a later valid
path with the same pair is a connection manager error. Packets of such a
path are strays. No flow counts them, so they take no credit and no room in
the output buffer. The crossbar keeps a count of strays for each queue of
the ingress, and the ingress asks the buffer for them itself, with the
discard flag. Each stray is streamed to its egress, discarded there and
counted as LinkDiscard, so its cell returns. The stray count of a queue
drops when its request is issued (the stray is taken), and the buffer's
answer goes to no scheduler. A stray that the buffer refuses (poisoned, or
flushed while its request waits) is therefore never refunded, because it
was never debited.

For example, when input HopID 10 of one adapter and input HopID 11 of
another both lead to Output HopID 20 of the same lane adapter, and HopID 10
was set up first, every packet that arrives on HopID 11 is discarded at that
lane adapter until the connection manager removes the path.

Stray drain
~~~~~~~~~~~

An ingress takes a stray in a cycle in which its request queue has room,
in three cases:

* The ingress is idle (no request waiting or owed an answer, no packet left
  to stream) and no egress asks it in that cycle.
* 33 cycles or more have passed since it last took a stray. The stray then
  goes ahead of every egress that asks in that cycle, and those egresses
  lose as they do to another egress.
* An egress asks it for a queue that still holds strays, which is the
  takeover case below.

The queue is chosen round robin: the first queue holding strays at or after
the queue that follows the last one taken in one of the first two cases
(a takeover discard leaves the rotation alone), in HopID order and wrapping
around. The first two cases take no stray in the two cycles after a take,
nor in the second cycle after a path event that removes a path of that
ingress. An egress that asks for a queue in the cycle after the ingress took
a stray from it loses the ask, because the stray count shows that take only
from the next cycle.

This gives a bound that holds under any load of the ingress. An ingress
that holds a stray takes one no later than the first cycle that is at least
33 cycles after its last stray take, at least three cycles after the
enqueue event of a stray still waiting and not just after a removal on that
ingress, and in which its request queue has room. The request queue has
room again at the latest once the packet at the head of the ingress stream
has left. When Q queues of one ingress hold strays (Q is at most 127), each
of them has at least one in every Q takes that do not answer an egress ask.
For example, a burst of k strays on one of Q stray paths of an ingress that
other paths keep busy is taken within 33Qk cycles of its first enqueue
event, counting only cycles in which the request queue has room, and the
request of a take reaches the buffer in the cycle after the take. Strays
taken ahead of the egresses use at most one request in 33, so 256-byte
strays take at most a quarter of the stream of an ingress that other paths
keep busy.

Removal and takeover
~~~~~~~~~~~~~~~~~~~~

Removing a stray path changes nothing for the owner. Removing the owner
frees the flow, and the packets of a stray path that stays valid are still
discarded. Only a removal (Valid cleared, or a new Output Adapter, Output
HopID or Path Credits Allocated) clears the stray count of a queue, since
the buffer flushes the queue then. The clear takes effect at the end of the
cycle after the event, and the crossbar also drops the stray that an
enqueue event of that cycle brings to the queue. The buffer sends no later
enqueue event for a packet looked up on the removed entry (see Path
tables).

The next path change event of a valid path with the pair of a free flow
takes the flow over. This is a setup, or a rewrite of a path that was
already valid with that pair, even one that changes only Weight, ISE, ESE,
CE or Counter ID. The strays that path queued before the takeover stay
strays. They are discarded and counted as LinkDiscard, and every packet it
queues afterwards is sent, in order. To keep this order, an ingress never
sends a packet from a queue that still holds strays. An egress that asks
for such a queue is granted a discard of that queue's oldest stray instead,
treats the ask as lost (the credit is refunded, the packet count restored
and the Weight turn given back) and decides again. The packets of the path
therefore leave as a run of discarded strays followed by the packets that
are sent, no packet is sent after a later packet of the same path was
discarded, and every packet is either sent or counted.

Egress status
-------------

A lane egress reports its credit and link state to the crossbar on these
signals of ``hu_egr_if``. Every one of them comes from a register or from
registers through a few gates, and none depends on an input of the egress
in the same cycle. The other egresses carry no credits and tie ``ded_ok``
and ``shared_ok`` high, ``ded_last``, ``hold`` and ``discard`` low.

==============  =====  ===================================================================
Signal          Bits   Meaning
==============  =====  ===================================================================
``room_ret``    1      one beat of the output buffer freed, in the cycle after it left
``ded_ok``      128    bit h: the sender is synced and c(h) > 0 (bit 0: the link was up, out of Recovery)
``ded_last``    128    bit h: ``ded_ok`` of h is high and c(h) = 1
``shared_ok``   1      the sender is synced and S > 0
``hold``        1      the link was in Recovery in the previous cycle
``discard``     1      the link was down in the previous cycle
``debit_*``     1, 7   in: one credit of a HopID taken, in the cycle after the decision
``refund_*``    1, 7   in: a debited credit given back
==============  =====  ===================================================================

``ded_ok``, ``ded_last`` and ``shared_ok`` count a debit from the cycle
after it is presented, although the counters apply it a cycle later. This
holds because the egress decides at most every two cycles, so at most one
debit is ever on its way. For example, with c(h) = 2, a decision in cycle
s reads ``ded_ok`` high and ``ded_last`` low, its debit is presented in
s + 1, and in s + 2 ``ded_ok`` is still high with ``ded_last`` now high.
A decision in s + 2 takes the last credit, and from s + 4 ``ded_ok`` of h is
low.

An egress chooses each flow from eligibility sampled before the debit of
its previous decision reaches the counters, so a flow whose last credit was
just taken could look eligible to the next decision and would then be
refused by the credit check, losing that decision. When
a decision takes a debit with ``ded_last`` high and the flow cannot fall
back on a shared credit (ESE clear or ``shared_ok`` low), the egress leaves
that flow out of its next decision. A refund or ADD that arrives meanwhile
makes the flow eligible again from the decision after.

Crossbar parts
--------------

Every signal between the crossbar's parts (each ingress, each egress
scheduler and the crossbar's own logic) leaves a register, so each part can
be laid out alone under the boundary rule above. The schedulers register
their requests and their stray matches, the ingresses register their
grants, stray takes, answers and stream heads, and the own logic registers
the stray counts, the drain candidates and the read readies. Each scheduler
picks its own grants and answers out of those of every ingress, and each
ingress watches the buffer's read handshake itself, so nothing is routed
through the own logic in the cycle it arrives.

An ingress adds a packet to its stream when the buffer takes its request,
not when the answer comes, so the own logic can give the ingress the egress
and raise the read ready before the first beat. This relies on the buffer
sending the first beat of a packet no earlier than the cycle after its
answer. A refused packet leaves the stream once its answer is in.

Latency
-------

With an idle router, synced credits and ``tx_ready`` high, the beat that
holds a packet's header leaves a lane egress (``tx_valid`` and ``tx_sop``)
at most 14 cycles after the beat that held it arrived at a lane ingress
(``rx_valid`` and ``rx_sop``), counting the cycle of arrival as 0, whatever
the start DW at either end. ``make test`` measures this in the latency
tests at every receive start DW.

The stages of the idle path are these, with a bank wait of the store read
adding one cycle:

======================================================  =======
Stage                                                   Cycle
======================================================  =======
Input register, HEC correction and realignment          1 to 2
Path lookup                                             3
Classification, cell allocation, enqueue event          4
Scheduler pick, credit recheck and commit               5
Ingress grant                                           6
Dequeue request taken, descriptor read                  7
Packet store read and reader output register            8 to 9
Crossbar register                                       10
Header rewrite, HEC, shift and output register          11 to 12
======================================================  =======

Registering the request between the scheduler and the ingress costs a
cycle, which the scheduler gives back. An egress with nothing in its level
vectors and no pick under way skips its select stage when one enqueue event
arrives for it and no other flow is eligible, and loads the flow that the
event hit straight into the pick stage. The select would have picked that
flow alone, a cycle later. A busy egress keeps its select stage, so there
the pick comes a cycle later than in this table.

Two cases leave a lane egress later than the table. A packet without a head
DW (from a USB3 adapter, the HIA or the control unit) waits one cycle in
the egress's chunk register before it joins the output beat, because its
DWs have no fixed place until the packer has seen the previous chunk. A
HopID 0 packet that reaches an empty egress buffer while the credits are
not synced stays in the buffer instead of going straight through, and
leaves up to two cycles later. Lane-to-lane latency is unchanged.

Throughput
----------

Each USB4 port forwards at least 80 Gb/s of payload, which is 22.2 bytes
per cycle at 450 MHz, with four paths per port and every port loaded on a
permutation. We count payload bytes leaving each port, without headers or
padding. The target holds for every payload size from 64 to 256 bytes (a
short run at each size) and for a mix of 64 to 256-byte payloads over
20,000 cycles, with cells of random parity in the packet stores. The
tightest size is 69 bytes, whose packets take three internal beats and
whose receive starts the spacing rule keeps three cycles apart, 23.0 bytes
per cycle.

Path tables
===========

Each adapter with a path table has 128 entries, one per input HopID, of two
DWs each. Entry n is at path space DW 2n (PATH_CS_0) and 2n+1 (PATH_CS_1).
The fields are those of "USB4 v2 configuration space and tunneling",
section 5.

=========  =====  =======================  ======  =====  =============================
DW         Bits   Field                    Access  Reset  Note
=========  =====  =======================  ======  =====  =============================
PATH_CS_0  6:0    Output HopID             RW      0
PATH_CS_0  16:11  Output Adapter           RW      0
PATH_CS_0  23:17  Path Credits Allocated   RW      0      cells, at the ingress
PATH_CS_0  24     PMPS                     RW      0      stored only
PATH_CS_1  3:0    Weight                   RW      0      0 counts as 1
PATH_CS_1  10:8   Priority                 RO      \-     assigned, see below
PATH_CS_1  22:12  Counter ID               RW      0
PATH_CS_1  23     CE                       RW      0      counter enable
PATH_CS_1  26     ISE                      RW      0      ingress shared buffering
PATH_CS_1  27     ESE                      RW      0      egress shared buffering
PATH_CS_1  31     Valid                    RW      0
=========  =====  =======================  ======  =====  =============================

Other bits read as zero and ignore writes.

Entry 0 reads as Output Adapter 0, Output HopID 0, Valid 1, Priority 7 and
zero elsewhere, and ignores writes. Priority is assigned by the router from
the entry's adapters: 7 for HopID 0, else 5 if this adapter or the Output
Adapter is the HIA, else 4 if either is a USB3 adapter, else 2, which
includes the paths of the PCIe adapters. It follows
the Output Adapter field at once, whether or not the entry is valid.

A Write Request that covers both DWs of an entry commits them together in
one cycle. A write that covers only one DW of an entry merges it with the
entry's latest value. A request of several entries commits them one by one
in address order. The ingress lookup sees an entry either whole before the
commit or whole after it.

On every commit that changes any field of a valid entry, sets Valid or
clears Valid, the table emits a path change event with the HopID and the old
and new entry. A commit that changes nothing emits nothing, and neither does
a change to an entry that stays invalid.

The lane ingress, the buffer and the crossbar each keep a copy of some
fields of an entry, and each registers the path change event at its input
before it applies it. The lookup copy of the table therefore takes a commit
one cycle after the configuration copy, so no packet of a changed path is
classified, enqueued or counted before every consumer holds the new fields.
For a write that the table takes in cycle t:

=====  ========================================================  ========================================
Cycle  Path table                                                Lane ingress, buffer and crossbar
=====  ========================================================  ========================================
t      write taken (``wr_valid``), configuration copy read
t + 1  entry committed to the configuration copy
t + 2  event presented and lookup copy written at the end,
       but a lookup made in this cycle still sees the old entry
t + 3  a lookup made from this cycle on sees the new entry       event in each input register, applied at
                                                                 the end of the cycle
t + 4  lookup result of cycle t + 3 at the ingress checks        every copy holds the new fields
=====  ========================================================  ========================================

A read made from cycle t + 1 on already returns the new entry. For
example, a write that sets Valid on HopID 9 in cycle 100 emits its event in
cycle 102. A start whose header is looked up in cycle 102 is dropped as
NoPath, and one looked up in cycle 103 is accepted and enqueued in cycle
105. The buffer and the crossbar have applied the event at the end of cycle
103.

When a downstream port is unplugged, the router clears Valid of every entry
of that port's Lane 0 adapter, one entry per cycle in HopID order, with one
path change event per entry that was valid. Other fields keep their values.
If ``p<n>_link_up`` is first low in cycle t, the link unit starts the walk in
cycle t + 1, and we count that as walk cycle 0. Valid of HopID h is then
clear at the end of walk cycle h + 1 (entry 127 in cycle 128), and its event
comes two cycles later, in walk cycle h + 3. A lookup of h made from walk
cycle h + 3 on sees the entry invalid, one cycle later than a read.

The walk has priority over the configuration unit. Path space reads and
writes of that adapter are held at the configuration unit from walk cycle 1
to walk cycle 128, and the control unit waits with the request, so the
response comes that much later and the bound holds under any stream of
configuration accesses. The configuration unit sends an access to the path
table in the cycle after it takes it, and the table tells it in time (its
``ready_next`` is low in walk cycles 1 to 128). An access taken in walk
cycle 0 reaches the table in walk cycle 1 and takes effect before the walk
reaches its entry, so an entry that such a write made valid is cleared by
the walk with an event of its own. An access taken from walk cycle 129 on
reaches the table from walk cycle 130, after the walk, and keeps what it
wrote.

For example, take a 60-DW Write Request to that path space from DW 20h
(entries 10h to 2Dh) whose first DW is taken in walk cycle 0. That DW is
PATH_CS_0 of entry 10h and waits for its partner, which is held with the
rest, so the whole request takes effect from walk cycle 130 on, one DW per
cycle, and its Write Response comes about 128 cycles later than without the
unplug. Had the request started at DW 21h, entry 10h would take its
PATH_CS_1 in walk cycle 1, before the walk clears it. Accesses to other
spaces and to other adapters' path spaces wait only while they queue behind
a held request.

Paths of other adapters that lead to the unplugged port stay valid, and that
egress discards what it is offered. After upstream loss all paths of all
adapters are invalid at once and no events are emitted.

When a path is removed, its buffer detaches the queue in one cycle and frees
the detached cells in the background, one per cycle. A packet already being
read finishes. Each freed packet is counted as NoPath at the buffer's
adapter and its credit is returned. The walker does not wait for no-path
drops. When a free and a drop fall in one cycle, the second NoPath count
is held in a backlog and given in the next cycle that has neither. The
backlog holds 255 counts, and while it is full the walker pauses, so no
count is lost. The counter-set event of a poisoned discard that falls in
the cycle of a counted overflow drop waits the same way, in a backlog of
its own set, and while that backlog is full the discard waits at the
dequeue.

A packet belongs to the entry that its lookup saw, so a removal must also
catch the packets still on their way from the lookup to the buffer. A lane
start reaches the buffer two cycles after its lookup, and a USB3 or PCIe
adapter offers a first beat with the entry that it looked up two cycles
before. For an event presented in cycle t + 2, the buffer detaches the
queue in cycle t + 3 and drops as NoPath every first beat of that queue
that it classifies in cycle t + 3 or t + 4. A protocol store also drops
every first beat of the queue that its input FIFO took by cycle t + 4, when
it reaches the head, however long it waited there. Each packet looked up on
the old entry is therefore counted once as NoPath at the buffer's adapter,
either flushed or dropped, and the last enqueue event that such a packet
can cause leaves the buffer in cycle t + 3. For example, when a write taken
in cycle 100 moves HopID 9 from Output HopID 20 to 21, a lane start looked
up in cycle 102 reaches the buffer in cycle 104 and is dropped as NoPath,
and one looked up in cycle 103 is admitted in cycle 105 and leaves on
HopID 21. The host interface adapter looks up a path when it reads the
descriptor, much earlier, and its ring has a rule of its own (Host
interface adapter, "Transmit descriptor").

Each buffer drives ``empty`` high when every cell of its store is free, no
detached cell waits for the walker and no packet is being written or read.
The flag comes from a register and looks ahead only at requests and beats
that are already offered, so it can rise a cycle or two after the store
drains but never stays high once a packet is taken. It is high after reset
and after clear.

Control packets
===============

A control packet travels on HopID 0 with SuppID 0. Its payload is Route
String High, Route String Low, the control data and a CRC-32, in DWs. The
packet types are those of "USB4 v2 configuration space and tunneling",
section 6.

===  ===========================================  ==============================
PDF  Packet                                       Handled by this router
===  ===========================================  ==============================
1h   Read Request, Read Response                  request executed, response forwarded
2h   Write Request, Write Response                request executed, response forwarded
3h   Notification                                 sent by the router, or Hot Plug acknowledgement received
4h   Notification Acknowledgement                 received
5h   Hot Plug Event                               sent by the router
6h   Inter-Domain Request                         dropped and counted if local, else forwarded
7h   Inter-Domain Response                        dropped and counted if local, else forwarded
8h   Enhanced Notification Acknowledgement        dropped and counted if local, else forwarded
===  ===========================================  ==============================

CRC-32
------

The CRC is CRC-32C: polynomial 1EDC6F41h, initial value FFFFFFFFh, XorOut
FFFFFFFFh, reflected in and out. It covers the bytes of Route String High,
Route String Low and every data DW in order. Each DW is fed byte 0 (bits
31:24) first, and each byte least significant bit first, as a reflected CRC
does. The CRC DW that ends the packet holds the CRC value as a 32-bit number
(bit 31 of the value in bit 31 of the DW). The check value over "123456789"
is E3069283h.

For example, a Read Request to router space DW 0, one DW, sequence number
0, with route string 0 is the payload ``00000000h 00000000h 04002000h
2FC967ACh`` behind the header ``10001087h``. With route string low
``00000001h`` and DW3 ``0C004001h`` (router space, DW 1, two DWs, sequence
number 1) the CRC is ``936BCDE3h``.

A control packet whose CRC is wrong is dropped and counted as Ctl, and
nothing is sent back. So is one whose Length is below 0Ch or not a multiple
of 4. A control packet that reaches the control unit poisoned (for example
cut at its Length by the lane ingress) is dropped in the same way, whatever
its CRC, but it is counted as Poisoned at adapter 0 instead of Ctl.

Routing
-------

The route string is the 56-bit value {Route String High[23:0], Route String
Low[31:0]}. Byte k (k = 1 to 7) is bits 8k-1:8k-8 of it and names the
adapter at level k. Route String High bits 31:24 are reserved, sent as zero
and ignored. The TopologyID is held the same way in ROUTER_CS_2 and
ROUTER_CS_3.

A packet from any adapter other than the Upstream Adapter goes up to the
Upstream Adapter unchanged. A packet from the Upstream Adapter goes down:

* It is local while TopologyID Valid is clear.
* It is local when bytes 1 to Depth equal the TopologyID bytes and every
  byte above Depth is zero.
* Otherwise byte Depth+1 decides. If it names the Lane 0 adapter of a
  downstream port whose link is up, the packet goes out there unchanged. If
  that port's link is down, the packet is dropped, counted as Ctl and
  answered with an error Notification EvErrConn. If it names anything else
  (or Depth is 7), the packet is dropped, counted as Ctl and answered with
  EvErrAdp. The Notification's Adapter field holds byte Depth+1.

Bytes 1 to Depth are not compared when a packet is forwarded, only when it
is tested for local. Every packet that the router sends itself (responses,
Notifications, Hot Plug Events) carries the router's own TopologyID as its
route string and goes to the Upstream Adapter.

The control unit's store keeps one queue per destination adapter, so a
packet going down never waits behind one going up.

Store shares
------------

Each destination of the control unit has its own share of the 16 cells of
its store, and one cell holds one packet:

==========================  ===============  ===============  =====
Destination                 Host build       Device build     Cells
==========================  ===============  ===============  =====
Upstream Adapter            adapter 5        adapter 1        6
Downstream Lane 0 adapters  adapters 1, 3    adapters 3, 5    5 each
==========================  ===============  ===============  =====

The control unit takes a cell from the share when it decides where a packet
goes, and the cell comes back when the store frees it, that is when the
crossbar has read the packet out or discarded it. A forwarded packet takes
a cell of its output adapter. A local Read or Write Request takes a cell of
the Upstream Adapter for its response, and so does every Notification and
Hot Plug Event.

When the share of a packet's destination is used up, the packet is dropped
and counted as Ctl at adapter 0, and the control unit goes on with the next
one instead of waiting. A destination whose partner has stopped taking
packets can therefore fill only its own cells. For example, in the device
build the partner of port 1 holds ``tx_ready`` low while the CM sends
packets to the router below port 1. The first five wait in the store for
adapter 3, and more wait in port 1's egress output buffer while it has
room, since the crossbar reads a packet out of the store into that buffer.
Once both are full, every later one is dropped and counted as Ctl, while
packets going up and local requests are handled as usual.

A local request whose response would find the Upstream Adapter's share used
up is dropped in the same way before it is executed, so nothing is written
and the duplicate filter does not change. The CM retries it when no
response comes. A Notification or Hot Plug Event is never dropped for this
reason. It waits until a cell of the Upstream Adapter is freed, and its
resend timer starts once it has been sent. One event is outstanding at a
time, so a waiting event holds back the later events but no other packet.

Request layout
--------------

DW3 of Read and Write Requests and their responses:

=====  ======================  ========  ======================================================
Bits   Field                   Origin    Meaning
=====  ======================  ========  ======================================================
12:0   Address                 standard  first DW of the access within its space
18:13  Size                    standard  DWs, 1 to 60
24:19  Adapter Num             standard  adapter whose space is accessed
26:25  Space                   own       0 path, 1 adapter, 2 router, 3 counters
28:27  Sequence number         own       chosen by the CM, echoed
31:29  rsvd                    own       zero
=====  ======================  ========  ======================================================

The layouts of the packets, in payload DWs after the header, are:

====================  ==================================================  ====================
Packet                Payload DWs                                         Length
====================  ==================================================  ====================
Read Request          route high, route low, DW3, CRC                     10h
Write Request         route high, route low, DW3, Size data DWs, CRC      10h + 4 x Size
Read Response         route high, route low, DW3 echo, Size data, CRC     10h + 4 x Size
Write Response        route high, route low, DW3 echo, CRC                10h
====================  ==================================================  ====================

A 60-DW Write Request or Read Response is exactly 256 bytes, so its Length
is 00h. The Read Request layout is the standard's, and the other three
follow it. A response echoes DW3 of its request unchanged. Read data DW i
is the DW at Address + i.

A local Read or Write Request is checked before it is executed:

=============================================  ===================================  ======
Fault                                          Outcome                              Counter
=============================================  ===================================  ======
Size 0 or above 60, or a Length other than     error Notification EvErrLen          Ctl
the layout gives
Adapter Num above Max Adapter (8 host, 9       error Notification EvErrAddr         Ctl
device) in a path, adapter or counters
request, or the space of that adapter is
empty
Address + Size runs past the last DW of the    error Notification EvErrAddr         Ctl
space
=============================================  ===================================  ======

Nothing is read or written for a faulty request. A DW inside a space that
nothing implements reads as zero and ignores writes. Router space ignores
Adapter Num.

Notifications and Hot Plug Events
---------------------------------

These layouts are the router's own. The reference gives only their type
codes. All have Length 10h: route high, route low, DW3, CRC.

====================================  ======  =========================================
Packet                                Bits    DW3 field
====================================  ======  =========================================
Notification (3h)                     7:0     Event code
Notification (3h)                     13:8    Adapter
Notification (3h)                     31:30   Sequence number
Notification Acknowledgement (4h)     31:30   Sequence number of the Notification
Hot Plug Event (5h)                   5:0     Adapter (Lane 0 adapter of the port)
Hot Plug Event (5h)                   30:29   Sequence number
Hot Plug Event (5h)                   31      Unplug (1) or plug (0)
====================================  ======  =========================================

Other DW3 bits are zero when sent and ignored when received. The Adapter
field of a routing error holds byte Depth+1 (see Routing). For EvErrLen and
EvErrAddr it holds the request's Adapter Num.

==========  ============  ======================================================
Code        Name          Sent when
==========  ============  ======================================================
00h         EvErrConn     a downward packet names a port whose link is down
02h         EvErrAddr     a request runs past its space or names a missing space
04h         EvErrAdp      a downward packet names no downstream Lane 0 adapter
0Bh         EvErrLen      a request has Size 0, Size above 60 or a wrong Length
07h         EvHotPlugAck  sent by the CM, acknowledges a Hot Plug Event
==========  ============  ======================================================

Events wait in an event queue of 8 entries in the order they occur. Hot
Plug Events come from the link units. The control unit takes each one into
a register of that port's own and moves it to the queue in a later cycle,
lower port numbers first. A link unit waits while its register is full and
cannot move on, which happens when the queue is full. An error Notification that finds the queue full is dropped and
counted as Ctl. Events from two sources in one cycle are queued in an order
that is free.

One event at a time is outstanding. The router gives each new event the
next 2-bit sequence number, counting Notifications and Hot Plug Events
together, so the first event after reset or upstream loss gets 0, the next
1, and so on modulo 4. It sends the event, and sends it again
every Notification Timeout x 256 cycles until it is acknowledged. A
Notification Timeout of 0 sends it once. A Notification is acknowledged by
a local Notification Acknowledgement (4h) with the same sequence number. A
Hot Plug Event is acknowledged by a local Notification (3h) with code
EvHotPlugAck and the same sequence number. Acknowledgement retires the event
and the next one is sent. An acknowledgement with any other sequence number,
of the other kind, or with nothing outstanding, is ignored and not counted,
so each event
is retired exactly once. If an acknowledgement arrives in the cycle the
timer expires, one more copy may be sent, and its acknowledgement is then
ignored.

Acknowledgements from the CM travel down like any other packet, so they
carry the router's route string. The notification model in ``model/``
checks these rules over a Path 0 that loses and repeats packets.

Because Path 0 keeps order, every copy of an event reaches the CM before
the next event, so the CM can treat an event with the sequence number of
the last one it saw as a copy, acknowledge it again and not act on it. The
CM must forget that number when it enumerates the router after reset or
upstream loss.

A local Notification with any other code, a local Hot Plug Event and a local
packet of type 6h, 7h, 8h or any undefined PDF are dropped and counted as
Ctl.

Duplicate filter
----------------

The control unit remembers the sequence number and CRC of the last local
Read or Write Request that was answered with a response. A Write Request
that matches both is answered again with a Write Response and nothing is
written. A Read Request is always executed. A request answered with an
error Notification clears the record, and so do reset and upstream loss.
This works because a CM repeats only its newest request, so after a
sequence number wraps the record holds a different request.

Configuration spaces
====================

Access types used below:

======  ==============================================================
Access  Meaning
======  ==============================================================
RO      Read only, writes ignored
RW      Read and write
WC      Reads the count, a write of any value clears it
======  ==============================================================

Reserved bits and DWs that nothing implements read as zero and ignore
writes.

Router space
------------

16 DWs. The basic registers are in "USB4 v2 configuration space and
tunneling", section 3. The capability chain starts at DW 08h.

=====  =====================  =====  ======  ===================  ========
DW     Field                  Bits   Access  Reset                Origin
=====  =====================  =====  ======  ===================  ========
00h    Vendor ID              15:0   RO      0000h                standard
00h    Product ID             31:16  RO      0001h host, 0002h    standard
                                             device
01h    Next Capability Ptr    7:0    RO      08h                  standard
01h    Upstream Adapter       13:8   RO      5 host, 1 device     standard
01h    Max Adapter            19:14  RO      8 host, 9 device     standard
01h    Depth                  22:20  RW      0                    standard
01h    Revision Number        31:24  RO      01h                  standard
02h    TopologyID Low         31:0   RW      0                    standard
03h    TopologyID High        23:0   RW      0                    standard
03h    TopologyID Valid       31     RW      0                    own
04h    Notification Timeout   7:0    RW      0                    own bits
04h    CMUV                   15:8   RW      0                    own bits
04h    USB4 Version           31:24  RO      20h                  own bits
05h    Sleep                  0      RW      0                    own
05h    Wake on Plug           1      RW      0                    own
05h    Wake on USB3           2      RW      0                    own
05h    Configuration Valid    31     RW      0                    own
06h    Sleep Ready            0      RO      0                    own
06h    Router State           5:4    RO      see below            own
06h    Configuration Ready    8      RO      0                    own
08h    Next Capability Ptr    7:0    RO      0Ch                  own
08h    Capability ID (TMU)    15:8   RO      03h                  standard
09h    Replenish Timeout      15:0   RW      0                    own bits
09h    Replenish Threshold    23:16  RW      0                    own bits
09h    ReplenishN             31:24  RW      0                    own bits
0Ah    DirSwitchN             7:0    RW      0                    own bits
0Ah    AdapterTimeSyncIntvl   15:8   RW      0                    own bits
0Ch    Next Capability Ptr    7:0    RO      00h                  own
0Ch    Capability ID (VSEC)   15:8   RO      05h                  own
0Ch    VSEC ID                23:16  RO      01h                  own
0Dh    Build code             31:0   RO      48550001h host,      own
                                             48550002h device
0Eh    Scratch                31:0   RW      0                    own
0Fh    Version Minor          7:0    RO      00h                  own
0Fh    Version Major          15:8   RO      02h                  own
=====  =====================  =====  ======  ===================  ========

"own bits" marks a field that the reference names in ROUTER_CS_4 or in the
TMU capability without a bit position. The TMU fields accept every value,
including the HiFi values of "USB4 v2 configuration space and tunneling",
section 11 (Replenish Timeout 3125, Replenish Threshold 0, ReplenishN 30,
DirSwitchN 255, AdapterTimeSyncInterval 16). They are stored only, since
time synchronization is not in this router. Configuration Ready follows
Configuration Valid one cycle later.

DW 0Fh of the VSEC holds the version of this router's design, the same in
both builds. Version 2.0 reads 00000200h: major version 2 in bits 15:8 and
minor version 0 in bits 7:0. Bits 31:16 read as zero. Software should
compare the major version for compatibility and treat a larger minor version
as compatible. The reference gives the VSEC no fields beyond its header, so
the layout is our own.

Router states
~~~~~~~~~~~~~

The states are those of "USB4 v2 configuration space and tunneling",
section 2.1, encoded in ROUTER_CS_6 bits 5:4. After reset the device build
is in state 0 and the host build in state 1. The host build has no upstream
port, so it never reaches state 0.

=====  ========================  ==================================================  ======
Code   State                     Left when                                           To
=====  ========================  ==================================================  ======
0      Uninitialized Unplugged   the upstream link is up                             1
1      Uninitialized Plugged     TopologyID Valid is set                             2
2      Enumerated                TopologyID Valid is cleared                         1
2      Enumerated                Sleep is set and the router is idle                 3
3      Sleep                     a wake source                                       1
any    any                       upstream loss (device)                              0
=====  ========================  ==================================================  ======

Upstream loss takes the device build to state 0 from any state, Sleep
included, with every register at its reset value. If ``p0_link_up`` is
first low in cycle f, the router is in state 0 from cycle f + 3, the cycle
after the loss cycle (see "Upstream loss").

Sleep
~~~~~

Both builds have Sleep. The CM requests it by setting Sleep in ROUTER_CS_5
while the router is Enumerated. It puts each router to Sleep after the
routers below it, and the host router last, through the host interface
adapter like any other request. The router then waits until it is idle,
which means that in one cycle:

* every packet store is empty, with no packet being written or read;
* every lane egress output buffer is empty and no packet is part-sent;
* the USB3 segmentation and reassembly stores are empty, with no item or
  packet in progress in either direction;
* every PCIe adapter is idle as "Sleep and upstream loss" under PCIe
  tunneling defines it;
* no Hot Plug Event waits in a link unit;
* the control unit's event registers and event queue are empty, no
  notification waits for its acknowledgement, and no request or response
  is in progress;
* in the host build, the host interface adapter is idle: no transmit
  descriptor has been fetched and not completed, no AXI4 transaction is
  outstanding, no receive packet waits in the output buffer or is being
  written, and every write-back of both rings has its write response.

Receive descriptors that were read ahead and wait for a packet do not count
against idle, because the receive ring must stay enabled to carry the Write
Response and any later request of the CM. In register terms the host
interface adapter is idle when TX_BUSY and RX_BUSY in CTRL read 0 and its
output buffer holds no packet.

The Write Response to the request that sets Sleep is part of this, so it
leaves the router before Sleep is entered. In the host build it has been
written to the receive ring and its descriptor written back by then. While
the router waits it stays Enumerated, traffic keeps flowing and every
register can be read and written. A CM that clears Sleep before entry leaves
the router Enumerated.

Idle is observed as ``sleep_idle`` (see Verification observation points),
and entry is decided one cycle after it. If ``sleep_idle`` is high in cycle
c, the router is in Sleep from cycle c + 2 when all of the following hold in
cycle c + 1:

* the router is Enumerated with Sleep set;
* the configuration unit takes no write to ROUTER_CS_5;
* no downstream port has its ``p<n>_link_up`` first seen at a new value in
  cycle c - 1 or c (a plug or an unplug, whatever Wake on Plug and DHP say).

Router State reads 3, Sleep Ready is set and ``sleep_ready`` is high from
cycle c + 2. If a condition fails, the router stays Enumerated in cycle
c + 2 and the rule applies again from the next cycle in which ``sleep_idle``
is high. For example, when the last packet leaves an egress and
``sleep_idle`` rises in cycle 1000, ``sleep_ready`` rises in cycle 1002. If
port 1 has DHP set and its ``p1_link_up`` is first seen at a new value in
cycle 1000, ``sleep_ready`` rises in cycle 1004 instead.

The datapath, the control unit and, in the host build, the host interface
adapter keep running in Sleep. Packets are still forwarded, every request is
answered and the AXI4-Lite registers can be read and written, so the CM
must stop traffic before it sets Sleep.

Wake
~~~~

A wake source leaves Sleep for state 1. Each source counts only while the
router is in Sleep, apart from the entry window described below.

==============  ==============  ====================================================  ==============
Source          Enabled by      Event                                                 State 1 from
==============  ==============  ====================================================  ==============
Wake pin        always          ``wake`` high in cycle t                              cycle t + 1
Plug            Wake on Plug    ``p<n>_link_up`` of a downstream port first seen at   cycle t + 2
                                its new value in cycle t (a plug or an unplug)
USB3 activity   Wake on USB3    ``u<n>_in_valid`` high in cycle t                     cycle t + 1
==============  ==============  ====================================================  ==============

The plug sources are ``p1`` and ``p2`` in the device build and ``p0`` and
``p1`` in the host build. The USB3 sources are ``u0`` (the upstream USB3
adapter) in the device build and ``u0`` and ``u1`` (both downstream USB3
adapters) in the host build. USB3 activity counts whether or not the
adapter takes the beat. With Wake on Plug and Wake on USB3 clear, a plug, an
unplug and USB3 activity do not wake the router. Wake on Plug does not
depend on DHP. The upstream port of the device build is not a plug source,
because its loss takes the router to state 0.

On a wake the router clears Sleep, Configuration Valid, Configuration Ready
and TopologyID Valid in the same cycle, keeps every other register and
every path, and drops ``sleep_ready``. A write taken in Sleep that clears
Sleep also counts as a wake, with state 1 from the cycle after it is taken,
so the router never stays in Sleep with Sleep reading 0. A request that
reaches the configuration unit in the first cycle in state 1 reads Router
State 1 and is answered like any other.

In the host build every wake also sets WAKE in INT_STATUS of the host
interface adapter. If ``sleep_ready`` is first low in cycle w, WAKE reads 1
from cycle w + 1, and ``irq`` is high from cycle w + 1 when WAKE is set in
INT_MASK and IRQ_EN is set. The host interface adapter section gives the
register details.

Wake during entry
~~~~~~~~~~~~~~~~~

A wake source can come while entry is being decided. Call the cycle before
the "State 1 from" cycle of the table the wake cycle of an event (t for the
pin and USB3 activity, t + 1 for a plug). An enabled source whose wake
cycle x finds the router Enumerated with Sleep set, with ``sleep_idle``
high in cycle x - 1 or x, is kept. Whatever writes to ROUTER_CS_5 do in the
meantime, it stays kept until one of these happens:

* The router enters Sleep by the entry rule. It then wakes in its first
  Sleep cycle, so ``sleep_ready`` is high for exactly one cycle and the
  router is in state 1 from the cycle after, with the register changes of
  any wake and, in the host build, WAKE set.
* A write clears Sleep before entry. The router stays Enumerated and the
  wake is dropped.
* The router leaves Enumerated in another way (TopologyID Valid cleared,
  upstream loss), and the wake is dropped.

For example, with ``sleep_idle`` high from cycle 1000, the wake pin high in
cycle 1000, 1001 or 1002 gives ``sleep_ready`` high in cycle 1002 only and
state 1 from cycle 1003. A pin pulse in cycle 999 is not kept, and the
router is in Sleep from cycle 1002. If the CM's write to ROUTER_CS_5 that
keeps Sleep set is taken in cycle 1001, a pin pulse in cycle 1000 or 1001
is kept, and the router spends one cycle in Sleep at the next entry and
then goes to state 1.

Hot Plug Events and Sleep
~~~~~~~~~~~~~~~~~~~~~~~~~

No Hot Plug Event leaves the router while it is in Sleep. The entry rule
keeps a plug or unplug just before entry out of Sleep, and while the router
is in Sleep the control unit takes no Hot Plug Event from the link units.
An event that the control unit took in the cycle the router entered Sleep
waits in its event register until the wake. Error Notifications are still
sent in Sleep.

A plug or unplug in Sleep with Wake on Plug clear queues its event in its
link unit (unless DHP is set on that port), and the event is sent after the
next wake, so the CM sees the router in state 1 and learns which port
changed. With Wake on Plug set the plug is that wake, and its event follows
it in the same way. A link unit holds four events, and a further plug or
unplug of a port whose queue is full is dropped together with the newest
queued event, as the two cancel, so the last event queued still gives the
port's final state.

The table gives what a plug or unplug on a downstream port does near entry,
with ``sleep_idle`` high in cycle c and the router Enumerated with Sleep
set. A plug that holds entry off is also a wake kept by the rule above when
Wake on Plug is set, so the Sleep that follows lasts one cycle.

==========================  ===================================================  ===================================
``p<n>_link_up`` first      DHP clear on that port                               DHP set on that port
seen at its new value
==========================  ===================================================  ===================================
cycle c - 1                 Enumerated in cycle c + 2. The event is queued and   In Sleep from cycle c + 3
                            sent. Entry waits for its acknowledgement and for
                            idle again.
cycle c                     Enumerated in cycle c + 2, as above                  In Sleep from cycle c + 4
cycle c + 1 or later        In Sleep from cycle c + 2. With Wake on Plug set     As with DHP clear, with no event
                            the router is in state 1 from cycle c + 3,
                            otherwise the event waits until the next wake.
==========================  ===================================================  ===================================

Adapter space
-------------

Every adapter of a build (0 to 8 in the host build, 0 to 9 in the device
build) has the eight basic DWs. The adapter type triplet in
ADP_CS_2 is the standard's ("USB4 v2 configuration space and tunneling",
section 4). The other basic DWs are the router's own layout.

=====  ======================  =====  ======  =================================  ========
DW     Field                   Bits   Access  Value                              Origin
=====  ======================  =====  ======  =================================  ========
00h    Vendor ID               15:0   RO      as ROUTER_CS_0                     own
00h    Product ID              31:16  RO      as ROUTER_CS_0                     own
01h    Next Capability Ptr     7:0    RO      08h lane, USB3, PCIe, else 00h     own
02h    Adapter Type Subtype    7:0    RO      see below                          standard
02h    Adapter Type Version    15:8   RO      see below                          standard
02h    Adapter Type Protocol   23:16  RO      see below                          standard
02h    Fixed                   31:24  RO      01h                                standard
03h    Max Input HopID         6:0    RO      127 with a path table, else 0      own
03h    Max Output HopID        16:10  RO      127 with a path table, else 0      own
03h    Adapter Number          25:20  RO      the adapter number                 own
04h    Non-Flow Ctl Buffers    9:0    RO      4 for Lane 0, else 0               own
04h    Total Buffers           19:10  RO      cells of its store                 own
04h    Link Credits Allocated  29:20  RO      32 for Lane 0, else 0              own
=====  ======================  =====  ======  =================================  ========

Total Buffers is 128 for a Lane 0 adapter, 16 for the control unit and the
protocol adapters, and 0 for a Lane 1 adapter.

==========================  ========  =======  ========
Adapter                     Protocol  Version  Subtype
==========================  ========  =======  ========
Control unit (0)            00h       00h      00h
Lane 0 and Lane 1           00h       00h      01h
Host interface adapter      10h       01h      01h
Downstream USB3 adapter     20h       01h      01h
Upstream USB3 adapter       20h       01h      02h
Downstream PCIe adapter     10h       01h      02h
Upstream PCIe adapter       0Eh       01h      01h
==========================  ========  =======  ========

The PCIe rows are those of the reference's table as it gives them. They
differ within each build, and the reference notes that its value rows are
not settled, so they sit in one table of the build package
(``hu_build_pkg``) beside the other triplets. Note that the Downstream PCIe
adapter shares its Protocol and Version with the HIA, so a CM must read all
three fields.

Lane adapters (Lane 0 and Lane 1) have a Lane capability at 08h and a USB4
Port capability at 0Ah, 12 DWs in all. These are the router's own layouts.

=====  =====================  =====  ======  =========  ===========================
DW     Field                  Bits   Access  Reset      Note
=====  =====================  =====  ======  =========  ===========================
08h    Next Capability Ptr    7:0    RO      0Ah
08h    Capability ID          15:8   RO      01h
09h    Lane Disable           14     RW      0          drives ``p<n>_lane_disable``
09h    Lane State             30:27  RO      1 (Down)   0 Disabled, 1 Down, 2 Up, 3 Recovery
0Ah    Next Capability Ptr    7:0    RO      00h
0Ah    Capability ID          15:8   RO      06h
0Bh    Lock                   0      RW      0
0Bh    DHP                    1      RW      0          Disable Hot Plug Events
0Bh    Link Up                31     RO      0          ``p<n>_link_up``
=====  =====================  =====  ======  =========  ===========================

Lane State reads Disabled while Lane Disable is set, and otherwise follows
``link_up`` and ``link_recovery``. The Lane 1 adapter shows the same Lane
State and Link Up as its Lane 0 adapter and ignores every write to its
space.

USB3 adapters have a USB3 capability at 08h, 10 DWs in all.

=====  =====================  =====  ======  =====  ===========================
DW     Field                  Bits   Access  Reset  Note
=====  =====================  =====  ======  =====  ===========================
08h    Next Capability Ptr    7:0    RO      00h
08h    Capability ID          15:8   RO      04h
09h    Remote Termination     0      RO      0      value of ``u<n>_remote_term``
09h    Valid                  30     RW      0      standard position
09h    Path Enable            31     RW      0      standard position
=====  =====================  =====  ======  =====  ===========================

PCIe adapters have the PCIe Adapter Configuration Capability at 08h, 10 DWs
in all. Its field positions are our own, and it reuses the adapter
capability ID of the USB3 capability.

=====  =====================  =====  ======  =====  ==========================================
DW     Field                  Bits   Access  Reset  Note
=====  =====================  =====  ======  =====  ==========================================
08h    Next Capability Ptr    7:0    RO      00h
08h    Capability ID          15:8   RO      04h
09h    LTSSM                  4:0    RO      0      value of ``pe<n>_ltssm``
09h    Link Up                16     RO      0      value of ``pe<n>_link_up``
09h    TX EI                  17     RO      0      value of ``pe<n>_ei_in``
09h    RX EI                  18     RO      1      value of ``pe<n>_ei_out``
09h    RST                    30     RW, RO  0, 1   Downstream: RW, asserts PERST Active.
                                                    Upstream: RO, 1 while ``perst_n_out`` is low
09h    PE                     31     RW      0      enables the adapter
=====  =====================  =====  ======  =====  ==========================================

The read-only fields show the port's inputs as registered in the adapter,
at most 2 cycles old. LTSSM, Link Up and TX EI read whatever the port drives
after reset, and the reset column gives what a port that holds them low
shows. The RST field of a Downstream adapter is not cleared by PE.

The control unit and the HIA have the eight basic DWs only.

CM write restrictions
~~~~~~~~~~~~~~~~~~~~~

These follow the CONNECTION MANAGER NOTE of "USB4 v2 configuration space
and tunneling", section 4.

* Read-only fields keep their value, in particular the buffer figures of
  ADP_CS_4 (Non-Flow Controlled Buffers, Link Credits Allocated).
* Every write to the space of a Lane 1 adapter is ignored.
* A write to DHP while Lock is set (before the write) has no effect. A
  single write that sets Lock and DHP together takes both.
* Writes to path entry 0 and to Priority are ignored.

Path space
----------

256 DWs for each adapter with a path table, as given under Path tables. The
path space of the control unit and of Lane 1 adapters is empty.

Counters space
--------------

Every adapter of a build has a counters space of 40 DWs. It is the router's
own layout. Every counter is 32 bits, saturates at FFFFFFFFh and is cleared
by a write of any value (WC). The counters space registers every event
before it counts it, so a count changes one cycle after the event that
causes it. An event and a clear in the same cycle, or a clear in the cycle
after the event, leave 1. The lane egress events of a port (Poisoned and
LinkDiscard of its Lane 0 adapter) are merged with the crossbar's discards
of that port in a register on the way, so they count one cycle later still.

Two LinkDiscard sources of a port can pulse in the same cycle, and a count
that cannot go out at once waits in a backlog and is counted in a later
cycle. At the lane egress a drop at the buffer read and one at the output
stage may fall together, and in the merge the lane egress and the crossbar
may. Each backlog holds 63 counts. The lane egress pulses at most once for
every packet it held when its link went down, which is at most one per beat
of its 32-beat buffer plus the packer and output stage, so neither backlog
can fill. For example, when port 1 is unplugged with 120 one-beat packets
queued for it, some in its lane egress and the rest in the crossbar, both
discard in the same cycles and adapter 3 still counts all 120. Counts still
owed at upstream loss are dropped with it, like the counters.

The transmit and receive halves of a PCIe adapter can count Framing or
NoPath in the same cycle, and the second count waits in a backlog of 255
counts for each of the two counters. The receive half cannot be held, so
while either backlog is full the adapter takes no beat from its two-beat
input queue, and ``in_ready`` falls once that queue is full. No count is
lost that way.

====  ==============  ============================================================
DW    Counter         Counts
====  ==============  ============================================================
00h   HecCorrected    headers corrected at this lane ingress
01h   HecDropped      packets dropped at this lane ingress for an uncorrectable header
02h   NoPath          packets dropped because no valid path exists: at ingress, flushed from a removed path or looked up on its old entry, at an inactive USB3 or PCIe adapter
03h   Framing         packets that ended early or ran past their Length at this ingress, beats outside a packet, USB3 segments discarded by reassembly, USB3 items too long, PCIe framing faults (see PCIe tunneling)
04h   Overflow        packets dropped at this ingress because no credit class had room
05h   Poisoned        poisoned packets discarded by this buffer or sent poisoned by this egress
06h   LinkDiscard     packets discarded at this egress because its link was down or entered Recovery, or at a PCIe adapter because its port's link was down or its PERST# asserted
07h   Ctl, RxOverrun  adapter 0: control packets dropped or refused by the control unit, including those whose destination's store share was used up.
                      Lane 0 adapter: receive starts dropped for breaking the spacing rule
====  ==============  ============================================================

Counter sets follow at 08h: set n (0 to 7) is DWs 08h + 4n to 0Bh + 4n,
holding packets, drops and poisoned in that order, and a fourth DW that
reads zero. A path whose entry has CE set and Counter ID n below 8 counts in
set n of its input adapter. Each packet of the path counts at most once in
each DW, at the ingress:

=========  ===============================================================
DW         Counts
=========  ===============================================================
packets    packets of the path that got a cell (a dropped packet is not one)
drops      packets of the path dropped at ingress because no class had room
poisoned   packets of the path that the ingress poisoned (early end, run past Length, link cut)
=========  ===============================================================

At a USB3 or PCIe adapter the path is entry 8, and each tunneled packet that
gets a cell in the adapter's store counts once as a packet of its set.

A poisoned packet that the buffer later discards is not counted again in the
set, and packets dropped for no valid path count in no set. Counter IDs of 8
and above count nothing.

Every packet that enters a lane receiver ends as exactly one of the
following, which is how the testbench balances packets in against packets
out: delivered intact at an egress, delivered poisoned (Poisoned), or
dropped and counted once as HecDropped, NoPath, RxOverrun, Overflow,
Poisoned or LinkDiscard, at one adapter. HecCorrected and Framing count causes and are
not outcomes. Upstream loss is the one exception, since it removes packets
without counting them.

USB3 tunneling
==============

Items on the USB3 ports follow the PDF table of "USB4 v2 configuration
space and tunneling", section 8. ``kind`` is the PDF of the tunneled packet
for every item except a data packet, which is kind 4h and is carried as one
item from its 16-byte DPH to its CRC.

=====  ===============================  ================================
Kind   Item                             Tunneled as
=====  ===============================  ================================
0h     LFPS sequence or OOB message     one packet, PDF 0h
1h     TS1, TS2 or SDS ordered set      one packet, PDF 1h
2h     Link Command                     one packet, PDF 2h
3h     Header Packet                    one packet, PDF 3h
4h     Data packet (DPH to CRC)         Start (4h), Middles (5h), End (6h)
7h     Nullified DPH                    one packet, PDF 7h
Eh     PM packet                        one packet, PDF Eh
=====  ===============================  ================================

A single-beat item of B bytes (1 to 32) becomes a packet with Length B.
Items of any other kind, and data items longer than 1044 bytes or not longer
than 16 bytes, are taken and dropped, and counted as Framing.

Segmentation
------------

A data packet of N bytes is sent as exactly one Start, any number of
Middles and exactly one End, in order. Start and Middle carry 256 bytes. A
data packet of 256 bytes or less is split after its 16-byte DPH: the Start
carries the 16-byte DPH and the End the remaining N-16 bytes. A longer one
is sent as a 256-byte Start, then Middles of 256 bytes, and an End with the
remaining 1 to 256 bytes. For example a 1044-byte data packet is a Start, 3
Middles and an End of 20 bytes, and a 512-byte one is a Start and an End of
256 bytes each.

Reassembly
----------

On the way out to the USB3 link the adapter rebuilds each data packet in
its reassembly buffer and hands it over only when the End has arrived, so
the USB3 link never sees part of a data packet. Other packets pass through
in order as one item each. The following are discarded and counted as
Framing, one count per discarded segment:

* a Middle or End with no Start in progress;
* the partial data packet when a Start or a non-data packet arrives before
  its End (the arriving Start begins a new data packet, the non-data packet
  is delivered);
* a data packet that would grow past 1044 bytes;
* a data packet whose length at its End is not the Data Length of its DPH
  plus 20 bytes (see below);
* a data packet whose Start or a Middle does not carry a multiple of 16
  bytes;
* every segment of a data packet that contains a poisoned segment;
* the partial data packet when the path stops being active (Path Enable or
  Valid cleared, or the link of its Output Adapter going down).

Start, Middle and End carry no sequence number, so a packet that loses a
segment on the way can join with the segments of another. To catch this,
the reassembly reads the Data Length of the DPH, as the Data Packet section
of the Universal Serial Bus 3.2 Specification defines it. It is bits 31:16
of the DPH's second DW, which the link sends as bytes 6 (low) and 7 (high)
of the item. A data packet of N bytes carries a Data Length of N - 20 (its
16-byte DPH and 4-byte CRC are not counted), and one that reaches its End
with any other length is discarded. For example, a 401-byte data packet
carries a Data Length of 381. If its End and the next packet's Start are
both lost, its 256-byte Start meets the next packet's End. With an End of
154 bytes the reassembly holds 410 bytes, which is not 381 + 20, so both
segments are discarded and counted as Framing.

The check misses a lost Middle or a joined End only when the bytes happen
to add up to the same length, as for two packets of equal length. Such an
item is delivered, and the link partner rejects it by its CRC. The
segmentation does not read the Data Length, so a data item from the link
with a wrong one is tunneled and discarded by the reassembly at the far
end.

Path activity and remote termination
------------------------------------

The USB3 adapter's path is active while Path Enable and Valid of its USB3
capability are both set and entry 8 of its own path table is valid. Items
from the USB3 link go through entry 8, so their packets leave on its Output
Adapter with its Output HopID, which the CM sets to the hop of the USB3
path. While the path is not active, items from the USB3 link and tunneled
packets to the adapter are taken and dropped, counted as NoPath. While the
path is not active every item from the link, malformed or not, counts as
NoPath.

``u<n>_remote_term`` is high while the path is active and the link of its
Output Adapter is up. It follows a change of any of these within 2 cycles,
so it is withdrawn on disable and on disconnect. The USB3 path uses
dedicated buffers only, so the CM leaves ISE and ESE clear on it.

PCIe tunneling
==============

A PCIe adapter stands in for the physical layer of an internal PCIe port:
the host's root port behind adapter 8 of the host build, and in the device
build the upstream port of the dock's own switch behind adapter 8 and a
downstream port of that switch behind adapter 9. It carries the port's data
link layer packets (a TLP with its sequence number and LCRC, or a DLLP with
its CRC), its ordered sets, its electrical idle state and PERST# over one
path through the router. The adapter never looks inside a TLP or DLLP and
never retries. The data link layers at the two ends check the LCRC and the
sequence number and replay whatever the tunnel lost or nullified, so the
adapter's one duty toward the data is that no TLP reaches a port cut short,
joined to part of another TLP or changed unless it ends with ``out_nullify``.

The PDF codes are those of "USB4 v2 configuration space and tunneling",
section 9. Every payload layout in this section is *own*, defined in
``hu_own_pkg``, and is not the standard's. The standard trims the framing
tokens of a TLP and adds its own TLP Pre-Header, which this router does not
implement.

Packets
-------

=====  ===============  ==========  ==================================================
PDF    Packet           Length      Payload (*own* layout)
=====  ===============  ==========  ==================================================
1h     Ordered Set      16          the 16 bytes of one TS1, TS2 or EIOS
2h     Electrical idle  4           one DW, bit 0 set for entry and clear for exit
3h     TLP/DLLP         5 to 256    Pre-Header DW, then bytes 0 to 251 of the packet
4h     TLP Next         5 to 256    segment DW, then up to 252 more bytes of the TLP
5h     PERST Active     4           one DW of zero
6h     PERST Inactive   4           one DW of zero
7h     EDB              4           segment DW of the segment it replaces
=====  ===============  ==========  ==================================================

Length is the transport header Length (a Length of 256 is sent as 00h). A 3h
or 4h that carries B bytes of a packet has Length 4 + B, and the transport
pads it to whole DWs with zero bytes like any other packet. Payload bytes
are ordered as on the lane stream, byte 4k+j of the payload in bits 31-8j to
24-8j of payload DW k. Byte i of a TLP or DLLP is payload byte 4 + i of its
3h when i is below 252, and otherwise payload byte 4 + i - 252k of the 4h
with index k = floor(i/252). Every tunneled packet of a PCIe adapter uses
HopID 8 into the adapter and leaves on entry 8 of its own path table, so
SuppID is 0 and the HopID on the first hop is entry 8's Output HopID.

The Pre-Header DW is the first payload DW of a 3h, and the segment DW is the
first payload DW of a 4h and of a 7h. The transmitter sends zero in the bits
that are not listed, and the receiver ignores them.

=====  ======  ==========================================================
Bits   Field   Pre-Header DW
=====  ======  ==========================================================
31     Kind    0 for a TLP, 1 for a DLLP
27:24  Tag     tag of the TLP, 0 for a DLLP
12:0   Length  byte length of the whole TLP (1 to 4,128) or DLLP (1 to 252)
=====  ======  ==========================================================

=====  ======  ==========================================================
Bits   Field   Segment DW
=====  ======  ==========================================================
27:24  Tag     tag of the TLP
4:0    Index   segment index, 1 to 16
=====  ======  ==========================================================

The largest TLP is 4,128 bytes. That is our own figure: 4,096 data bytes
plus the sequence number, a four-DW header, a digest and the LCRC (4,122
bytes), rounded up to whole 32-byte beats. A DLLP is at most 252 bytes, so it
always fits in one 3h.

The tag is 4 bits. It is 0 after reset and after upstream loss, and the
transmitter adds one (modulo 16) when it queues the 3h of a TLP to the
protocol store. A DLLP, a TLP that is dropped before its 3h is queued, PE
and path changes leave the tag unchanged. When a TLP's 3h is dropped because
the adapter stopped being active while it waited, the TLP's later segments
are dropped too, even if the adapter is active again when they are complete,
because they would carry the tag of the TLP before it. The receiver does not
check the tag of a 3h. It only checks that the 4h and 7h packets that follow
carry the same tag.

Segmentation
------------

A TLP of L bytes is sent as ceil(L/252) segments. Segment 0 is the 3h and
carries bytes 0 to 251, and the 4h with index k carries bytes 252k to
252k + 251, the last one whatever is left. For example, a 278-byte TLP (a
256-byte payload behind a four-DW header, with its sequence number and
LCRC) is a 3h of 252 bytes (Length 00h) and a 4h of index 1 with the last 26
bytes (Length 30). A 4,128-byte TLP is a 3h and 4h
packets of index 1 to 16, the last of them with 96 bytes. A TLP of 252 bytes
or less, and every DLLP, is a single 3h.

Segments are cut-through. A segment is queued to the adapter's protocol
store once the port beat that holds its last byte has been taken, and it
never waits for a later beat of the TLP. The protocol store forwards each
segment as a whole packet. For a 4,128-byte TLP presented with ``in_valid``
high in every cycle on an otherwise idle router, the 3h starts on the lane
before the TLP's last beat is taken.

The port must give the packet's byte length in ``in_len`` on the start beat,
as the STP token does on a link. The beat that holds byte L - 1 must carry
``in_eop`` with ``in_last`` equal to (L - 1) mod 32, and every beat before
it is full. The adapter checks this on every beat, so it knows on the beat
that completes a segment whether the TLP ended early or ran past its length,
before the segment leaves.

Transmit
--------

The adapter is active while PE is set and entry 8 of its own path table is
valid. While it is active, port events give the following packets, each
sent through entry 8 (Output Adapter and Output HopID):

=============================================  ====================================================
Port event                                     Packets
=============================================  ====================================================
A TLP is taken                                 its 3h and 4h segments
A DLLP is taken                                one 3h at its end
An ordered set is taken on ``os_in``           one 1h
``ei_in`` differs from the level last queued   one 2h with the level of ``ei_in``
The PERST state differs from the state last    5h while ``perst_n_in`` is low or RST is set,
queued, or 1,024 cycles have passed since the  otherwise 6h (Downstream adapter only)
last PERST packet was queued
The adapter becomes active                     one 2h, and in a Downstream adapter one PERST
                                               packet, with the present state
1,024 cycles have passed since the last 2h     one 2h with the level of ``ei_in``
was queued
=============================================  ====================================================

The 2h and the PERST packet on activation give the far end a known state,
because its ``ei_out`` reads 1 and an Upstream adapter holds PERST# asserted
until they arrive. The far adapter drops them as NoPath while its own PE is
clear, which is the normal case when the CM sets PE on the host's adapter
first, so both repeat. Once the far adapter's PE is set, its ``ei_out``
(and an Upstream adapter's ``perst_n_out``) follows our port within 1,024
cycles and a few cycles of latency. A 2h or PERST packet that waits for room in the store
carries the state of the cycle in which it is queued, so a level that
changes and changes back while the store is full can give no packet at all.

Packets leave in the order in which they are queued, and the adapter picks
the next packet only between packets, so an ordered set taken in the middle
of a TLP can leave between two of its segments but never inside one. When a
control packet (1h, 2h, 5h or 6h) and a complete segment both wait, they
take turns, and the kind that did not go last goes first. So while both
kinds keep waiting they leave one for one, and an unbroken stream of
ordered sets from the port slows TLPs down but cannot stop them. Among
control packets a PERST packet goes first, then a 2h, then a 1h.

The adapter buffers about two segments of its own between the port and the
protocol store: a two-beat input queue, the segmenter's register and
rotator, and a staging queue of 16 internal beats and 4 segments.
``in_ready`` falls once all of that is full, which happens when the
store has taken nothing for a while because it has no free cell for the
next segment or entry 8 already holds Path Credits Allocated cells.
``os_in_ready`` is low while one ordered set waits to be queued as a 1h, so
the adapter holds at most one. Both may be high in the first cycle after
reset. While the adapter is not active, it takes every beat and
ordered set from the port and drops it, counts each TLP and DLLP once as
NoPath, and sends nothing.

TLPs that end badly
~~~~~~~~~~~~~~~~~~~

A TLP that ends with ``in_nullify`` is nullified. A TLP that ends early or
runs past ``in_len`` is cut, treated as nullified and counted.

=========================================================  ===================================================  ==========
Case                                                       Outcome                                              Counter
=========================================================  ===================================================  ==========
Nullified TLP, its 3h has not left yet                     dropped whole, nothing of it is sent                 none
Nullified TLP, its 3h has left                             the segment that holds its end is replaced by a 7h   none
                                                           with the same tag and index
TLP whose ``in_eop`` comes before byte ``in_len`` - 1, or  ends at its last byte taken, then nullified as       Framing
a new ``in_sop`` before its end                            above
TLP whose beat with byte ``in_len`` - 1 has no             cut at ``in_len`` bytes and nullified as above, the  Framing
``in_eop``, or a larger ``in_last``                        rest of its beats up to ``in_eop`` dropped
``in_len`` of 0 or over 4,128 on a TLP                     taken and dropped whole                              Framing
DLLP with ``in_len`` over 252, or that ends early or runs  taken and dropped whole                              Framing
past ``in_len``
Beat with ``in_valid`` outside a packet                    dropped, one count per beat                          Framing
TLP or DLLP open when ``link_up`` falls or an Upstream     ends at its last byte taken before that cycle, then  none
adapter asserts PERST#                                     nullified as above, the rest of its beats up to
                                                           ``in_eop`` dropped
=========================================================  ===================================================  ==========

``in_nullify`` on a DLLP is ignored. A 3h never leaves before the beat that
holds the TLP's byte 251 (or its end) has been taken, so an early end found
in that beat drops the TLP whole. For example, a 600-byte TLP whose
``in_nullify`` comes with its last beat has already sent its 3h and its 4h
of index 1, and its last segment becomes a 7h with index 2. The same TLP
nullified after only 200 bytes is not sent at all.

A port stops in the middle of a packet when its link goes down, and the
switch port behind an Upstream adapter also stops when the adapter asserts
PERST# (on a 5h, PE clear or Sleep). The port may never finish that packet,
so the adapter does not wait for it. The packet ends after the beats taken
before the first cycle in which ``link_up`` or ``perst_n_out`` reads low.
A beat of it that the port presents in that cycle or later, up to its
``in_eop`` or the next ``in_sop``, is taken and dropped without a count.
The end comes after the last beat taken, so a segment completed by that
beat still leaves as a 3h or 4h, and the 7h carries the next index. For
example, a 1,000-byte TLP stopped after 16 beats (512 bytes) sends its 3h
and its 4h of index 1 and ends with a 7h of index 2, and stopped after 8
beats it sends its 3h and a 7h of index 1. Stopped after 7 beats or fewer it
sends nothing, and neither does a DLLP. The adapter then holds nothing of
the packet, so it reads idle for Sleep while the port stays silent. A
Downstream adapter's ``perst_n_in`` resets the far end, not its own port,
so a packet that the port is sending while it falls goes out whole.

Receive
-------

A 3h opens a packet with the kind, length L and tag of its Pre-Header. Its
bytes go to the port as the segments arrive, packed into 32-byte beats from
byte 0 of the start beat. The start beat carries ``out_sop``, ``out_kind``
and ``out_len`` = L, and the beat that holds byte L - 1 carries ``out_eop``,
``out_last`` = (L - 1) mod 32 and ``out_nullify`` = 0. A 4h with the open
tag and the next index continues the TLP, and a 7h with the open tag and the
next index ends it with nullify. The end beat of a TLP is presented only
after the last internal beat of its last segment has arrived unpoisoned. A
DLLP is presented only after its whole 3h has arrived unpoisoned, so it is
delivered whole or not at all.

The direction to the port has no ready, and ``out_valid`` is low between
beats of a TLP while its next segment has not arrived. The port must take a
beat in every cycle in which ``out_valid`` is high. There is no time-out on
an open TLP. If its next segment is lost, the TLP stays open until the next
3h, 7h or one of the events below ends it, and the far end's replay sends a
new 3h.

An open TLP ends with nullify by presenting the bytes it holds in an end
beat with ``out_eop`` and ``out_nullify`` set. When the bytes presented so
far fill their last beat exactly and that beat has already been presented
without ``out_eop``, an extra end beat with ``out_last`` = 0 and zero data
is presented. A TLP of which no beat has been presented yet is presented
as a single beat with ``out_sop``, ``out_eop`` and ``out_nullify`` set,
holding the bytes it has (``out_last`` = 0 and zero data when it has none).
So every TLP that a 3h opens reaches the port exactly once, whole or
nullified, whatever the adapter's timing. A nullified TLP can carry fewer
bytes than its ``out_len``, and the port discards it whatever its length.

Packets that do not follow, and other events, end an open TLP or are
dropped. Each row counts once in the adapter's error counters, and a packet
that also ends an open TLP is still counted once.

=========================================================  ====================================================  ===========
Case                                                       Outcome                                               Counter
=========================================================  ====================================================  ===========
4h or 7h with no open TLP                                  dropped                                               Framing
4h or 7h whose tag or index does not follow                the open TLP ends with nullify, the packet is         Framing
                                                           dropped
3h while a TLP is open                                     the open TLP ends with nullify, the new packet opens  Framing
3h with a Pre-Header Length of 0 or over 4,128, or a       dropped, and an open TLP ends with nullify            Framing
DLLP over 252
TLP segment longer than the bytes it should carry          its bytes up to L are presented, then the TLP ends    Framing
                                                           with nullify
TLP segment shorter than the bytes it should carry         its bytes are presented, then the TLP ends with       Framing
                                                           nullify
DLLP 3h of the wrong Length                                dropped, and an open TLP ends with nullify            Framing
Poisoned 3h, 4h or 7h                                      the open TLP (or the one this 3h opened) ends with    Poisoned
                                                           nullify, a DLLP is dropped
1h, 2h, 5h, 6h or 7h of the wrong Length                   dropped, not acted on                                 Framing
Poisoned 1h, 2h, 5h, 6h or other PDF                       dropped, not acted on                                 Poisoned
PDF 0h or 8h to Fh                                         dropped                                               Framing
5h or 6h at a Downstream adapter                           dropped                                               Framing
``tunnel_up`` falls with PE set while a TLP is open        the open TLP ends with nullify                        Framing
PE cleared while a TLP is open                             the open TLP ends with nullify, after the rest of     Framing
                                                           the segment that is arriving
``link_up`` falls, or an Upstream adapter asserts          the open TLP ends with nullify                        LinkDiscard
PERST#, while a TLP is open
3h, 4h or 7h while ``link_up`` is low or an Upstream       dropped                                               LinkDiscard
adapter's PERST# is asserted
Any packet while PE is clear                               dropped                                               NoPath
Upstream loss while a TLP is open                          the open TLP ends with nullify                        none
=========================================================  ====================================================  ===========

The checks are made in this order: PE, then link up and PERST#, then
poison, then the PDF, Length and Pre-Header. So a poisoned packet takes its
poison row whatever its Length or PDF, once PE and the link have let it
through. A poisoned 3h of a TLP with a valid Pre-Header still opens its TLP,
which then ends with nullify, and a 3h whose Pre-Header Length is out of
range opens nothing. A TLP opens when the first beat of its 3h is taken, and
a DLLP is counted as delivered when the last beat of its 3h is taken.

The segment with index k of a TLP of L bytes should carry
r = min(252, L - 252k) bytes, so its Length should be 4 + r. A segment is
longer when its Length is larger and shorter when it is smaller. Take the 278-byte TLP above
and suppose its 4h is lost and the next TLP, B, is also 278 bytes. Its 3h
ends the first TLP with nullify (Framing) and opens B, so B's own 4h of
index 1 and 26 bytes completes B and not the first TLP. With the 3h of B
lost instead, the 4h of B carries a tag that does not follow, so it ends the
first TLP with nullify and is dropped.

While ``link_up`` is low, or while an Upstream adapter's PERST# is
asserted, the port cannot take data, so 3h, 4h and 7h packets are dropped
and counted and the data link layers replay them later. 1h, 2h, 5h and 6h
are still acted on, so training and PERST go on. The receive side needs
only PE. Entry 8 of the adapter's own path table matters to it only through
``tunnel_up``.

The control packets act on the port as follows, in the order in which they
arrive. Their order against the beats of TLPs and DLLPs on ``out_*`` is
free.

=====  =====================  ==================================================
PDF    Downstream adapter     Upstream adapter
=====  =====================  ==================================================
1h     one ``os_out`` pulse   one ``os_out`` pulse
2h     ``ei_out`` = bit 0     ``ei_out`` = bit 0
5h     dropped (Framing)      PERST# asserted (``perst_n_out`` low)
6h     dropped (Framing)      PERST# released, unless the router is in Sleep
=====  =====================  ==================================================

``os_out_valid`` is high for one cycle per 1h, with its 16 bytes in
``os_out_data``. While PE is clear, ``ei_out`` is 1 and ``tunnel_up`` is 0.
A tunneled packet that the adapter has begun to take by the cycle in which
PE clears is still finished, so the rest of its beats can be presented on
``out_*`` after PE reads 0, and an open TLP then ends with its nullified end
beat. An ordered set taken in that cycle pulses ``os_out`` in the next one.
Nothing else is presented on ``out_*`` or ``os_out`` while PE is clear.
``ei_out`` is 1 from reset and stays 1 after PE is set until a 2h says
otherwise.

``tunnel_up`` is high while PE is set, entry 8 is valid and the link of
entry 8's Output Adapter is up, as USB3 remote termination. It follows a
change of any of these within 2 cycles.

PERST
-----

A Downstream adapter sends PERST Active while its ``perst_n_in`` is low or
the CM has set its RST field, and PERST Inactive otherwise. It sends the
state when it becomes active, on every change and again whenever 1,024
cycles have passed since it queued its last PERST packet, so a lost PERST
packet cannot leave the far end stuck. ``perst_n_in`` is sampled on ``clk``
like every other input, so a platform signal must be synchronized to
``clk`` outside the router. A Downstream adapter drives ``perst_n_out``
high.

An Upstream adapter drives PERST# to the switch port on ``perst_n_out``. It
ignores ``perst_n_in``.

====================================================  ==========================
Event at an Upstream adapter                          ``perst_n_out``
====================================================  ==========================
Reset                                                 low (asserted)
5h received                                           low
PE clear                                              low while PE is clear
Upstream loss                                         low
The router is in Sleep                                low while in Sleep
6h received with PE set, outside Sleep                high (released)
====================================================  ==========================

PERST# is released only by a 6h, so after reset, after PE is set and after a
wake it stays asserted until the far end's next PERST Inactive, which comes
at most 1,024 cycles later while the far end's Downstream adapter is active.
The RST field of an Upstream adapter reads 1 while ``perst_n_out`` is low.

Sleep and upstream loss
-----------------------

Sleep entry waits for every PCIe adapter to be idle: its protocol store and
its egress output buffer are empty, no packet is being taken from the port
and no control packet waits to be queued. The rest of a port packet that is
only being dropped does not count as taken. An open receive TLP that waits for
its next segment does not hold Sleep off. In Sleep the datapath keeps
running, a Downstream adapter goes on sending its PERST state and an
Upstream adapter holds PERST# asserted, which ends an open receive TLP with
nullify. Every adapter also goes on repeating its electrical idle state. A
6h that arrives in Sleep has no effect and is not counted. After
the wake PERST# stays asserted until the next 6h arrives.

Upstream loss (device build) clears both PCIe adapters like every other
register and store, in the loss cycle. If ``p0_link_up`` is first low in
cycle t, then by cycle t + 4 at the latest PE reads 0, the tag is 0,
``perst_n_out`` of adapter 8 is low, ``ei_out`` is 1, ``tunnel_up`` is 0 and
a TLP that was open toward a port has ended with a nullified end beat. The
rest of a packet that a port was sending at the loss is taken and dropped
without a count. The adapter holds nothing of it, so it reads empty as soon
as its stores are flushed, even when the port never finishes that packet. Nothing of this is counted, as the counters return to zero
too. The host build has no upstream loss. There the loss of the link of
entry 8's Output Adapter drops ``tunnel_up`` and ends an open receive TLP,
and the lane egress discards what the adapter still sends it.

Throughput
----------

Each PCIe adapter forwards at least 17.8 bytes per cycle (64 Gb/s) of data
link layer bytes in each direction at once. It is measured over 20,000
cycles with 278-byte TLPs (256 payload bytes) and one Ack DLLP per four
TLPs, on a USB4 port that also carries a loaded USB3 tunnel, and the lane
targets must still hold in that run.

.. include:: interface_hia.rst

Requests that meet on one resource
==================================

==================================================  ===================================================================
Requests                                            Outcome
==================================================  ===================================================================
Configuration write and lookup of one path entry    The lookup sees the old or the new entry whole, never a mix. A lookup
                                                    requested in a later cycle than the commit sees the new entry.
Two egresses request one ingress                    Granted round robin. The loser refunds its credit and decides again.
Flush and dequeue of one path                       A packet already being read finishes. Requests decided before the
                                                    crossbar applied the removal are refused and the egress refunds.
Enqueue event and removal of its path               The crossbar may still count the late event. The request for its
                                                    packet is refused and the credit refunded.
CM retry and a new request                          The duplicate filter answers a retried Write Request without writing
                                                    it. A new request has a new sequence number or CRC and is executed.
Credit grant (ADD, SET, refund) and a debit         Both apply in that cycle.
of one HopID in one cycle
Acknowledgement and retransmit timer in one cycle   The event is retired. One more copy may be sent and its
                                                    acknowledgement is ignored.
Hot Plug Events of two ports in one cycle           Both are queued, in an order that is free.
Wake and a CM write to ROUTER_CS_3 or ROUTER_CS_5   The wake is applied after the write, so Sleep, Configuration Valid
in one cycle                                        and TopologyID Valid end clear. The other written fields are taken.
Sleep entry and a CM write to ROUTER_CS_5           Entry waits for a later cycle in which no such write is taken.
in one cycle                                        A wake that was kept before it stays kept.
Sleep entry and a plug or unplug                    Entry waits (see Hot Plug Events and Sleep).
Counter increment and clear in one cycle            The counter reads 1.
Counter increment and read in one cycle             The read returns the value before or after the increment, which is kept.
Path write and unplug walk on one entry             The walk wins. Path space accesses of that adapter are held from walk
                                                    cycle 1 to 128 and then take effect after the walk (see "Path tables").
Upstream loss and anything else                     Upstream loss wins. Everything it clears is cleared in that cycle.
Link Recovery and a packet half handed over         The rest is discarded and counted, the packet is not pending.
Link down and a packet half received                The packet is poisoned at its delivered end (Framing). A start that
                                                    would have shared the beat of the missing end never arrives.
Link Recovery or link down and a transmit beat      The beat is withdrawn. The packet that ends in it is discarded and
holding one packet's end and the next one's start   counted (see Link up and Link Recovery). The packet that starts in it
                                                    was not handed over: on link down it is dropped with the buffer, in
                                                    Recovery it stays and is sent whole in a later beat, unless
                                                    upstream loss has written it off (see "Upstream loss").
Receive start inside the spacing window             The later packet is dropped whole (RxOverrun) and its credit returned.
PCIe control packet and TLP segments                They take turns between packets, the kind that did not go last going
                                                    first.
PCIe RST write and a PERST resend in one cycle      One PERST packet is queued, with the new state.
5h or 6h and PE cleared in one cycle                PE clear wins. The packet is dropped as NoPath and PERST# is
                                                    asserted.
6h and Sleep entry in one cycle                     Sleep wins, so PERST# stays asserted until a 6h after the wake.
PCIe tunnel going down and a TLP being received     The TLP ends with nullify, and later segments of it find no open TLP
                                                    and are dropped (Framing).
==================================================  ===================================================================

Verification observation points
===============================

The bound checker of each top (instance ``u_state_chk``, module
``hu_top_state_chk``) carries the signals below, so a testbench can read
them by hierarchical name, for example
``hu_dev_tb.dut.u_state_chk.disconnect_clear`` when the device top is
instance ``dut`` of ``hu_dev_tb``. The first three are plain ANDs of status
bits that the units drive from registers, so each describes the state of the
cycle in which it is read. ``disconnect_clear`` is kept by the checker
itself.

=====================================  ================================================================
Signal                                 High in a cycle in which
=====================================  ================================================================
``u_state_chk.sleep_idle``             the router is idle as Sleep entry defines it
``u_state_chk.stores_clear``           no path table entry other than HopID 0 is valid in any adapter,
                                       every packet store is empty (free count at its full value), and
                                       every egress output buffer and USB3 store is empty
``u_state_chk.credits_clear[p]``       every credit counter, shared counter and pending count of the
                                       lane egress of port p is at its link-down value
``u_state_chk.disconnect_clear``       ``p0_link_up`` is low and, counting from the first cycle in
                                       which it was low, ``stores_clear`` and each bit of
                                       ``credits_clear`` have been high in at least one cycle up to
                                       this one
=====================================  ================================================================

The disconnect target is that ``disconnect_clear`` is high in at least one
cycle within 300 cycles after the first cycle in which ``p0_link_up`` is
low. The stores and the credits need not be clear in the same cycle,
because each lane partner answers the Link Recovery request at its own
time. For example, a partner that resynchronizes quickly can set its lane's
credits again before another port's egress has let go of a packet that its
partner still holds. In the device build the checker asserts the target for
``stores_clear`` (``a_loss_stores``) and for each bit of ``credits_clear``
(``a_loss_clear``, one per lane egress). The host build has no upstream
loss, so there ``disconnect_clear`` stays low. The checker also asserts that
``sleep_ready`` rises only two cycles after ``sleep_idle`` was high
(``a_sleep_after_idle``).

What is not in this router
==========================

DisplayPort tunneling, time synchronization (the TMU registers are stored
only), USB3 Gen T, asymmetric links and inter-domain paths are not
implemented. The PCIe adapters carry data link layer packets only, and the
MSI and MSI-X support that the reference asks of a PCIe host router belongs
to its host controller, which is outside this router. Inter-Domain and
Enhanced Notification Acknowledgement packets addressed to this router are
dropped and counted.

Host interface adapter
======================

The host interface adapter (adapter 5 of the host build) connects the
connection manager (CM) software to the router through two rings of
descriptors in host memory. The adapter is an AXI4 master with 256-bit data
that reads and writes those rings and the packet buffers they point to. The
CM programs it through an AXI4-Lite register slave, and one interrupt line
reports completions and errors. This is our own interface, not the standard
USB4 host interface.

The transmit ring carries packets from the CM into the router. Every packet
enters the router at adapter 5 with the input HopID given in its descriptor,
and the path table of adapter 5 decides where it goes, except that HopID 0
always goes to the control unit. The receive ring carries every packet that
the router sends to adapter 5 into buffers that the CM has posted.

Memory layout
-------------

Every AXI beat is 32 bytes, and memory byte ``A`` sits on data bits
``8*(A mod 32)+7 : 8*(A mod 32)``, as AXI defines.

Descriptors are 32 bytes, so one descriptor is one beat. A descriptor is read
as eight 32-bit little-endian words, DW0 to DW7, DW ``k`` at byte offset
``4*k``. That is how a C structure of ``uint32_t`` lays it out on a
little-endian host.

Packet buffers hold the transport-layer payload in wire order: payload byte 0
at the buffer address, byte 1 after it, and so on. The router sees a DW of a
payload with its byte 0 in bits 31:24, so a 32-bit word of a control packet
is stored most significant byte first. For example, a Read Request whose
route string high DW is ``0x00000000``, route string low DW ``0x00000001``,
DW3 ``0x00402000`` and CRC ``0x1234ABCD`` is stored as the bytes
``00 00 00 00 00 00 00 01 00 40 20 00 12 34 AB CD`` from the buffer address
upwards. The CM builds control packets whole: route string high, route
string low, DW3, data DWs and CRC, exactly as they travel.

Every buffer and every descriptor ring must be 32-byte aligned. A ring must
not cross a 4 GiB boundary. A buffer may cross a 4 KiB boundary, because
the adapter splits any burst that would.

Transmit descriptor
-------------------

The CM fills DW0 to DW3. The adapter writes DW7 back and leaves the others
alone.

=====  ======  =========  ============================================
DW     Bits    Field      Meaning
=====  ======  =========  ============================================
0      31:0    ADDR_LO    Buffer address bits 31:0 (bits 4:0 zero)
1      31:0    ADDR_HI    Buffer address bits 63:32
2      8:0     LENGTH     Payload bytes, 1 to 256
2      19:16   PDF        PDF of the transport header
2      20      SUPPID     SuppID of the transport header
2      30:24   HOPID      Input HopID at adapter 5
3      0       INT        Set TX_DONE in INT_STATUS on completion
3      1       NOWB       Complete without writing DW7 back
7      0       DONE       Written as 1 on completion
7      3:1     STATUS     Completion status (below)
=====  ======  =========  ============================================

All other bits are reserved. The adapter ignores them and DW4 to DW6.

======  ==========  ===========================================================
Code    Name        Meaning
======  ==========  ===========================================================
0       OK          The packet entered the router
1       NO_PATH     HOPID is not 0 and its path table entry is not valid
2       BAD_LENGTH  LENGTH is 0 or above 256, nothing was read
3       BAD_ADDR    ADDR_LO bits 4:0 are not zero, nothing was read
======  ==========  ===========================================================

LENGTH is checked first, then the alignment and then the path, and the first
check that fails gives the status. A packet with status other than OK is not
sent, but its descriptor completes in order like any other.

For a HopID other than 0 the adapter takes Output Adapter and Output HopID
from the path table entry of adapter 5 when the descriptor arrives. For
HopID 0 it sends the packet to the control unit (adapter 0, HopID 0). The
packet carries PDF, SuppID, LENGTH and the input HopID into the router.
Because descriptors are read ahead, a path change applies to descriptors
read after it, so the CM should let the ring drain (CONS equal to PROD)
before it changes a path that the ring uses.

For example, a Read Request of ROUTER_CS_0 is a 16-byte packet on HopID 0
with PDF 1h, so its descriptor has DW2 ``0x00010010``, and the CM stores the
route string, DW3 and CRC of the request in its buffer as shown above.

Receive descriptor
------------------

The CM fills DW0 to DW2 and posts the descriptor. Every receive buffer must
hold 256 bytes. The adapter writes DW4 to DW7 back in one beat and leaves DW0
to DW3 alone.

=====  ======  =========  ============================================
DW     Bits    Field      Meaning
=====  ======  =========  ============================================
0      31:0    ADDR_LO    Buffer address bits 31:0 (bits 4:0 zero)
1      31:0    ADDR_HI    Buffer address bits 63:32
2      0       INT        Set RX_DONE in INT_STATUS on completion
4      31:0    HEADER     Transport header of the packet (below)
5      8:0     LENGTH     Payload bytes, 1 to 256
5      22:16   IN_HOPID   HopID at which the packet entered the router
5      27:24   IN_ADP     Adapter at which the packet entered the router
6      31:0    (zero)     Written as 0
7      0       DONE       Written as 1
7      3:1     STATUS     0 OK, 4 POISONED
=====  ======  =========  ============================================

HEADER is the transport header as it would travel on a link from adapter 5:
PDF in 31:28, SuppID in 27, bits 26:23 zero, the Output HopID of the path
(HopID 0 for control packets) in 22:16, Length in 15:8 (00h for 256 bytes)
and the HEC over bits 31:8 in 7:0. ADDR_LO bits 4:0 are ignored for a
receive buffer, which is taken as 32-byte aligned. Packets that the router
makes itself (responses, Notifications and Hot Plug Events) show IN_ADP 0
and IN_HOPID 0.

Only the payload bytes are written. The last beat of a packet carries byte
strobes for its LENGTH bytes only, so the rest of the buffer keeps its old
contents. A poisoned packet is written whole and completes with status
POISONED, so the CM must not trust its contents.

Rings
-----

A ring is SIZE descriptors at BASE, and descriptor ``i`` sits at
``BASE + 32*i``. The CM owns the producer index (PROD) and the adapter owns
the consumer index (CONS), both counting 0 to SIZE-1 and wrapping to 0. The
descriptors from CONS up to but not including PROD belong to the adapter, so
the ring is empty when PROD equals CONS, and it holds at most SIZE-1
descriptors. SIZE 0 means 65536.

On the transmit ring the CM writes descriptors and then PROD. The adapter
fetches them in order, sends their packets, writes DW7 back and then advances
CONS past the descriptor. On the receive ring the CM posts empty buffers by
writing descriptors and then PROD. For every packet that the router sends to
adapter 5, the adapter takes the descriptor at CONS, writes the payload,
waits for the write response, writes DW4 to DW7, waits again and then
advances CONS. In both rings CONS moves only after the descriptor's write-back
has its write response, so once the CM reads CONS past a descriptor, that
descriptor and its buffer are complete in memory. A transmit descriptor with
NOWB set advances CONS in its turn without a write.

While the receive ring has no posted buffer, or is disabled, packets wait in
the adapter's 16-beat output buffer and then in the router, and nothing is
dropped.

Starting and stopping
~~~~~~~~~~~~~~~~~~~~~

To start a ring the CM writes BASE, SIZE and CONS (normally 0), writes PROD,
and sets the ring's enable bit in CTRL. The ring starts running once it is
idle (its BUSY bit clear) and fetches from CONS onwards. Writes to BASE, SIZE
and CONS are ignored while the ring runs or is busy. PROD can be written at
any time and must stay below SIZE.

Clearing the enable bit stops new fetches. A transmit descriptor that was
already fetched is still sent and completed, and a receive packet whose write
has started is completed. Prefetched receive descriptors are dropped, so
after a restart they are fetched again from CONS. BUSY stays set until no
AXI transaction of the ring is outstanding and no packet of the ring is in
the adapter.

Interrupts
----------

INT_STATUS has five bits, each cleared by writing 1 to it. A bit that is
set and cleared in the same cycle stays set. The interrupt
output is ``|(INT_STATUS & INT_MASK)`` while IRQ_EN is set, and low
otherwise.

A completion whose descriptor has INT set makes TX_DONE or RX_DONE pending.
With HOLDOFF 0 a pending bit sets its INT_STATUS bit in the next cycle, so
every completion is seen. With a nonzero HOLDOFF, after either DONE bit is
set no further DONE bit is set for HOLDOFF cycles, and completions in that
time stay pending and are reported together when it ends.

Errors
------

A SLVERR or DECERR response on a read (R) or write response (B) of a ring
stops that ring. The error is taken in ring order, when the failed
descriptor reaches the point where it would complete, so every descriptor
before it completes normally. The adapter then sets the ring's error bit,
records the response and its source in ERR_STATUS, sets TX_ERR or RX_ERR in
INT_STATUS and clears the ring's running state. CONS stays at the descriptor
whose transaction failed, and no later descriptor of the ring completes.

On the transmit ring, an error response on any beat of a buffer read or on a
descriptor read is seen before the packet would enter the router, so neither
that packet nor any later one is sent. A write-back error is seen only after
the packet was sent, and a few later packets may have been sent and their
write-backs issued by then. CONS is what tells the CM how far the ring
completed, and after a restart from CONS those packets are sent again.

After a write-back error on either ring, DW7 of each descriptor reads as
follows:

==================================  ==========================================
Descriptor                          DW7
==================================  ==========================================
Before CONS                         DONE 1 and its status, as for any completion
At CONS (the failed write-back)     Whatever the memory kept of the failed write
After CONS, write-back issued       DONE 1 and its status
After CONS, write-back not issued   Left as the CM wrote it
==================================  ==========================================

A write-back counts as issued once its AW transfer is accepted. The adapter
issues no write-back once the ring has stopped on the error, and at most four
await their responses, so at most three descriptors after CONS can show
DONE. On the transmit ring a descriptor after CONS can have had its packet
sent without showing DONE, which is why the CM goes by CONS and not by DONE.

Only the first error of a ring is recorded until the CM clears the ring's
error bit in ERR_STATUS. To recover, the CM clears the enable bit, waits for
BUSY to clear, clears the error, sets CONS to the descriptor to resume from
and enables the ring again. A receive packet whose data write failed is lost,
and so is any receive packet whose write had started when the ring stopped.
A receive write-back error can likewise leave DONE set in up to three
later descriptors, as the table above gives, and their packets are lost
too.

Registers
---------

The AXI4-Lite slave decodes byte addresses 11:0, and every register is
32 bits wide. An unmapped address reads as zero and ignores writes. Every
response is OKAY. Byte strobes are ignored and a write updates the whole
register.

=======  ============  ======  ==============================================
Offset   Name          Access  Contents
=======  ============  ======  ==============================================
000h     ID            RO      48494101h
004h     CTRL          RW      Ring enables and state
008h     ERR_STATUS    RW1C    First error of each ring
00Ch     INT_STATUS    RW1C    Interrupt causes
010h     INT_MASK      RW      1 passes the INT_STATUS bit to the interrupt
014h     INT_CTL       RW      Interrupt enable and holdoff
020h     TX_BASE_LO    RW      Transmit ring base 31:5 (bits 4:0 read 0)
024h     TX_BASE_HI    RW      Transmit ring base 63:32
028h     TX_SIZE       RW      Transmit ring size in 15:0
02Ch     TX_PROD       RW      Transmit producer index in 15:0
030h     TX_CONS       RW      Transmit consumer index in 15:0
040h     RX_BASE_LO    RW      Receive ring base 31:5 (bits 4:0 read 0)
044h     RX_BASE_HI    RW      Receive ring base 63:32
048h     RX_SIZE       RW      Receive ring size in 15:0
04Ch     RX_PROD       RW      Receive producer index in 15:0
050h     RX_CONS       RW      Receive consumer index in 15:0
=======  ============  ======  ==============================================

Every register resets to 0 except ID.

CTRL
~~~~

=====  =======  ======  ================================================
Bits   Field    Access  Meaning
=====  =======  ======  ================================================
0      TX_EN    RW      Enable the transmit ring
1      RX_EN    RW      Enable the receive ring
8      TX_BUSY  RO      Transmit ring has work in the adapter
9      RX_BUSY  RO      Receive ring has work in the adapter
16     TX_RUN   RO      Transmit ring is running
17     RX_RUN   RO      Receive ring is running
24     SLEEP    RO      The router was in Sleep in the previous cycle
=====  =======  ======  ================================================

ERR_STATUS
~~~~~~~~~~

=====  =======  ======  ================================================
Bits   Field    Access  Meaning
=====  =======  ======  ================================================
0      TX_ERR   RW1C    Transmit ring stopped on an error
1      RX_ERR   RW1C    Receive ring stopped on an error
5:4    TX_RESP  RO      Response code of the transmit error
7:6    RX_RESP  RO      Response code of the receive error
10:8   TX_SRC   RO      Source of the transmit error
14:12  RX_SRC   RO      Source of the receive error
=====  =======  ======  ================================================

Clearing an error bit also clears its RESP and SRC fields.

=====  ==============================  ======================================
SRC    Transmit ring                   Receive ring
=====  ==============================  ======================================
1      Descriptor read (R channel)     Descriptor read (R channel)
2      Buffer read (R channel)         Buffer write (B channel)
3      Write-back (B channel)          Write-back (B channel)
=====  ==============================  ======================================

INT_STATUS and INT_MASK
~~~~~~~~~~~~~~~~~~~~~~~

=====  =======  ================================================
Bit    Name     Set when
=====  =======  ================================================
0      TX_DONE  A transmit descriptor with INT set completed
1      RX_DONE  A receive descriptor with INT set completed
2      TX_ERR   The transmit ring stopped on an error
3      RX_ERR   The receive ring stopped on an error
4      WAKE     The router left Sleep (see Sleep below)
=====  =======  ================================================

INT_CTL
~~~~~~~

=====  =======  ======  ================================================
Bits   Field    Access  Meaning
=====  =======  ======  ================================================
0      IRQ_EN   RW      Drive the interrupt output
31:16  HOLDOFF  RW      Cycles between DONE reports, 0 for every one
=====  =======  ======  ================================================

Sleep
-----

The CM puts the host router to Sleep like any other router, by a Write
Request on the transmit ring that sets Sleep in ROUTER_CS_5, and it does so
after every other router is asleep. The rules of entry and wake are in the
interface specification (Sleep). The adapter's part in them is this:

* Entry waits until the adapter is idle: TX_BUSY and RX_BUSY are clear and
  the output buffer holds no packet. Receive descriptors read ahead and
  waiting for a packet do not keep the router awake, so the receive ring
  stays enabled through Sleep.
* The rings, the AXI4 master and the AXI4-Lite registers keep working in
  Sleep. Every register can be read and written, and a transmit descriptor
  posted in Sleep is sent like any other. A packet sent in Sleep does not
  wake the router by itself. To wake it the CM writes ROUTER_CS_5 with
  Sleep clear, or a wake source of the router fires.
* SLEEP in CTRL reads ``sleep_ready`` of the cycle before the read is
  accepted.
* Every wake sets WAKE in INT_STATUS. If ``sleep_ready`` is first low in
  cycle w, WAKE is set at the end of cycle w. A read of INT_STATUS accepted
  in cycle w returns WAKE as it was before, and one accepted in cycle w + 1
  or later returns it set. With WAKE set in INT_MASK and IRQ_EN set, ``irq``
  is high from cycle w + 1 until the CM clears WAKE. A write of 1 to WAKE
  accepted in cycle w leaves it set.

The wake that follows a wake kept during entry (one cycle in Sleep) sets
WAKE in the same way, so the CM learns of every return to state 1 that
follows a Sleep request and must enumerate the router again.

AXI4 master
-----------

The master issues INCR bursts of 32-byte beats (AxSIZE 5) of 1 to 8 beats,
and never crosses a 4 KiB boundary within a burst. Every write beat of a
burst is on the W channel in the order of the AW requests. IDs name the
stream, and the adapter relies on AXI's in-order return within an ID.

=====  ===================================  ===================================
ID     Reads                                Writes
=====  ===================================  ===================================
0      Transmit descriptors                 Transmit write-back
1      Transmit buffers                     Receive buffers
2      Receive descriptors                  Receive write-back
=====  ===================================  ===================================

The adapter accepts every R and B beat in the cycle it is offered (RREADY
and BREADY are high out of reset), because it reads only into room it has
reserved. Each ring reads up to four descriptors ahead. The transmit ring
reads buffers into a 16-beat data buffer, so two maximum packets or more
smaller ones are read at once, and up to four packets wait there for the
router. The receive ring writes up to four packets at once. Each ring has up
to four write-backs awaiting their responses.

Router side
-----------

Transmit packets enter the router's protocol buffer of adapter 5 one beat per
cycle when it is ready, each whole and in ring order. A packet whose data has
all arrived follows the one before it with no idle cycle between them. A packet starts only
once all of its data has arrived, so an error response on a buffer read
never leaves part of a packet in the router. Packets from the crossbar are written to the
adapter's output buffer of 16 beats, in either internal form, and a beat's
room is returned to the crossbar when the beat leaves that buffer for the
head DW merge, which puts a head DW back in front of the payload before the
packet is written to memory. Transmit packets enter the router without a
head DW. The adapter counts a transmit
packet without a valid path in the NoPath error counter of adapter 5, and
counts every packet it sends into the router in the counter set of its path
when the path has CE set.

A router clear (``clear``) is registered at the adapter's input and acts a
cycle after the clear itself, in the same cycle as in the crossbar (see
"Upstream loss"). It empties the output buffer, and the crossbar counts its
16 beats of room afresh. A receive packet whose buffer write had
started is finished with write strobes off for its remaining beats and
completes with status POISONED. A transmit packet that is entering the router
at the clear is cut off and dropped, and its descriptor still completes with
status OK.

.. =============================================================================
.. interface.rst : ports, clocks, behavior and registers of zt_top
.. =============================================================================

##########################
Zanzibar-TSN interface
##########################

1 Design
========

Zanzibar-TSN (``zt_top``) is an eight-port 1 Gb/s Ethernet switch with a shared
cell buffer, eight traffic classes per port, time-triggered egress and an IEEE
1588 transparent clock that edits event messages while they leave. A host port
(buffer port 8) reaches the switch through two AXI4-Stream interfaces, and all
registers and tables are reached through an APB4 slave.

The core runs from ``i_clk`` at 62.5 MHz. Each port moves two bytes per core
cycle in each direction over a 16-bit, double-width form of GMII. Frame byte 0
of a receive frame may sit in either byte lane, and the switch aligns it.

2 Ports
=======

2.1 Signal list
---------------

The ports of ``zt_top`` are listed in the following table. Port ``p`` runs from
0 to 7. Vectors indexed by port are packed with port 0 in the low bits.

=========================  =====  =============  ================================================
Signal                     Dir    Width          Description
=========================  =====  =============  ================================================
i_clk                      in     1              Core clock, 62.5 MHz
i_rst_n                    in     1              Core reset, synchronous, active low
i_rx_clk[p]                in     8              Receive clock of port p, 62.5 MHz ±100 ppm
i_rx_rst_n[p]              in     8              Receive reset of port p, synchronous to i_rx_clk[p]
i_rx_data[p]               in     8 × 16         Receive data, byte lane 0 in bits 7:0
i_rx_dv[p]                 in     8 × 2          Receive data valid, one bit per byte lane
i_rx_er[p]                 in     8 × 2          Receive error, one bit per byte lane
o_tx_data[p]               out    8 × 16         Transmit data, byte lane 0 in bits 7:0, on i_clk
o_tx_en[p]                 out    8 × 2          Transmit enable, one bit per byte lane
o_tx_er[p]                 out    8 × 2          Transmit error, one bit per byte lane
i_psel                     in     1              APB4 select
i_penable                  in     1              APB4 enable
i_pwrite                   in     1              APB4 write
i_paddr                    in     16             APB4 byte address
i_pwdata                   in     32             APB4 write data
i_pstrb                    in     4              APB4 write strobes
i_pprot                    in     3              APB4 protection, ignored
o_pready                   out    1              APB4 ready
o_prdata                   out    32             APB4 read data
o_pslverr                  out    1              APB4 error
i_htx_tvalid               in     1              Host transmit stream valid
o_htx_tready               out    1              Host transmit stream ready
i_htx_tdata                in     32             Host transmit data, first byte in bits 7:0
i_htx_tkeep                in     4              Host transmit byte enables, contiguous from bit 0
i_htx_tlast                in     1              Host transmit last beat of a frame
i_htx_tuser                in     21             Host transmit sideband (section 2.3)
o_hrx_tvalid               out    1              Host receive stream valid
i_hrx_tready               in     1              Host receive stream ready
o_hrx_tdata                out    32             Host receive data, first byte in bits 7:0
o_hrx_tkeep                out    4              Host receive byte enables, contiguous from bit 0
o_hrx_tlast                out    1              Host receive last beat of a frame
o_hrx_tuser                out    88             Host receive sideband (section 2.4)
o_pps                      out    1              Pulse per second of the time of day
i_capture[1:0]             in     2              Asynchronous capture inputs, rising edge
o_irq                      out    1              Interrupt, level, active high
=========================  =====  =============  ================================================

2.2 GMII lanes
--------------

A receive beat carries two bytes. Lane 0 (bits 7:0) is earlier on the wire than
lane 1 (bits 15:8) by 8 ns. A frame starts with a preamble of 0x55 bytes and the
SFD 0xD5, either of which may fall in either lane, and ends with the FCS. A lane
with ``rx_dv`` low carries no byte. Between two frames ``rx_dv`` is low in both
lanes for at least one beat. ``rx_er`` with ``rx_dv`` high in any lane marks the
frame as a PHY error.

The transmit MAC sends seven 0x55 bytes, the SFD and the frame with its FCS, and
keeps at least 12 idle byte times between frames. A frame may start in either
lane. ``o_tx_er`` is driven high with ``o_tx_en`` on every byte of a frame that
the switch must abort (underrun); its FCS is then also wrong.

2.3 Host transmit sideband
--------------------------

``i_htx_tuser`` is sampled with the first beat of each frame and ignored on the
other beats. Its fields are given in the following table.

=======  =========  =============================================================
Bits     Field      Meaning
=======  =========  =============================================================
20       LOOKUP     1: forward by the forwarding table as from port 8. 0: direct
19:12    PORT_MASK  Direct destination ports (LOOKUP = 0)
11:9     TC         Traffic class for a direct frame
8        TS_REQ     Return the egress SFD time through the timestamp FIFO
7:0      TAG        Returned with the timestamp
=======  =========  =============================================================

A host frame contains the destination address through the last data byte, without
FCS. The switch appends the FCS. A frame shorter than 60 bytes is padded with
zero bytes to 60 before the FCS. A frame of more than 1,996 data bytes is cut at
2,000 bytes with a jabber error and dropped.

2.4 Host receive sideband
-------------------------

``o_hrx_tuser`` is valid with the first beat of each frame and zero on the other
beats. Its fields are given in the following table.

=======  =========  =============================================================
Bits     Field      Meaning
=======  =========  =============================================================
87:84    IN_PORT    Ingress port
83:80    REASON     Why the frame reached the host (table in section 5.4)
79:32    SEC        Ingress SFD time of day, seconds
31:0     NS         Ingress SFD time of day, nanoseconds
=======  =========  =============================================================

Frames to the host carry their FCS as received. A frame that arrived with a bad
FCS is never delivered to the host. The host receive path is store-and-forward,
so a frame is streamed only when its last byte and status are known.

3 Clocks and resets
===================

3.1 Domains
-----------

The design has nine clock domains. The core domain (``i_clk``, ``i_rst_n``)
holds all logic except the receive front ends of the eight ports, each of which
runs on ``i_rx_clk[p]`` with ``i_rx_rst_n[p]``. APB4, both host streams and all
transmit outputs are synchronous to ``i_clk``. Every reset is synchronous and
active low, and must be held for at least 4 cycles of its own clock.

At power-up every reset is asserted from the first clock edge, and the core
reset and each receive reset must overlap. Neither of the two is released before
the other has been held for 4 cycles of its own clock and 4 more cycles of the
releasing domain's clock have passed. After power-up any domain can be reset
alone at any time, also directly after its previous reset.

3.2 Reset of one domain
-----------------------

Each case in the following table gives what a reset of one domain alone does.

=====================  ========================================================================
Reset                  Behavior
=====================  ========================================================================
i_rx_rst_n[p] alone    A frame in flight on port p is ended towards the core with a reset
                       error and is dropped, or sent with a bad FCS if its egress has started.
                       The port ignores its PHY until the reset ends and a complete preamble
                       and SFD have been received. Every other port is unaffected.
i_rst_n alone          All queues, tables, counters and registers return to their reset
                       values. Frames in the buffer are lost. Transmit outputs go idle in the
                       cycle after reset is sampled. Receive ports stop writing into the core
                       and resume with the first frame whose SFD arrives after INIT_DONE.
=====================  ========================================================================

A reset of either domain of port p empties its receive FIFO. The domain in reset
requests a restart, and the other domain holds its side empty and answers. Both
sides accept words again only after this exchange, so no word written before the
reset is read after it. A domain reset again while the answer to its previous
restart is still on its way waits for that answer to clear first, which can
lengthen the restart by one more exchange.

3.3 First cycle after reset
---------------------------

The following table gives the first cycle in which each port accepts a transfer
after ``i_rst_n`` rises. Cycle 0 is the first rising edge of ``i_clk`` that
samples ``i_rst_n`` high.

=========================  ==================================================================
Port                       First accepting cycle
=========================  ==================================================================
APB4                       Cycle 0. Every access completes, tables with wait states until
                           STATUS.INIT_DONE
Host transmit stream       The first cycle with STATUS.INIT_DONE set; o_htx_tready is low
                           during reset and until then
Host receive stream        o_hrx_tvalid is low during reset and until INIT_DONE
Receive port p             A frame whose SFD is received after INIT_DONE is set, with
                           i_rx_rst_n[p] high
=========================  ==================================================================

INIT_DONE is set within 1,100 cycles of the end of a core reset, when the buffer's
free list is filled and every forwarding table set has been cleared.

4 Frame forwarding
==================

4.1 Classification
------------------

A frame is tagged when its EtherType at bytes 12 and 13 is 0x8100, and its VID
and PCP come from the tag, VID 0 included. An untagged frame takes the port's PVID, and its
traffic class is the port's DEF_TC. A tagged frame's traffic class is its PCP.
Frames are forwarded with their tags unchanged. There is no VLAN membership
check.

A PTP message in a supported encapsulation (section 6.1) takes the ingress
port's PTP_TC as its class, so a Follow_Up stays behind its Sync.

4.2 Destinations
----------------

The forwarding table is looked up with (DA, VID). A hit on a static entry gives
its port mask, and a hit on a learned entry gives its port. A miss, a broadcast
and a group DA without a static entry are flooded to the ingress port's
FLOOD_MASK. The ingress port is always removed from the destination set. A frame
with no destination left is dropped and counted (DROP_DEST). A frame from a port
whose RX_EN is clear is dropped, and no frame is sent to a port whose TX_EN is
clear.

Host frames with LOOKUP set are looked up as if received on port 8. Host frames
with LOOKUP clear go to PORT_MASK with class TC and no lookup.

4.3 Forwarding table
--------------------

The table has 1,024 sets of four ways. The set of a key is bits 9:0 of the
CRC-32 of IEEE 802.3 (reflected, initial value 0xFFFFFFFF, final inversion, as
computed by zlib's ``crc32``) over eight bytes: the six DA bytes in wire order,
then the VID as two bytes, most significant first, with the top four bits zero.

The source address of every frame that ends without error, from a port with
LEARN_EN set, whose SA is not a group address, is learned. Learning refreshes an
existing learned entry, moves it to the new port if it has moved, and never
changes a static entry. A new entry takes a free way. A learn into a set with no
free way is refused and counted (LEARN_REFUSED). Host frames are never learned.
Learns are queued and may take effect up to 64 cycles after the frame ends. A
learn queue overflow drops the learn and counts it as refused.

Aging runs when CTRL.AGE_EN is set. Every AGE_PERIOD cycles each learned entry's
age is advanced by one, and an entry whose age would pass 2 is removed and
counted (AGE_REMOVED). A frame whose SA hits an entry resets its age to 0. An
entry not refreshed is therefore removed between 2 and 3 periods after its last
frame. A sweep of the table takes up to 5,000 cycles, so AGE_PERIOD must be at
least 8,192. Clearing AGE_EN stops a sweep in progress.

4.4 Queues and transmission selection
-------------------------------------

Each port has eight queues, one per class, and the host has one queue. Frames
leave each queue in order. At every frame boundary the port sends from the
highest non-empty class. Frames of different classes on one port may pass each
other, frames of one class never do.

4.5 Cut-through
---------------

A frame from a MAC port becomes eligible for egress at its decision point, the
later of 64 received bytes and the end of the header fields needed to forward
it. For a Follow_Up, and for a Sync or Delay_Req whose correction goes into the
two-step table, it is the end of PTP byte 32, and for a Delay_Resp the end of PTP
byte 54. A frame from the host is eligible only when its last byte has been
stored. A frame may start leaving while it is still being received.

4.6 Admission
-------------

The buffer holds 2,048 cells of 64 bytes. Each queue has a RESERVE and a LIMIT
in cells (QCFG registers). A queue's cells are charged first to its reserve and
then to the shared pool, which holds the cells left after every reserve and two
cells per ingress port. A queue never holds more than LIMIT cells. A class with a
non-zero reserve is a scheduled class. Frames of other queues never take cells
from a reserve.

At its decision a copy is admitted to a queue only if the queue can be charged
for a frame of MAX_LEN of the ingress port. The charge is reduced to the real
length when the frame ends. A copy that is refused is dropped and counted
(DROP_NO_CELL) without affecting other copies.

4.7 Errors
----------

Each error has one outcome, as the following table shows. Every drop is counted
on the port named in the counter list (section 7.5).

======================================================  ===========================================
Condition                                               Outcome
======================================================  ===========================================
Bad FCS, PHY error, jabber, receive reset, known        Dropped
before egress starts
The same, after egress has started                      Sent with a bad FCS
Runt, fewer than 64 bytes including FCS                 Dropped
No cell for a copy at the decision                      That copy dropped
Egress underrun                                         Bad FCS and o_tx_er, counted
======================================================  ===========================================

A frame is a jabber when it passes the port's MAX_LEN bytes including FCS. It is
ended there with a jabber error, and the rest of it is ignored. A frame is ended
in the same way at the first byte received with ``rx_er``, so a PHY error before
the decision point always drops the frame.

5 Time base and transparent clock
=================================

5.1 Counters
------------

The time of day (ToD) and the residence counter (RC) each hold 48-bit seconds,
30-bit nanoseconds that wrap at 10^9, and a 32-bit fraction of a nanosecond.
Both advance every core cycle by the addend ADDEND_NS.ADDEND_FRAC, 16.0 ns after
reset. The ToD also advances by SLEW (signed, 2^-32 ns per cycle). Software can
set or step the ToD. The RC is never set, stepped or slewed.

A third accumulator, RR_ACC, advances every cycle by the addend times RR_EPS and
is used in the correction (section 5.3).

5.2 Stamps
----------

An ingress stamp refers to the rising edge of ``i_rx_clk[p]`` that samples the
beat holding the SFD, plus 8 ns when the SFD is in lane 1, minus RX_PHY_LAT. Its
error is within ±4 ns plus the counter's own resolution. An egress stamp refers
to the rising edge of ``i_clk`` that launches the SFD on ``o_tx_data``, plus 8 ns
when the SFD is in lane 1, plus TX_PHY_LAT, and is exact to the counter.

5.3 Correction
--------------

The clock corrects PTP version 2 event messages as given in section 6. The value
added to correctionField, in units of 2^-16 ns, is

    (RC_egress - RC_ingress) + (RR_ACC_egress - RR_ACC_ingress) + LD

where LD is the ingress port's LINK_DELAY for a Sync in peer-to-peer mode and 0
otherwise. While RR_EPS is constant this is the residence time times
RR = 1 + RR_EPS × 2^-41. A change of RR_EPS or of the addend during residence is
applied only to the time after the change. A residence of up to 3 s, across
seconds rollovers, is corrected exactly.

5.4 Host reasons
----------------

The REASON field of the host receive sideband takes the values in the following
table.

=====  ============  ==========================================
Value  Name          Meaning
=====  ============  ==========================================
1      FLOOD         Flooded with port 8 in the flood mask
2      FDB           Forwarding table entry includes port 8
3      PTP_TRAP      General PTP message trapped
4      PTP_COPY      General PTP message copied
=====  ============  ==========================================

5.5 PPS and captures
--------------------

``o_pps`` rises in the first core cycle whose ToD has passed a whole second and
stays high for PPS_WIDTH cycles. Each capture input is synchronized, and its
rising edge latches the ToD of the edge, with the synchronizer delay removed, to
within ±16 ns, and sets its IRQ_STATUS bit.

6 Transparent clock messages
============================

6.1 Encapsulations
------------------

PTP version 2 messages are recognized over L2 (EtherType 0x88F7), L2 with one
VLAN tag, IPv4/UDP with IHL 5 and IPv6/UDP with no extension headers, on UDP
destination ports 319 (event) and 320 (general), each with or without one VLAN
tag. A frame is recognized as PTP by EtherType 0x88F7 or UDP port 319 or 320.
A recognized event message that is not corrected, because its encapsulation
(IPv4 with options, for example) or its version is not supported or for another
reason, is forwarded unchanged and counted as PTP_UNCORRECTED. IPv6 extension
headers are not walked, so PTP behind them is not recognized.

6.2 Actions
-----------

The action for each message type is given in the following table. TC_MODE
selects end-to-end (E2E) or peer-to-peer (P2P) and one-step or two-step.

==========================  ============================  =============================
Message                     E2E                           P2P
==========================  ============================  =============================
Sync                        Correct residence             Correct residence plus LD
Delay_Req                   Correct residence             Discard, count PTP_DISCARDED
Pdelay_Req, Pdelay_Resp     Correct residence             Terminated, not forwarded
Follow_Up                   Forward, look up              Forward, look up
Delay_Resp                  Forward, look up              Discard, count PTP_DISCARDED
Pdelay_Resp_Follow_Up       Forward unchanged             Terminated, not forwarded
Announce, Signaling,        Per GEN_ACTION                Per GEN_ACTION
Management
==========================  ============================  =============================

In one-step mode every corrected event message, and a Sync whatever its
twoStepFlag, carries its correction in its own correctionField. Follow_Up and
Delay_Resp are forwarded unchanged when the two-step table has no entry for them.

6.3 Editing
-----------

For IPv4 the UDP checksum is set to zero. For IPv6 the two bytes that follow the
PTP message inside the UDP payload (at PTP offset messageLength) are rewritten so
that the UDP checksum stays valid. An IPv6 message whose UDP length leaves no
room for those two bytes is forwarded uncorrected and counted as
PTP_UNCORRECTED. The FCS is regenerated over the bytes sent, and is inverted when
the frame arrived with a bad FCS or failed later.

7 Registers
===========

7.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. Writes honor
``i_pstrb``. A register access completes in the cycle after the setup cycle,
with no wait state. ``o_pready`` and ``o_pslverr`` are defined only in the access
phase. An indirect table command takes wait states only on the
command register and completes within 64 cycles. An access to an address not
listed below completes with ``o_pslverr`` high, and a write to it has no effect. So does an access
with ``i_paddr[1:0]`` not zero. Reserved bits read as zero.

7.2 Global registers
--------------------

The global registers are listed in the following table.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x0000  ID            RO      0x5A540001  Block identifier
0x0004  CTRL          RW      0x00000000  0 AGE_EN
0x0008  STATUS        RO      0x00000000  0 INIT_DONE
0x000C  IRQ_STATUS    W1C     0x00000000  0 CAP0, 1 CAP1, 2 TSF_NONEMPTY (RO, level)
0x0010  IRQ_ENABLE    RW      0x00000000  Same bits; o_irq is the OR of enabled status bits
0x0014  AGE_PERIOD    RW      0x3B9ACA00  Cycles between aging steps
0x0020  TC_MODE       RW      0x00000000  0 P2P, 1 TWO_STEP
0x0024  GEN_ACTION    RW      0x00000000  1:0 ANNOUNCE, 3:2 SIGNALING, 5:4 MANAGEMENT
                                          (0 forward, 1 copy to host, 2 trap to host, 3 drop)
0x0028  RR_EPS        RW      0x00000000  Signed rate ratio offset, units of 2^-41
======  ============  ======  ==========  ====================================================

7.3 Time base registers
-----------------------

The time base registers are listed in the following table. A read of TOD_NS
latches the whole ToD into a snapshot that TOD_SEC_LO and TOD_SEC_HI return, and
a read of RC_NS does the same for the RC. The snapshot is the value at the
``i_clk`` edge that samples the setup phase of the read.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x0100  TOD_NS        RO      0           29:0 nanoseconds, latches the snapshot
0x0104  TOD_SEC_LO    RO      0           Seconds 31:0 of the snapshot
0x0108  TOD_SEC_HI    RO      0           15:0 seconds 47:32 of the snapshot
0x010C  RC_NS         RO      0           29:0 nanoseconds, latches the snapshot
0x0110  RC_SEC_LO     RO      0           Seconds 31:0 of the snapshot
0x0114  RC_SEC_HI     RO      0           15:0 seconds 47:32 of the snapshot
0x0118  SET_NS        RW      0           29:0 nanoseconds for SET or STEP
0x011C  SET_SEC_LO    RW      0           Seconds 31:0 for SET or STEP
0x0120  SET_SEC_HI    RW      0           15:0 seconds 47:32 for SET or STEP
0x0124  TIME_CMD      WO      0           0 SET (ToD := SET value), 1 STEP (ToD += SET value),
                                          2 NEG (with STEP, ToD -= SET value)
0x0128  ADDEND_NS     RW      16          7:0 addend nanoseconds
0x012C  ADDEND_FRAC   RW      0           Addend fraction, units of 2^-32 ns
0x0130  SLEW          RW      0           Signed ToD slew, units of 2^-32 ns per cycle
0x0134  PPS_WIDTH     RW      0x000F4240  PPS high time in cycles
0x0138  CAP0_NS       RO      0           29:0 nanoseconds of capture 0
0x013C  CAP0_SEC_LO   RO      0           Seconds 31:0 of capture 0
0x0140  CAP0_SEC_HI   RO      0           15:0 seconds 47:32 of capture 0
0x0144  CAP1_NS       RO      0           29:0 nanoseconds of capture 1
0x0148  CAP1_SEC_LO   RO      0           Seconds 31:0 of capture 1
0x014C  CAP1_SEC_HI   RO      0           15:0 seconds 47:32 of capture 1
======  ============  ======  ==========  ====================================================

A SET or STEP takes effect within 8 cycles of the write.

7.4 Host timestamp FIFO
-----------------------

Egress SFD times of host frames with TS_REQ are queued in a 16-entry FIFO. A
stamp that finds the FIFO full is lost and sets TSF_STATUS.OVERFLOW. The
registers are listed in the following table. A read of TSF_NS pops the entry.
Reads of an empty FIFO return zero and pop nothing.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x0180  TSF_STATUS    RO      0           4:0 entries, 8 OVERFLOW (cleared by the read)
0x0184  TSF_INFO      RO      0           3:0 egress port, 15:8 tag of the head entry
0x0188  TSF_SEC_LO    RO      0           Seconds 31:0 of the head entry
0x018C  TSF_SEC_HI    RO      0           15:0 seconds 47:32 of the head entry
0x0190  TSF_NS        RO      0           29:0 nanoseconds of the head entry, pops it
======  ============  ======  ==========  ====================================================

7.5 Forwarding table access
---------------------------

The forwarding table is reached through the registers in the following table. A
write of FDB_CMD starts a command and completes when the command is done.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x0200  FDB_CMD       RW      0           2:0 OP (1 insert static, 2 look up, 3 delete,
                                          4 read by index), 31 FAIL, 30 FOUND (RO)
0x0204  FDB_MAC_LO    RW      0           MAC address bytes 2 to 5 (byte 5 in bits 7:0)
0x0208  FDB_MAC_HI    RW      0           15:0 MAC address bytes 0 and 1 (byte 0 in 15:8),
                                          27:16 VID
0x020C  FDB_DATA      RW      0           8:0 PORT_MASK, 16 STATIC, 17 VALID, 18 SH_VALID,
                                          31:24 SH (stream handle), 23:20 AGE (RO)
0x0210  FDB_INDEX     RW      0           11:2 set, 1:0 way, for OP 4
======  ============  ======  ==========  ====================================================

Insert writes a static entry for (MAC, VID) into the way that holds that key or
into a free way, replacing a learned entry of the same key, and sets FAIL when
the set has no such way. Look up and read return the entry in FDB_MAC_LO,
FDB_MAC_HI and FDB_DATA and set FOUND. Read by index sets FOUND to the entry's VALID bit. Delete
sets FOUND when it removed an entry and returns that entry. Insert always writes
VALID and STATIC as 1 and AGE as 0. Other OP values complete with FAIL. A learned
entry's PORT_MASK has one bit set. Commands and the switch's own lookups and learns meet on the table, and each
table operation is atomic. A learn of a key that an insert has just written finds
the static entry and leaves it unchanged.

7.6 Queue configuration
-----------------------

QCFG[q] at 0x0400 + 4q holds, for q = 8p + class (0 to 63) and q = 64 for the
host queue, 11:0 RESERVE and 27:16 LIMIT in cells. The reset value is RESERVE 0
and LIMIT 2047. Reserves should be changed only while the switch carries no
traffic.

7.7 Port registers
------------------

Port p (0 to 8, 8 for the host) has the registers in the following table at
0x1000 + 0x100 p.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x00    PORT_CTRL     RW      0x7         0 RX_EN, 1 TX_EN, 2 LEARN_EN
0x04    MAX_LEN       RW      2000        10:0 maximum frame length with FCS, 64 to 2000
0x08    PORT_VLAN     RW      0x00000001  11:0 PVID, 18:16 DEF_TC
0x0C    PTP_TC        RW      7           2:0 class of PTP messages from this port
0x10    FLOOD_MASK    RW      0x0FF       8:0 ports that receive flooded frames
0x14    RX_PHY_LAT    RW      0           15:0 receive PHY latency, ns
0x18    TX_PHY_LAT    RW      0           15:0 transmit PHY latency, ns
0x1C    LINK_DELAY    RW      0           Mean link delay, units of 2^-16 ns
0x40+4i COUNTER[i]    RO      0           Event counter i, 32 bits, wrapping
======  ============  ======  ==========  ====================================================

The port counters are listed in the following table. Each counts events on the
port named: receive events on the ingress port, transmit and queue events on the
egress port.

=====  ===============  =============================================================
i      Name             Counts
=====  ===============  =============================================================
0      RX_FRAME         Frames received without error
1      RX_FCS           Frames with a bad FCS
2      RX_RUNT          Runts
3      RX_JABBER        Jabbers
4      RX_PHY           Frames with rx_er
5      RX_RESET         Frames cut by a receive reset
6      DROP_NO_CELL     Copies refused at admission or cut by lack of cells (egress)
7      DROP_DEST        Frames with no destination (ingress)
8      TX_FRAME         Frames sent, bad FCS included
9      TX_BAD_FCS       Frames sent with a bad FCS
10     TX_UNDERRUN      Egress underruns
11     TX_TRUNC         Frames truncated at queueMaxSDU
12     PTP_CORRECTED    Event messages corrected (egress)
13     PTP_UNCORRECTED  Recognized event messages sent uncorrected (egress)
14     PTP_DISCARDED    PTP messages discarded by the message table (ingress)
15     TS_MISS          Follow_Up or Delay_Resp copies dropped on a two-step miss
=====  ===============  =============================================================

7.8 Global counters
-------------------

The global counters are at 0x0300 + 4i: 0 LEARN_REFUSED, 1 LEARN_NEW,
2 AGE_REMOVED, 3 TS_SET_FULL.

7.9 Concurrent requests
-----------------------

The outcome of requests that meet on one register or resource is given in the
following table.

================================================  ==================================================
Requests                                          Outcome
================================================  ==================================================
A capture edge and a W1C clear of its             The capture wins. The bit stays set and the
IRQ_STATUS bit in the same cycle                  capture registers hold the new value
A second capture edge before the first is read    The capture registers hold the later edge
TIME_CMD with SET and STEP both set               SET is done, STEP is ignored
Two TIME_CMD writes less than 8 cycles apart      Order free. Software must wait 8 cycles
Stamps of several ports for the timestamp FIFO    All are queued, lower port first. Those that find
in one cycle                                      the FIFO full are lost and set OVERFLOW
A TSF_NS pop and new stamps in one cycle          Both take effect, and the pop makes room
Events of one counter from several ports, or      Every event is counted exactly once
from one port in consecutive cycles
A counter read and an event of that counter       Order free. The event is counted in this read or
in the same cycle                                 the next
An FDB command and the switch's own lookups,      Each table operation is atomic. Lookups go first,
learns and aging                                  then commands, then learns, then aging
Lookups of several lanes in one cycle             PTP and scheduled lookups first. Every lookup is
                                                  answered within 16 cycles
Decisions of several lanes in one cycle           PTP and scheduled decisions first, the others in
                                                  round-robin order
A TC_MODE write and a frame in flight             The frame uses the mode sampled at its decision
Any other configuration write and traffic         Takes effect from the next frame boundary of the
                                                  port, order with the frame in flight free
================================================  ==================================================

7.10 Unit register windows
--------------------------

The registers of the gate engines, the peer-delay engines, the servo, the
two-step table and the stream filters sit in windows of 4 KiB each, listed in
the following table. An access to a window takes wait states and completes
within 34 cycles. Offsets within each window are given in the unit's own
section.

======  ===============  ==========================  ============
Window  Base             Unit                        Section
======  ===============  ==========================  ============
GCL     0x2000           Gate control lists          8
PDLY    0x3000           Peer delay and rate ratio   10
SERVO   0x4000           Servo                       11
TS      0x5000           Two-step table              9
PSF     0x6000           Stream filters and meters   12
======  ===============  ==========================  ============

8 Gate control
==============

Gate control lists, the guard band and credit-based shaping are not built yet,
and transmission selection is by strict priority alone (section 4.4). The rules
below bind the gate engines when they are built.

- A software set or step of the ToD is signalled to every port and stream gate
  engine. Each engine then recomputes its cycle start and current entry from its
  base time, by the calculation used for a list change, and starts no frame
  until that is done. Gates therefore follow a new time within a bounded number
  of cycles, however far the time moved.
- A list change swaps at the first cycle start of the new list that is at or
  after its base time and at least one guard-band horizon after the engine has
  seen the change request. A request whose base time is nearer is treated as a
  base time already past. A frame that started under the old list therefore
  always ends before a window of the new list opens.

9 Two-step table
================

(two-step table)

10 Peer delay and rate ratio
============================

(peer delay)

11 Servo
========

(servo)

12 Stream filters and meters
============================

(stream filters)

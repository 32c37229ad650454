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
highest non-empty class that its gate, guard band and shaper allow (section 8).
Frames of different classes on one port may pass each other, frames of one class
never do.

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

4.8 Latency
-----------

The target is at most 1.0 us (62 cycles) from the first preamble byte in to the
first preamble byte out, for a scheduled class with its gate open at full
best-effort load to the same egress port. The following table gives the planned
cycles of each stage of the cut-through path and the cycles measured by the
stage probe of the testbench (``zt_tb_latency``) in ``make test`` (latency_ct),
as the worst of 12 frames of 64 to 1,518 bytes from port 0 to port 7 in class 7,
with minimum-size best-effort frames in lock step on the other ports. The
gate engine is in the path with every gate open, and it adds no cycle to the
grant. The plan budgets 2 cycles for enqueue and selection together and 4 for
the first read and the lane together, which the table splits evenly.

================================================  ===================================  =======  ========
Stage                                             Probe points                         Planned  Measured
================================================  ===================================  =======  ========
Preamble and SFD in, receive CDC and alignment    First ``rx_dv`` to first core beat   8        10
Bytes 0 to 63 in, decision, arbitration           First core beat to decision          37       36
Enqueue                                           Decision to queue head valid         1        8
Selection                                         Queue head valid to grant            1        1
First read with priority at its bank              Grant to first buffer word           2        5
Lane                                              First buffer word to first beat      2        3
Transmit pipeline to first preamble byte          First beat to first ``tx_en``        2        1
Total                                                                                  53       63
================================================  ===================================  =======  ========

The stage figures are taken at core clock edges, each as its own worst frame,
so they do not add up exactly to the figure at the pins. At the pins the worst
frame takes 988.1 ns (61.8 cycles), which meets the target by 11.9 ns. The
enqueue and the first read take 10 cycles more than planned, and the receive
path 2, while the arbitration and the transmit pipeline take 2 fewer.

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

8.1 Organization
----------------

Each egress port has its own gate engine with eight class gates. The gates are
driven by the port's oper control list, and software prepares the next schedule
in the admin control list. Each list has 256 entries, and an entry holds the
gate states of the eight classes (bit c for class c, 1 open) and an interval of
32 bits in ns. The two lists of a port sit in one single-port RAM of 512 words
of 40 bits. The halves of the RAM change roles at each swap, and software reaches
the entries only indirectly (section 8.8).

All times of the schedule are ToD values of 48-bit seconds and 30-bit ns
(section 5.1). The ToD fraction is not used, so a scheduled time T is reached in
the first core cycle whose ToD seconds and ns are at or after T.

After a core reset every port runs with all gates open and no oper list
(OPER_VALID clear), which gives strict priority selection (section 4.4). The RAM
contents are undefined after reset, and software must write every admin entry
it uses.

8.2 Schedule
------------

An oper list with base time B, cycle time CT and length N runs in cycles that
start at B + n CT for every integer n, so the schedule also holds before B
after a time set. Within a cycle entry 0 starts at the cycle start, and each
entry ends when its interval has passed. The cycle is cut at B + (n + 1) CT,
which truncates or drops the entries that do not fit. If the intervals of the N
entries add up to less than CT, the gate states of entry N - 1 hold until the
cycle ends. Any other entry with interval 0 is skipped. The gate states of an
entry apply from its start up to, but not including, its end. A gate edge
appears in GATE_NOW and at the transmission selection in the first core cycle
whose ToD is at or after the scheduled time.

Gate timing is exact for entries of at least 64 ns. The engine fetches at most
one entry per cycle, so a run of shorter entries can leave it behind. It then
shows every gate closed until it has caught up, and it never shows a gate open
that the list holds closed.

8.3 List change
---------------

Software writes the admin list and ADMIN_BASE, ADMIN_CYCLE, ADMIN_CYCLE_EXT and
ADMIN_LEN, and then sets CTRL.CHANGE. Let T be the ToD two cycles after the
cycle in which that write is answered (``o_reg_rsp.ready``). The engine computes
the change time S, the first cycle start of the new list that is at or after
both the admin base time and the bound T + 24,576 ns + ADMIN_CYCLE_EXT:

- if the admin base time is at or after the bound, S is the base time;
- otherwise S is the bound plus ((base - bound) mod ADMIN_CYCLE), taken as a
  non-negative remainder.

A base time already past and a base time nearer than the bound are therefore
handled the same way. The remainder is found by a loop that shifts in one bit
of the 78-bit distance per cycle and subtracts the cycle time where it fits,
after a shift-and-add multiplication of the seconds by 10^9 over 30 cycles. S is
known at most 115 cycles after T and is shown in CHANGE_NS, CHANGE_LO and
CHANGE_HI with STATUS.CHANGE_KNOWN. The 24,576 ns of the bound are the fetch
horizon of 20,480 ns (section 8.5) plus 4,096 ns for the computation, so every
frame granted under the old list ends before S and the guard band sees the new
list before it starts.

The oper cycle that runs into S is stretched or cut by the rule of IEEE 802.1Q,
section 8.6.9 (CycleTimeExtension), with the extension written with the change.
Let C be the first oper cycle start with S - ADMIN_CYCLE_EXT <= C < S. If there
is such a C, no oper cycle starts at C or later, and the gate states in force
just before C hold until S, which stretches the cycle before C. Otherwise the
oper cycle that is running at S is cut there. The bound on S makes sure the
engine knows S before it reaches C.

At S the admin values become the oper values, the list written as admin
becomes the oper list, STATUS.PENDING and STATUS.CHANGE_KNOWN clear and
IRQ_STATUS.SWAP of the port is set. The former oper list becomes the admin list
and keeps its entries.

8.4 Time set
------------

A software SET or STEP of the ToD (TIME_CMD) is signalled to every port by the
time bus (``tod_set``). From the cycle that shows the new time, the engine
starts no frame (STATUS.BUSY) and closes every gate. It drops its fetched
entries, computes the first oper cycle start at or after the new ToD by the
calculation of section 8.3 with the new ToD as the bound, takes the cycle start
before it as the present cycle, and walks the list from entry 0 of that cycle,
one entry per cycle, until it holds the entry in force and the entries up to
the fetch horizon. If a change is pending, its change time is then computed
again as in section 8.3, with T the ToD at that moment. BUSY clears when both
are done. BUSY lasts at most 1,100 cycles for a list of up to 256 entries whose
intervals are all at least 64 ns. Without an oper list the gates open again
within 4 cycles.

A frame granted before the set is not stopped. It is sent under the new time
and may be counted as TX_OVERRUN.

8.5 Guard band
--------------

A frame of class c is granted only if its transmission ends before gate c
closes. The transmission counted is the preamble and SFD (8 bytes) and the frame
with its FCS (L bytes) at 8 ns per byte, started 1,024 ns after the grant. The
1,024 ns cover the rest of the frame ahead in ``zt_corr``, the inter-frame gap
before the frame, the read of its first word and the MAC. The gap after the
frame is not counted. A grant shown on ``o_grant`` in cycle g is given only if

    close(c) - ToD(g - 2) >= 8 (L + 8) + 1,056 ns,

where close(c) is the next time at which gate c closes and gate c is open in
cycle g - 1. The extra 32 ns cover the two cycles between the ToD compared and
the grant.

L is the exact length when the head frame is stored whole (``len_known``) and
the class's queueMaxSDU (MAX_SDU, section 8.8) otherwise, or 2,000 bytes when
MAX_SDU is 0. The grant carries MAX_SDU of its class in ``max_sdu``, and
``zt_corr`` ends a frame that grows past it with a bad FCS (TX_TRUNC), so a
window is never overrun by a frame longer than assumed.

The engine holds up to eight fetched entries, the one in force and those that
follow it, across cycle starts and across a pending swap. It fetches no entry
that starts more than 20,480 ns ahead. When gate c stays open through all the
entries held, close(c) is taken as the end of the last of them. The check is
exact when that end is always at least 17,120 ns ahead (the longest frame's
requirement), which holds when every interval is at least 2,446 ns (17,120 ns
over the seven entries that follow the one in force). With shorter entries the
check is conservative: a frame may be held although it would have finished, but
no frame is granted that cannot finish. A list of eight entries of 5 us that
keeps a class open passes frames of 1,522 bytes at line rate.

8.6 Selection
-------------

At each frame boundary (``sel_req``) the port grants the highest class that has
a head frame, an open gate, a clear guard band and, when its shaper is enabled,
a credit at or above zero. The gate engine adds no cycle: a grant follows the
``sel_req`` by one cycle as in section 4.4, and two blocked cycles follow each
grant. No grant is given while STATUS.BUSY is set.

The port's local frame (``i_local_head``, from the peer-delay formatter) belongs
to the port's PTP class (PTP_TC) and goes ahead of that class's queue. It obeys
the class's gate and guard band with its own length, but not the shaper, and its
bytes are charged to the class's credit.

8.7 Credit-based shaping
------------------------

Classes with CBS_EN set are shaped as IEEE 802.1Q, section 8.6.8.2, provides.
IDLE_SLOPE is the class's share of the line rate in units of 2^-16 (65,536 is
the whole line rate). The credit is kept in units of 2^-16 bit and saturates at
-2^31 and 2^31 - 1. It changes every cycle as follows:

- it falls by 8 x 65,536 per byte of the class's beats that the MAC takes, and
  by 20 bytes more at the first beat of each frame for the preamble, SFD and
  gap;
- while the gate is open it grows by 16 IDLE_SLOPE if the class has a frame
  waiting, is sending or has a negative credit;
- while the gate is open a positive credit is set to zero if the class has no
  frame waiting and is not sending.

While the gate is closed the credit is held. A shaped class that always has
frames waiting gets IDLE_SLOPE / 65,536 of the wire time over any interval in
which its gate stays open, to within the wire time of one of its frames and
one frame of a lower class.

8.8 Registers
-------------

The gate engines are reached through the GCL register window (0x2000, section
7.10). The registers of port p (0 to 7) are at 0x100 p and are listed in the
following table. Times are ToD values with ns in bits 29:0.

=======  ===============  ======  ======  ===============================================
Offset   Name             Access  Reset   Fields
=======  ===============  ======  ======  ===============================================
0x00     CTRL             WO      0       0 CHANGE, requests a list change
0x04     STATUS           RO      0       0 PENDING, 1 OPER_VALID, 2 BUSY, 3 CHANGE_KNOWN
0x08     ADMIN_BASE_NS    RW      0       29:0 admin base time, ns
0x0C     ADMIN_BASE_LO    RW      0       Admin base time, seconds 31:0
0x10     ADMIN_BASE_HI    RW      0       15:0 admin base time, seconds 47:32
0x14     ADMIN_CYCLE      RW      0       Admin cycle time, ns
0x18     ADMIN_CYCLE_EXT  RW      0       Admin cycle-time extension, ns
0x1C     ADMIN_LEN        RW      0       8:0 admin list length, 1 to 256
0x20     OPER_BASE_NS     RO      0       Oper base time, ns
0x24     OPER_BASE_LO     RO      0       Oper base time, seconds 31:0
0x28     OPER_BASE_HI     RO      0       15:0 oper base time, seconds 47:32
0x2C     OPER_CYCLE       RO      0       Oper cycle time, ns
0x30     OPER_CYCLE_EXT   RO      0       Oper cycle-time extension, ns
0x34     OPER_LEN         RO      0       8:0 oper list length
0x38     CHANGE_NS        RO      0       Change time S, ns
0x3C     CHANGE_LO        RO      0       Change time S, seconds 31:0
0x40     CHANGE_HI        RO      0       15:0 change time S, seconds 47:32
0x44     LIST_INDEX       RW      0       7:0 INDEX, 8 OPER. A write loads LIST_GATES
                                          and LIST_INTERVAL from entry INDEX of the
                                          oper list (OPER set) or the admin list
0x48     LIST_GATES       RW      0       7:0 gate states, bit c for class c
0x4C     LIST_INTERVAL    RW      0       Interval, ns. A write stores LIST_GATES and
                                          this value into admin entry INDEX and adds
                                          one to INDEX (255 wraps to 0)
0x50     CBS_EN           RW      0       7:0 shaper enable, bit c for class c
0x54     GATE_NOW         RO      0       7:0 gate states in force
0x60+4c  MAX_SDU[c]       RW      0       10:0 queueMaxSDU of class c, bytes with FCS,
                                          0 no limit
0x80+4c  IDLE_SLOPE[c]    RW      0       16:0 idleSlope of class c, units of 2^-16 of
                                          the line rate
=======  ===============  ======  ======  ===============================================

The common registers are listed in the following table.

=======  ===============  ======  ======  ===============================================
Offset   Name             Access  Reset   Fields
=======  ===============  ======  ======  ===============================================
0x800    IRQ_STATUS       W1C     0       7:0 SWAP, bit p set when port p swapped
0x804    IRQ_ENABLE       RW      0       7:0, ``o_irq`` is the OR of enabled status bits
=======  ===============  ======  ======  ===============================================

A write of LIST_INDEX completes in 3 cycles and every other access in 1 cycle
after the request. An access to any other offset completes with ``err`` and has
no effect, and so does a write of a read-only register. A write that sets
CTRL.CHANGE completes with ``err`` and is ignored while PENDING is set, or when
ADMIN_CYCLE is 0, ADMIN_LEN is 0 or ADMIN_LEN is above 256. Writes of the
ADMIN registers and of LIST_INTERVAL complete with ``err`` and are ignored while
PENDING is set. GATE_NOW reads 0 after a reset or a time set until the engine
has fetched the entry in force.

8.9 Counters
------------

Each port engine reports two events, counted by ``zt_csr`` in the port's
counters (section 7.7), as the following table shows.

==========  ==============================================================================
Event       Counts
==========  ==============================================================================
GB_HOLD     Head frames refused by the guard band while their gate was open, their shaper
            allowed them and the port asked for a frame, once per frame
TX_OVERRUN  Frames of which the MAC took a beat while their class's gate was closed, once
            per frame. It stays zero except after a time set (section 8.4)
==========  ==============================================================================

A frame counts as sending from the cycle in which the MAC takes its first beat
to the cycle in which it takes its last. A granted frame that ``zt_corr`` skips
is never sent, and the next grant names the next frame.

8.10 RAM accesses
-----------------

Each port's list RAM (512 x 40) takes one access per cycle. The engine reads an
entry once, at most one per cycle, and a register access takes the RAM for one
cycle and goes first. The worst case is one access per cycle during the walk
after a time set. Otherwise the engine reads 16 / I entries per cycle for
entries of I ns, 0.25 for entries of 64 ns and below 0.004 for entries of 5 us,
and register accesses add at most one every two cycles while software programs
a list. The walk is slowed by one cycle per register access.

8.11 Concurrent requests
------------------------

The outcome of requests that meet is given in the following table.

================================================  ==================================================
Requests                                          Outcome
================================================  ==================================================
Admin list or ADMIN register write while a        Refused with ``err``, the admin values and list
change is pending                                 stay as they were at the request
A second CHANGE before the first swapped          Refused with ``err``, the first change goes on
A ToD set or step while a change is pending       The change time is computed again after the
                                                  oper list is recomputed (section 8.4)
A ToD set or step while a change time is being    The computation is dropped and done again after
computed                                          the oper list is recomputed
A local frame and a queue frame of the PTP        The local frame is granted first
class ready in one cycle
A register access and an entry fetch on the       The register access goes first, and the fetch
list RAM in one cycle                             waits one cycle
A gate edge and a grant decision in one cycle     The decision uses the gate states after the edge
A frame in flight at a swap                       Ends before S by the bound on S
================================================  ==================================================

8.12 Ports
----------

The ports of ``zt_gcl`` are listed in the following table. Vectors indexed by
port hold port 0 in the low bits.

==============  ===  ==============================  ================================================
Port            Dir  Type                            Connection
==============  ===  ==============================  ================================================
i_clk           in   logic                           Core clock
i_rst_n         in   logic                           Core reset
i_timebus       in   timebus_t                       ``zt_tod``, ToD and ``tod_set``
i_port_cfg      in   port_cfg_t [NUM_BPORTS]         ``zt_csr``, PTP_TC of each MAC port
i_qhead         in   qhead_t [NUM_PORTS][NUM_TC]     ``zt_qm``, head frame of each queue
i_local_head    in   qhead_t [NUM_PORTS]             ``zt_pdly``, local frame of each port
i_sel_req       in   logic [NUM_PORTS]               ``zt_corr``, frame boundary
o_grant         out  eg_grant_t [NUM_PORTS]          ``zt_corr``
i_tx_beat       in   tx_beat_t [NUM_PORTS]           ``zt_corr`` to ``zt_mac``, snooped
i_tx_ready      in   logic [NUM_PORTS]               ``zt_mac`` to ``zt_corr``, snooped
i_reg_req       in   reg_req_t                       ``zt_csr``, GCL window
o_reg_rsp       out  reg_rsp_t                       ``zt_csr``, GCL window
o_irq           out  logic                           ``zt_csr``, IRQ_STATUS bit 8
o_evt           out  port_evt_t [NUM_PORTS]          ``zt_csr``, GB_HOLD and TX_OVERRUN only
==============  ===  ==============================  ================================================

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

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

Each reset input passes a two-flop synchronizer and then one register per copy
before it reaches the logic of its domain. The core reset has one copy for each
unit instance, and each receive reset one copy for the receive front end and
one for the write side of its clock crossing. The input also resets the
synchronizer and the copies. An assertion therefore reaches the logic at the
edge after the one that samples it, and a release at the third edge after the
one that samples it, 3 cycles of the domain's own clock.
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
                       cycle after the reset reaches the core, 1 cycle after i_rst_n is
                       sampled low. Receive ports stop writing into the core
                       and resume with the first frame whose SFD arrives after INIT_DONE.
=====================  ========================================================================

A reset of either domain of port p empties its receive FIFO. The domain in reset
requests a restart, and the other domain holds its side empty and answers. Both
sides accept words again only after this exchange, so no word written before the
reset is read after it. A domain reset again while the answer to its previous
restart is still on its way waits for that answer to clear first, which can
lengthen the restart by one more exchange.

While both domains of port p are in reset at once, as at power-up, neither side
requests a restart. Each side requests once the other is seen out of reset or
it leaves reset itself, after a further 9 cycles of its own clock, so the
restart completes within 32 cycles of each clock after both resets end. Both
domains are in reset together only while the core is, and the port then
receives no frame before INIT_DONE, so this later restart is not visible at the
ports. A receive reset alone keeps the first accepting cycle of section 3.3.

3.3 First cycle after reset
---------------------------

The following table gives the first cycle in which each port accepts a transfer
after a reset. For ``i_rst_n``, cycle 0 is the first rising edge of ``i_clk``
that samples ``i_rst_n`` high, and the core logic leaves reset in cycle 3. For
``i_rx_rst_n[p]``, cycles are counted the same way on ``i_rx_clk[p]``.

=========================  ==================================================================
Port                       First accepting cycle
=========================  ==================================================================
APB4                       Cycle 5 after i_rst_n. o_pready is low during reset and through
                           cycle 4. A transfer in its setup or access phase in cycle 3 is
                           captured then, decoded in cycle 4 and completes in cycle 5, so
                           a read or write of a register set up in cycle 0 takes 4 wait
                           states. Table commands wait for INIT_DONE
Host transmit stream       The first cycle with STATUS.INIT_DONE set. o_htx_tready is low
                           from the second cycle after i_rst_n is sampled low until then
Host receive stream        o_hrx_tvalid is low from the second cycle after i_rst_n is
                           sampled low until INIT_DONE
Receive port p             Cycle 3 after i_rx_rst_n[p]. A frame is received when at least
                           two preamble bytes and its SFD are sampled in cycle 3 or later,
                           and its SFD arrives after INIT_DONE is set
=========================  ==================================================================

INIT_DONE is set within 1,100 cycles of cycle 0 of a core reset, when the
buffer's free list is filled and every forwarding table set has been cleared.
A receive reset leaves the core domain and APB4 unaffected.

4 Frame forwarding
==================

4.1 Classification
------------------

A frame is tagged when its EtherType at bytes 12 and 13 is 0x8100, and its VID
and PCP come from the first tag. An untagged frame takes the port's PVID, and its
traffic class is the port's DEF_TC. A tagged frame's traffic class is its PCP.
A priority-tagged frame (VID 0) is looked up and learned with the port's PVID,
as an untagged frame is, and its traffic class is its PCP. Frames are
forwarded with their tags unchanged. There is no VLAN membership check.

A PTP message in a supported encapsulation (section 6.1) takes the ingress
port's PTP_TC as its class, so a Follow_Up stays behind its Sync.

4.2 Destinations
----------------

The forwarding table is looked up with (DA, VID). A hit on a static entry gives
its port mask, and a hit on a learned entry gives its port. A miss, a broadcast
and a group DA without a static entry are flooded to the ingress port's
FLOOD_MASK. The ingress port is always removed from the destination set. A frame
with no destination left is dropped and counted (DROP_DEST). A frame whose
receive error is known at its decision is counted by its error alone, not in
DROP_DEST. No frame is sent to a port whose TX_EN is clear. A port whose RX_EN
is clear ignores its PHY, so its frames are neither counted nor learned.

Host frames with LOOKUP set are looked up as if received on port 8. Host frames
with LOOKUP clear go to PORT_MASK with class TC and no lookup.

4.3 Forwarding table
--------------------

The table has 1,024 sets of four ways. The set of a key is bits 9:0 of the
CRC-32 of IEEE 802.3 (reflected, initial value 0xFFFFFFFF, final inversion, as
computed by zlib's ``crc32``) over eight bytes: the six DA bytes in wire order,
then the VID as two bytes, most significant first, with the top four bits zero.

The source address of every frame that ends without error, from a port with
LEARN_EN set, whose SA is not a group address, is learned. The error is the
one the MAC reports, so a frame that a stream filter drops or ends for its
maximum SDU is still learned, as the Learning Process of IEEE 802.1Q (clause
8.7) takes its addresses ahead of stream filtering. Learning refreshes an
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
then to the shared pool, which holds the cells left after every reserve and the
stores of the nine ingress writers (1,922 cells with every reserve at 0). A
queue never holds more than LIMIT cells. A class with a non-zero reserve is a
scheduled class. Frames of other queues never take cells from a reserve. The
reserves must add up to at most 1,922 cells.

Admission applies a reserve in force for each queue, and RESERVE in the rest
of this section means that value. A lower RESERVE is in force from the cycle
after the write, except that the reserve in force never changes while a
decision is in its cycles c − 1 and c (below), so a lower RESERVE written then
is in force from cycle c + 1. A higher one is taken in steps, because cells already drawn
from the shared pool are not taken back. The queues are visited one per cycle
in turn, and a step raises the visited queue's reserve in force by at most F
(below) plus its charge above the reserve in force. No step is taken while a
decision is between the buffer and its cycle c, and the visit then waits for
it. A step enters F as a draw, so a raise made while the pool is full
completes as best-effort frames leave. A raise made with F at least the
increase completes within 195 cycles if no copy draws from the pool
meanwhile (65 queues, each visit held at most two cycles by a decision).

Each ingress writer owns a store of 14 cells, a partition of the buffer apart
from the reserves and the shared pool (section 4.6.1 gives its size). A frame
takes its cells from its writer's store, and they stay in the store's
partition until the frame's decision. At the decision the cells of an
admitted frame are charged to its queues and leave the store, which the free
list then refills. A frame that is dropped gives its cells back to the store
at its end, or at the decision if it comes later, and the head cell once its
status is recorded, because the head names the frame. A runt takes no status
record and gives its cell back at its last beat. The free list always holds every reserve cell that no queue has charged and every cell
it owes the stores, and admission never draws on either, so a pool filled by
best-effort frames can take no cell from a scheduled queue within its reserve
or from a store.

A frame fills at most five cells before its decision, and a frame still
undecided when it needs a sixth cell is ended with an error. The count is set
by the latest decision of the worst encapsulation, a Delay_Resp over IPv6 with
a VLAN tag, whose requestingPortIdentity ends at byte 120 (18 bytes of Ethernet
header and tag, 40 of IPv6, 8 of UDP and 54 of PTP). Its decision reaches the
ingress writer at most 93 cycles later, as the following table gives, by which
time 186 more bytes have arrived at 2 bytes per cycle. The frame is then at
byte 306, in its fifth cell.

=====================================================  ======
Step after byte 120                                    Cycles
=====================================================  ======
Lane to the decision arbiter                           5
Two-step lookup (section 9.6)                          31
Eighteen earlier decisions, one every three cycles     54
Admission to the ingress writer                        3
Total                                                  93
=====================================================  ======

The eighteen earlier decisions are the two held in the arbiter's output and
skid registers and at most sixteen of other lanes, which the decision arbiter
can take ahead of a waiting lane (section 4.9). The figure leaves out the
holds of the stream filters, at most 3 cycles (section 4.9), which put the
decision at byte 312, within the fifth cell, and lengthen the 188 cycles of
section 4.6.1 to 191, which its 14 cells cover.

At its decision each copy of a frame is charged for a frame of MAX_LEN of the
ingress port, C cells (MAX_LEN divided by 64 and rounded up). A copy to a queue
with charge Q is refused if Q + C is above the queue's LIMIT. Otherwise it
draws D = max(0, Q + C − RESERVE) − max(0, Q − RESERVE) cells from the shared
pool, and it is admitted if D is 0. The copies are taken in port order (0 to
8), and a copy with D above 0 is admitted only if k × C + D is at most F. Here
k is the number of earlier copies of the same frame that are within their
LIMIT and have D above 0, admitted or not, and F is the free count of the
shared pool. A copy whose queue has room for Q + C within both its RESERVE and
its LIMIT in cycle c draws nothing and is always admitted, whatever Q was in
cycle c − 1. An admitted copy adds C to the queue's charge, which is reduced
to the real length when the frame ends. A copy that is refused is dropped and
counted (DROP_NO_CELL), and the other copies of the frame are taken by the
same rule.

F is the shared pool less the charges above each queue's RESERVE, and it is
never below 0. A copy stays charged until its cells are back in the free list,
so the chain of a multicast frame's last copy, or of a skipped frame, is
charged to its queue until the link walker has returned its last cell.
Decisions are admitted one at a time, at most one every three cycles, and each
sees the draw of every decision before it, counted once. Other changes of the
charges reach F a few cycles late. For a decision whose copies are admitted in
cycle c, the terms are taken as the following table gives. Cycle c is two
cycles after the buffer takes the decision, and the copies are queued in cycle
c + 1.

==================================  ===========================================
Term                                Taken at the start of
==================================  ===========================================
Q of each copy (LIMIT and D)        Cycle c − 1
Q of a copy within its reserve      Cycle c
Queue charges and reserves in F     Cycle c − 6, plus the full draw of every
                                    decision queued and every raise step taken
                                    in cycle c − 6 or later
==================================  ===========================================

4.6.1 Buffer writer waits
~~~~~~~~~~~~~~~~~~~~~~~~~

A GMII receiver cannot be stalled, so each queue that an ingress writer fills
while it waits for a shared resource must be sized from a wait that the design
bounds. The writer has five such queues, and each bound is checked by an
assertion in ``zt_qm_wr`` or one of its parts. The bound of the staged words
holds only while no word waits behind a word of the frame before at its bank,
as given below. The writer hands no chain to the link walker, so it has no
queue of free jobs.

The following table gives the queues.

===============================  =====  ============================  ========================
Queue                            Depth  Shared resource               Assertion
===============================  =====  ============================  ========================
Start record                     1      Start record RAM write        ``a_sof_wait``,
                                                                      ``a_sof_written``
Staged words                     6      Bank writes                   ``a_stage_room``
End records                      2      Status RAM write              ``a_two_ending``,
                                                                      ``a_words_owned``,
                                                                      ``a_next_wait``
Frames ended before a decision   4      Decision (section 4.6)        ``a_one_undecided``
Store of spare cells             14     Decision and free list        ``a_store_whole``,
                                                                      ``a_store_ready``
===============================  =====  ============================  ========================

Start record. The record is written at the start of a frame into a RAM that
the readers also read at the start of each frame. Reads go first, but once a
record has been refused for two cycles in a row the records go ahead of the
reads until one is written, so a write comes at most three cycles after the
one before. The nine writers take the writes by round robin, so a record waits
at most 27 cycles whatever the readers do. A frame of 64 bytes or more takes
32 cycles to reach its 64th byte, so its record is always written before its
end, before its decision and before the next frame starts. A runt is never
read, so its record is dropped at its end if it is still waiting. One record
per writer is then enough.

Staged words. The writer assembles 16-byte words, and each word asks for its
own bank in the cycle after it is staged. Word k of a frame from port p lies
in bank (k + p) mod 4, so the words of one frame in a row ask four different
banks and the writer holds at most one request at each bank. A bank grants a
request at most 23 cycles after it is first shown, so a word staged in cycle t
is written by cycle t + 24. Words are reported as written in order, as the
unbroken run from the start of the frame, and the first word of a cell also
waits for the link into that cell. That link is asked for no later than the
cycle in which the writer enters the cell, seven cycles before the word is
staged, and the link RAM takes it within 17 cycles, so the wait for the link
ends within the 24 cycles of the bank.

A full word is staged at least eight cycles after the word or frame end
before it, and the short last word of a frame can follow the word before it
in the next cycle. A runt's last word and any of its words still waiting
behind an earlier word at their bank are dropped, because a runt is never
read. The densest run of staging is therefore cycles 0, 1, 9, 17 and 25, and
any 25 cycles hold at most four staged words. The stage then holds at most
four words (floor(23 / 8) + 1 for the full words and one for a frame's last
word), as long as no word finds an earlier word of the writer at its bank.

Only a frame boundary brings that about. Word 0 or 1 of a frame can share a
bank with one of the last four words of the frame before, which was staged at
least 10 cycles earlier at the least gap (word 4 of a frame of 65 to 80 bytes
and word 0 of the next, for example). Such a word asks once the earlier word
is granted, so it is written within 38 cycles of being staged if the earlier
word waited only at its bank. From the first word of a frame, a lane stages
at most five more words in those 38 cycles (at 8, 16, 24, 25 and 33), which
sets the depth at six.

The per-access bound does not limit a chain of such waits. Frames of 65 bytes
at the least gap put two words of the lane into one bank every 36 cycles,
while two accesses that each wait close to 23 cycles take up to 48, so the
wait of the bank's words grows from frame to frame and the stage fills.
Keeping the depth then needs a bank that serves a requester's requests at one
bank faster than that lane's frames bring them, which the bank's bound per
access does not state. The depth is checked in simulation by
``a_stage_room``, and the test plan gives the proof of the case without a
shared bank and the runs that show the chain.

Egress reads. A reader still asks for one word at a time and holds three
words, so its bank waits add up in the same way, and no bound from the bank
keeps it ahead of its port. This is open.

End records. A frame's length and status are written into the status RAM once
its last staged words are in the banks, and a reader that follows the frame
cut-through learns its end only from that write. A runt is never read, so it
takes no end record, and its staged words are written without being counted
to any frame. Every other frame stages exactly one word for every 16 bytes of
its length, rounded up, and the words written are counted to the records in
order, oldest first, so a record is complete when that count is reached. The
words of a frame are written within 24 cycles of its end, and the status RAM's
round robin over the nine writers then takes the record within eight cycles.
Frames of 64 bytes or more end at least 32 cycles apart, so at most two
records wait at once, and the second never waits more than eight cycles. The
second record stays on the writer's progress port until the first is written,
so that readers and admission see both frames. The frame that follows is
shown from then on, at most nine cycles after the second frame's end and well
before its own decision at byte 64. A word that waits behind a word of the
frame before at its bank (staged words, above) can hold its frame's record
past these bounds, which ``a_two_ending`` and ``a_next_wait`` check in
simulation.

Two dropped heads can wait for their status at once only in those eight
cycles, and only when the earlier frame's last words waited at least 23
cycles at the banks, so that it ended at most 89 cycles before. If that frame
started more than 188 cycles before, it filled its cells at half the rate
that the store of spare cells allows for the window, which leaves room for
its head.

Frames ended before a decision. A decision reaches the writer at most 96
cycles after its frame's end (93 cycles from byte 120 of the latest frame, and
3 through admission after a decision taken at the end). Frames of 64 bytes or
more end at least 32 cycles apart on one lane, the host lane being the
closest, so at most four frames have ended and wait for a decision at any
time (ends at 0, 32, 64 and 96 cycles before). A runt takes no decision and no
slot.

Store of spare cells. The store holds the spares, the cells of undecided
frames, the cells the free list owes it and the head cell of a dropped frame
waiting for its status. A cell leaves the partition only when it is charged to
a queue, and the store is then owed a cell, which the free list grants within
32 cycles (one grant of up to two cells per cycle by round robin over the nine
writers, three grants for five cells, and five cycles for the free list's RAM
read). A dropped frame is cut at its next cell boundary, at most 32 cycles
after its decision, and its cells come back then. A frame whose cells are
still out of the spares therefore started at most 188 cycles ago (60 from the
start of frame to the latest decision point at byte 120, 96 of decision wait
and 32 of refill or cut). A lane fills at most two cells in any 32 cycles,
because a frame of k cells (k of 2 or more) takes at least 32 × (k − 1) + 1
cycles, so those frames hold at most 188 / 16 = 11 cells. One more cell covers
the frame being started, one the head cell of the last frame that ended, if it
was dropped and its status is not yet recorded (one frame at a time waits for
its status), and one the cell about to be taken, which gives 14. A frame then
never waits for a spare at a cell boundary.

The decision admission rate stays at one every three cycles, as the table of
section 4.6 assumes. The decision wait is the decision path's bound without
the holds of the stream filters, which section 4.9 gives. The refill wait of 32
cycles is worked out from the free list's round robin and checked by
``a_store_ready`` in simulation, and it is not proven.

4.7 Errors
----------

Each error has one outcome, as the following table shows. Every drop is counted
on the port named in the counter list (section 7.7).

======================================================  ===========================================
Condition                                               Outcome
======================================================  ===========================================
Bad FCS, PHY error, jabber, receive reset, known        Dropped
before egress starts
The same, after egress has started                      Sent with a bad FCS
Runt, fewer than 64 bytes including FCS                 Dropped
No cell for a copy at the decision                      That copy dropped
Closed stream gate or red meter (section 12)            Dropped at the decision
Longer than its stream filter's MAX_SDU (section 12)    Dropped, or sent with a bad FCS if started
Egress underrun                                         Bad FCS and o_tx_er, counted
======================================================  ===========================================

A frame is a jabber when it passes the port's MAX_LEN bytes including FCS. It is
ended there with a jabber error, and the rest of it is ignored. A frame is ended
in the same way at the first byte received with ``rx_er``, so a PHY error before
the decision point always drops the frame. The first byte after the SFD is kept
even when it carries ``rx_er``, because a frame needs one byte to be counted.

Each short frame is counted once, as the following table shows. A frame with
``rx_er`` is counted as a PHY error whatever its length.

==========================================================  ==================
Frame after the SFD                                         Counter
==========================================================  ==================
1 to 63 bytes, no ``rx_er``                                 RX_RUNT
``rx_er`` on a preamble byte, the SFD or any frame byte     RX_PHY
No byte (``rx_dv`` drops right after the SFD)               None
==========================================================  ==================

A frame that ends before 64 bytes including FCS takes no decision. It always
carries an error (a runt, a PHY error or a receive reset) and is counted by
that error's counter. The parser, the stream filters and the buffer writer each
recognize it from its length at its last beat, so the parser forms no decision
for it, the stream filter keeps no length for it, and the buffer writer returns
its cell at its last beat. Every frame of 64 bytes or more takes exactly one
decision, in frame order per lane, whatever its status.

The decision queues therefore hold frames of 64 bytes or more only. Their
depths follow from the waits of section 4.9, and each queue carries an
assertion that a frame of 64 bytes or more always finds a free place.

4.8 Latency
-----------

The target is at most 1.0 us (62 cycles) from the first preamble byte in to the
first preamble byte out, for a scheduled class with its gate open at full
best-effort load to the same egress port. The following table gives the planned
cycles of each stage of the cut-through path and the cycles measured by the
stage probe of the testbench (``zt_tb_latency``) in ``make sim-run-latency_ct``,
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
Enqueue                                           Decision to queue head valid         1        4
Selection                                         Queue head valid to grant            1        1
First read with priority at its bank              Grant to first buffer word           2        3
Lane                                              First buffer word to first beat      2        3
Transmit pipeline to first preamble byte          First beat to first ``tx_en``        2        1
Total                                                                                  53       57
================================================  ===================================  =======  ========

The stage figures are taken at core clock edges, each as its own worst frame,
so they do not add up exactly to the figure at the pins. At the pins the worst
frame takes 893.4 ns (55.8 cycles), which meets the target by 106.6 ns.

The enqueue takes 3 cycles more than planned. A decision passes the three
stages of admission, and a copy queued to an empty queue of a MAC port is shown
as its head in the cycle in which it is queued (cycle c + 1 of section 4.6),
a cycle before the head registers hold it. A decision that comes two cycles
after the one before waits a further cycle, because admission takes at most one
decision in three cycles. The first read takes 1 more, because the word passes
the bank request, the RAM and the output FIFO registers. The descriptor read
goes out with the first bank read, and a decision write that meets a
descriptor read is held for one cycle, so a read waits for a decision write
only when another read met it in the cycle before. The receive path takes 2
more, while the arbitration and the transmit pipeline take 2 fewer.

4.9 Ingress waits
-----------------

A receiving lane cannot be stalled, so each queue that a lane fills while its
frames wait for a shared resource is sized from the longest wait that the
design allows. The shared resources are the decision arbiter, the stream
filters and admission. The waits below are counted in core cycles, and a
queue's depth is the number of frames of one lane that can fall within its
wait.

Frames of 64 bytes or more end at least 32 cycles apart on one lane, because
the host lane can send them back to back (a MAC lane adds preamble, SFD and an
idle beat, for 35). Each of them takes one decision, at or before its last
beat and at least 32 cycles after the decision point of the frame before it.
Shorter frames take no decision and no place in any of these queues (section
4.7).

The decision arbiter serves the nine lanes in rounds. A lane is served at most
once in a round, and a round ends when no lane with a decision is left that it
has not served. PTP and scheduled decisions go first among the lanes still open
in the round, and the others follow in round-robin order. A lane that presents
a decision therefore sees at most 16 decisions of other lanes taken ahead of
it, up to eight left in the current round and eight in the next. Behind them,
the arbiter's output and skid registers hold at most two decisions. Admission
takes one decision every three cycles (section 4.6).

A lane offers its decision from its output register and holds it until its
taken pulse, which the arbiter registers and sends in the cycle after the
take. The arbiter takes the decision into its output register in the cycle of
the take and leaves the lane out of the pick while the pulse is high, so the
pulse adds no cycle to a decision that the arbiter takes when it is offered.
The lane pops on the pulse and can offer its next decision in the cycle after
it. One lane is therefore taken at most once in two cycles, while the arbiter
still takes one decision a cycle from different lanes. A decision queued
behind an older one of its own lane is offered two cycles after that one's
take, which lengthens none of the waits of this section or of section 4.6,
for two reasons:

* The older decision's lane was served in the current round, so the decision
  behind it cannot be taken before the next round, and it is taken in that
  round with at most 16 decisions of other lanes taken between its offer and
  its take.
* Admission takes a decision at most every three cycles, so a decision that
  reaches the arbiter's output register two cycles after the one before it is
  there before admission can take it.

The stream filters hold a decision only while the slot of its stream handle is
loading (section 12.1). A lookup answer that names a stream none of the lane's
four slots holds loads a slot, whose filter and meter copy are ready at most 6
cycles (LOAD_CYCLES) after the answer. The forwarding table answers at most one
lookup a cycle, and the filter read of a lookup goes ahead of every other
access of the filter RAM after INIT_DONE, so it is taken in the cycle of the
answer and returns in the next. The meter fetches go first on the meter RAM, in
the order of their loads, and no charge is issued while one waits. A fetch
never waits for a charge of its meter in flight, because it takes the row that
the charge writes in place of the RAM's. No write is issued in the cycle of a
lookup answer that loads a slot, which is the cycle of the slot's filter read,
nor in the cycle after another write, so of the cycles from the return of the
filter read on, only the first or the second can find the RAM port writing, and
the fetch leaves at most one cycle after the read returns, also behind the
fetches of earlier loads, which leave one a cycle. It then takes 4 cycles.

A lane asks for its lookup with the beat that completes byte 18. The request
reaches the forwarding table 10 cycles after the frame's first beat, and the
answer comes within 16 cycles (section 7.9), 26 cycles after the first beat. A
lane has one lookup out at a time, so a request that comes while the answer of
the frame before is still due waits for it. Only a runt can end before its
answer. A runt that is looked up has at least 19 bytes and ends at least 9
cycles after its first beat. The next frame's first beat comes at least 2
cycles after the runt's last beat at the MAC's output (``a_frame_gap`` in
``zt_mac_rx_core``). The framer writes the two beats into the receive FIFO at
least three receive cycles apart (a beat with ``rx_dv`` low, two preamble bytes
and the SFD). The FIFO's read side takes one beat a cycle as soon as it sees
it, and with both clocks within 100 ppm it falls one cycle behind the writes at
most once in 5,000 beats. A frame has at most 1,024 beats, so either the last
beat or the first beat after it can lose that cycle, but not both. The next
frame's request is then due at least 21 cycles after the runt's first beat,
while the runt's answer comes at most 26 cycles after it and lets the request
leave in the next cycle. A request therefore waits at most 6 cycles, and every
answer comes at most 32 cycles after its frame's first beat. A decision reaches
the stream filters at least 35 cycles after its first beat, so it is held at
most 32 + 6 − 35 = 3 cycles, and not at all when its request did not wait.

A runt takes no decision, so once it has ended its lookup, slot load and pin
cost later frames nothing. The stream filters take the parser's lookup
requests (``i_lkp_req``) and follow each asking frame to its end. An answer
for a runt that has ended loads and pins nothing, and a host frame sent
without a lookup (section 2.3) never takes another frame's answer. A slot
that a runt's answer loaded is given up at the runt's last beat together with
its meter copy, and a fetch still queued for that copy is passed over in the
same cycle. No lookup ever waits for a slot (see below).

Software writes hold no decision, because a filter write is committed to the
slots of its stream together with a copy of its new meter, and a meter write
is copied into every slot that holds the meter, each in one cycle. The counter queue holds no decision while
decisions come at most one every three cycles, as admission takes them,
because it passes an event to its RAM every two cycles, ahead of a counter
read whenever two events wait, and so never holds more than three of its
eight places.

Each hold ends at a time set by the decision's own lookup answer, so the holds
of several decisions overlap and do not add up. Compared with the same
decisions taken in the same order without holds, each decision is taken at
most 3 cycles later, because the spacing of the arbiter and of admission
carries a delay forward but never enlarges it. The tables below count the 3
cycles.

The wait of one decision in the parser, from its decision point until the
arbiter takes it, is given in the following table.

=========================================================  ======
Step after the decision point                              Cycles
=========================================================  ======
Lookup answer, at most the two-step answer (section 9.6)   31
Decision formed in the lane's output register              1
Sixteen decisions of other lanes and its own taken by the  51
arbiter, one every three cycles
Stream filter holds ahead of it                            3
Total                                                      86
=========================================================  ======

Decision points of one lane at least 32 cycles apart put at most three
decisions within 86 cycles. A lane that stays busy keeps this bound, because
it is served in every round and a round of at most nine decisions takes 27
cycles, less than the 32 cycles between its decisions, and the holds delay
each decision by at most 3 cycles against that schedule. Each parser lane
has three pending places and its output register, four decisions in all.

The wait of a frame that has ended before its decision, from its last beat
until its decision reaches the stream filter and the ingress writer, is given
in the following table. A decision point comes at or before its frame's last
beat, so the parser's wait also counts from the last beat. The stream filter
decides the frame when it first offers the decision to admission, at the
latest in the cycle of admission.

=========================================================  ======
Step after the last beat                                   Cycles
=========================================================  ======
Wait in the parser (table above)                           86
Two decisions ahead in the arbiter and its own admission,  6
less the arbiter's take already counted
Decision at the stream filter                              92
Admission to the ingress writer                            3
Decision at the ingress writer                             95
=========================================================  ======

The per-lane queues on the decision path are sized from these waits, as the
following table gives. A queue of depth N never overflows while the wait is
at most 32 × N − 1 cycles, and the further wait is the difference. Each queue
asserts that a frame of 64 bytes or more always finds a free place
(``a_slot_free`` in ``zt_parse_dec``, ``a_ended_bound`` in ``zt_psf`` and the
writer's own check).

==================================  ==========  =====  =====  ==============
Queue, per lane                     Wait        Need   Depth  Further wait
==================================  ==========  =====  =====  ==============
Parser decisions                    86 cycles   3      4      41 cycles
Stream filter, ended frames         92 cycles   3      4      35 cycles
Ingress writer, ended frames        95 cycles   3      4      32 cycles
==================================  ==========  =====  =====  ==============

The other queues of the stream filters are given in the following table, each
with the assertion that checks its bound.

================================  =====  ===================================  ==================
Queue                             Depth  Worst case                           Assertion
================================  =====  ===================================  ==================
Ended frames, per lane            4      Three frames, table above            ``a_ended_bound``
Meter charges, per lane           4      A lane with one place left is        ``a_charge_room``,
                                         served first among the charges,      ``a_charge_bound``
                                         each charge within 40 cycles
                                         (section 12.5)
Counter decision events           8      Three, at one decision every three   ``a_cnt_depth``
                                         cycles
Counter end events, per lane      4      Served round robin, ahead of a       ``a_queue_room``
                                         counter read while two wait
Slot load                         none   6 cycles from the lookup answer      ``a_load_bound``
================================  =====  ===================================  ==================

The bound of 3 cycles holds while every decision finds its slot. A lane's four
slots are replaced least recently looked up first, and the frames of 64 bytes
or more of one lane that are looked up and not yet decided span at most four
stream handles (a decision comes at most 92 cycles after its frame's decision
point, and the fourth frame after it is looked up at least 106 cycles after
that point). A runt of 19 to 63 bytes is looked up but takes no decision, so
runts between a frame's lookup and its decision can name more streams than
the slots hold. A slot is therefore pinned while its stream handle is named
by a looked-up frame of the lane that is neither decided nor ended as a runt,
and a pinned slot is never replaced (``a_pin_kept``). A runt's pin is dropped
at its last beat, before the next frame of the lane is looked up.

When an answer comes, at most three older frames of its lane are looked up
and undecided, and a runt's pin has gone with its end, so one of the four
slots is unpinned and the answer loads it. A lookup that found every slot
pinned all the same would load nothing and wait for nothing, and its decision
would then load its own slot and be held up to 6 cycles (``a_slot_free``
checks that no lookup finds every slot pinned, and ``a_stall_bound`` bounds
any hold).

The arbiter asserts the limit of 16 decisions of other lanes for every lane
(``a_lane_wait`` in ``zt_fdb_arb``). Its proof (``make formal``) shows that
limit for every lane, and that a lane is taken within 49 cycles of the first
cycle in which it offers a decision while admission does not hold, which lies
within the 51 cycles of the first table. The lanes of the proof pop on the
taken pulse and may offer their next decision in the cycle after it, as a
parser lane does. The forwarding table testbench (``make sim-unit-fdb``)
checks the rounds and the taken pulses against its own model, with a
best-effort lane among eight lanes that always hold urgent decisions, and
reached 16. It also checks that one busy lane alone is taken in every second
cycle. The
parser testbench (``make sim-unit-parse``) runs runts of every length on every
MAC lane at the minimum gap behind the arbiter, once with each MAC lane as the
best-effort lane and the others urgent, and the host lane sends frames of 64
bytes back to back. Admission takes one decision every three cycles and holds
for 44 cycles, so that no decision meets more than one hold. The test checks
the same limit and the decision of every frame. It reached 16 on four seeds,
and the arbiter with strict urgency exceeded it on each (17 to 22).

The stream filter testbench (``make sim-unit-psf``) asks for each lookup two
cycles after the beat that completes byte 18, one lookup out per lane, as the
parser does, and answers one lookup a cycle, as the forwarding table does. It
checks that no decision is held in four cases. Case ``ended`` decides three
frames of one metered stream just after the lookups of the frames behind them.
Case ``alternate`` sends 60 frames on each of three lanes, alternating two
metered streams, with each decision after the lookup of the frame behind it,
while software rewrites both filters and both meters. Case ``churn`` sends 48
frames of 64 bytes at the line rate of every lane (back to back on the host
lane), each on the next of four metered streams of its lane, with each decision
76 to 88 cycles after byte 64, while software rewrites the gate, MAX_SDU,
METER_EN and METER of filters in use and the meters in use. Case ``runt_churn``
sends on every lane eight frames of 64 bytes, each followed by runts of four
other streams, all on one meter. Case ``runt_late`` sends on each MAC lane ten
runts of 20 bytes, each answered 16 cycles after its request and followed, 4
cycles after its last beat, by a frame whose request waits for that answer and
is answered 16 cycles later, with its decision 35 cycles after its first beat,
and checks that no decision is held more than 3 cycles. Case ``runt_least``
does the same with the frame's first beat 2 cycles after the runt's last beat,
the least gap at the MAC's output. Case ``host_lookup`` mixes host frames with
and without a lookup, back to back, with runts and frames on the MAC lanes.
These three check that every pin is cleared once the lanes are idle. On seeds 1
to 6 in the simulator the decisions of ``alternate``, ``churn``, ``runt_churn``
and ``host_lookup`` took no held cycle, and those of ``runt_late`` and
``runt_least`` were held at most 1 and 3 cycles. The same testbench checks
``a_load_bound`` in every case, which held with the bound of 6 cycles on the 23
cases and six seeds. Before a meter fetch took the row of a charge in flight,
``runt_least`` held a decision 5 cycles on seed 1.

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
otherwise. RC_ingress and RC_egress are the stamps of section 5.2. RR_ACC_ingress
is RR_ACC when the SFD reaches the MAC less RX_PHY_LAT × RR_EPS × 2^-41, and
RR_ACC_egress is RR_ACC when the SFD leaves the MAC plus TX_PHY_LAT × RR_EPS ×
2^-41. RX_PHY_LAT is scaled by the RR_EPS in force when the SFD is received,
and that term is fixed with the frame's other ingress stamps. TX_PHY_LAT is
scaled by the RR_EPS in force when the MAC commits to the frame. While RR_EPS is
constant the value is the residence time times RR = 1 + RR_EPS × 2^-41. A
change of RR_EPS or of the addend during residence is applied only to the time
after the change. A residence of up to 3 s, across seconds rollovers, is corrected
exactly.

The egress lane computes RC_egress and RR_ACC_egress when the MAC commits to the
frame, from the RC, RR_ACC, their steps and the fixed number of cycles to the
SFD. A change of the addend or of RR_ACC's step in those cycles (at most 7) is
not foreseen, so the correction is then off by at most 7 cycles times the
change of the rate, 0.012 ns for a change of 100 ppm.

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
within ±16 ns, and sets its IRQ_STATUS bit. Each capture input must stay high
and then low for at least two core cycles (32 ns) each.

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
twoStepFlag, carries its correction in its own correctionField. In two-step mode
a Sync with twoStepFlag set and a Delay_Req leave their correction in the
two-step table instead (section 9). Every Follow_Up and Delay_Resp is looked up
in that table in either mode. A hit is added to its correctionField. A miss is
dropped in two-step mode and forwarded unchanged in one-step mode.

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
``i_pstrb``. The address, direction, data and strobes of a transfer are
registered at the edge that ends its setup cycle and decoded in the cycle after
it, the decode cycle, which is the first cycle of the access phase. ``o_pready``,
``o_prdata`` and ``o_pslverr`` are driven from registers. The wait states of each
kind of access are given in the following table.

========================================  ===========================================
Access                                    Wait states
========================================  ===========================================
Register or counter read or write         Exactly 1
Address not listed, or not word-aligned   Exactly 1
FDB_CMD write with OP 1 to 4              2 or more, until the command is done
Unit window                               2 to 33, until the unit answers (7.10)
========================================  ===========================================

A register access therefore completes in the second cycle after the setup
cycle. Read data and the side effects of a read (snapshots, pops and clears)
are taken in the decode cycle, and a write takes effect at the edge that
completes the access. ``o_pready`` and ``o_pslverr`` are defined only in the
access phase. An FDB_CMD write with OP 1 to 4 sends its table request in the
cycle after the decode cycle and completes in the cycle after the table
answers, within 64 cycles. An access to an address not listed below completes
with ``o_pslverr`` high, and a write to it has no effect. So does an access with
``i_paddr[1:0]`` not zero. Reserved bits read as zero.

``o_pready`` is low while the block is in reset, so no transfer completes then.
A transfer whose setup or access phase is under way when the reset ends is
registered in the first cycle out of reset, decoded in the next and completes in
the one after (section 3.3).

7.2 Global registers
--------------------

The global registers are listed in the following table.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x0000  ID            RO      0x5A540001  Block identifier
0x0004  CTRL          RW      0x00000000  0 AGE_EN
0x0008  STATUS        RO      0x00000000  0 INIT_DONE
0x000C  IRQ_STATUS    W1C     0x00000000  0 CAP0, 1 CAP1, 2 TSF_NONEMPTY (RO, level),
                                          8 GCL, 9 PDLY, 10 SERVO, 11 TS, 12 PSF (RO, level)
0x0010  IRQ_ENABLE    RW      0x00000000  Same bits; o_irq is the OR of enabled status bits
0x0014  AGE_PERIOD    RW      0x3B9ACA00  Cycles between aging steps
0x0020  TC_MODE       RW      0x00000000  0 P2P, 1 TWO_STEP, 2 RR_AUTO, 11:8 GM_PORT
0x0024  GEN_ACTION    RW      0x00000000  1:0 ANNOUNCE, 3:2 SIGNALING, 5:4 MANAGEMENT
                                          (0 forward, 1 copy to host, 2 trap to host, 3 drop)
0x0028  RR_EPS        RW      0x00000000  Signed rate ratio offset, units of 2^-41
0x002C  CLOCK_ID_LO   RW      0x00000000  clockIdentity bytes 4 to 7 (byte 7 in bits 7:0)
0x0030  CLOCK_ID_HI   RW      0x00000000  clockIdentity bytes 0 to 3 (byte 0 in bits 31:24)
0x0034  CNT_CTRL      RW      0x00000000  0 CLEAR_ON_READ (sections 7.7 and 7.8)
0x0038  VERSION       RO      0x00000100  15:8 MAJOR, 7:0 MINOR of the release (1.0)
0x0040  BUF_FREE      RO      see text    11:0 F, the free cells of the shared pool
                                          (section 4.6)
0x0044  BUF_LOW       RO      0x00000800  11:0 lowest BUF_FREE since INIT_DONE or the last
                                          read of BUF_LOW
======  ============  ======  ==========  ====================================================

The unit interrupt bits 8 to 12 follow the level that each unit drives and are
not cleared by a write. RR_AUTO selects the rate ratio measured on port GM_PORT,
the port toward the grandmaster, in place of RR_EPS (section 10). CLOCK_ID is
the clockIdentity that the switch puts in the messages that it sends itself.

7.3 Time base registers
-----------------------

The time base registers are listed in the following table. A read of TOD_NS
latches the whole ToD into a snapshot that TOD_SEC_LO and TOD_SEC_HI return, and
a read of RC_NS does the same for the RC. The snapshot is the ToD (or the RC)
of the ``i_clk`` edge that starts the decode cycle of the read (section 7.1), on
the scale of the stamps of section 5.2.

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
write of FDB_CMD with OP 1 to 4 starts a command and completes when the command
is done.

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
FDB_MAC_HI and FDB_DATA and set FOUND. Read by index sets FOUND to the entry's
VALID bit. Delete sets FOUND when it removed an entry and returns that entry.
Insert always writes VALID and STATIC as 1 and AGE as 0. Other OP values
complete with FAIL after exactly 1 wait state. A learned entry's PORT_MASK has
one bit set. Commands and the switch's own lookups and learns meet on the table,
and each table operation is atomic. A learn of a key that an insert has just
written finds the static entry and leaves it unchanged.

7.6 Queue configuration
-----------------------

QCFG[q] at 0x0400 + 4q holds, for q = 8p + class (0 to 63) and q = 64 for the
host queue, 11:0 RESERVE and 27:16 LIMIT in cells. The reset value is RESERVE 0
and LIMIT 2047. A RESERVE may be written at any time. QCFG reads the written
value, while admission applies the reserve in force of section 4.6, which
follows a lower value at once and a higher one as the shared pool has room.
No register reads the reserve in force. A raise takes from BUF_FREE the part
of the increase above the queue's QDEPTH, so software can take it as complete
once BUF_FREE has read at least that part and the bound of section 4.6 has
passed.

QDEPTH[q] at 0x0600 + 4q (read only, reset 0) holds in 12:0 the cells charged
to queue q, the count that admission compares with RESERVE and LIMIT
(section 4.6). BUF_FREE and QDEPTH are sampled in the decode cycle of the read.
BUF_FREE is defined from INIT_DONE on, when it reads the pool less every
reserve in force, and BUF_LOW holds 0x800 until INIT_DONE.
A read of BUF_LOW returns the lowest free count seen since reset or since the
previous read of BUF_LOW, and restarts the mark from the free count of its
decode cycle.

7.7 Port registers
------------------

Port p (0 to 8, 8 for the host) has the registers in the following table at
0x1000 + 0x100 p.

=======  ============  ======  ==========  ====================================================
Offset   Name          Access  Reset       Fields
=======  ============  ======  ==========  ====================================================
0x00     PORT_CTRL     RW      0x7         0 RX_EN, 1 TX_EN, 2 LEARN_EN
0x04     MAX_LEN       RW      2000        10:0 maximum frame length with FCS, 64 to 2000
0x08     PORT_VLAN     RW      0x00000001  11:0 PVID, 18:16 DEF_TC
0x0C     PTP_TC        RW      7           2:0 class of PTP messages from this port
0x10     FLOOD_MASK    RW      0x0FF       8:0 ports that receive flooded frames
0x14     RX_PHY_LAT    RW      0           15:0 receive PHY latency, ns
0x18     TX_PHY_LAT    RW      0           15:0 transmit PHY latency, ns
0x1C     LINK_DELAY    RW      0           Mean link delay, units of 2^-16 ns
0x40+4i  COUNTER[i]    RO      0           Counter i (0 to 40), low 32 bits
0xE4     RX_BYTES_HI   RO      0           Bits 63:32 of RX_BYTES, as latched by the last
                                           read of COUNTER[39]
0xE8     TX_BYTES_HI   RO      0           Bits 63:32 of TX_BYTES, as latched by the last
                                           read of COUNTER[40]
=======  ============  ======  ==========  ====================================================

The port counters are listed in the following table. Each counts events on the
port named: receive events on the ingress port, transmit and queue events on the
egress port. The frame and event counters are 32 bits wide and wrap. The byte
counters RX_BYTES and TX_BYTES are 64 bits wide, as the octet counters of IEEE
802.3 are. A read of the low word (COUNTER[39] or COUNTER[40]) returns bits 31:0
and latches bits 63:32 of the same value into RX_BYTES_HI or TX_BYTES_HI, so
the two reads give one value. The latches are per port and keep their value
until the next read of their low word.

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
7      DROP_DEST        Frames with no destination (ingress), other than PTP
                        messages discarded or terminated in P2P mode and general
                        messages dropped by GEN_ACTION
8      TX_FRAME         Frames sent, bad FCS included
9      TX_BAD_FCS       Frames sent with a bad FCS
10     TX_UNDERRUN      Egress underruns
11     TX_TRUNC         Frames truncated at queueMaxSDU
12     PTP_CORRECTED    Event messages corrected (egress)
13     PTP_UNCORRECTED  Recognized event messages sent uncorrected (egress)
14     PTP_DISCARDED    Delay_Req and Delay_Resp discarded in P2P mode and general
                        messages dropped by GEN_ACTION (ingress). Terminated Pdelay
                        messages are not counted
15     TS_MISS          Follow_Up or Delay_Resp copies dropped on a two-step miss
16     DROP_SGATE       Frames dropped by a closed stream gate (ingress)
17     DROP_METER       Frames dropped by a flow meter (ingress)
18     DROP_SDU         Frames dropped by a stream filter's maximum SDU (ingress)
19     GB_HOLD          Frames held back by the guard band (egress)
20     TX_OVERRUN       Frames that ran past the close of their gate window (egress)
21     PDLY_EXCHANGE    Completed peer-delay exchanges
22     PDLY_DISCARD     Peer-delay responses discarded
23+c   TX_CLASS[c]      Frames of class c sent (egress, ports 0 to 7)
31+c   DROP_CLASS[c]    Copies of class c refused at admission (egress, ports 0 to 7)
39     RX_BYTES         Bytes of the frames counted by RX_FRAME, FCS included
40     TX_BYTES         Bytes of the frames counted by TX_FRAME, FCS included
=====  ===============  =============================================================

TX_FRAME, TX_CLASS and TX_BYTES count every frame that the port sends,
whatever its FCS. A frame truncated at queueMaxSDU (section 9.10), a frame whose
receive error was found after egress had started (section 4.7) and a frame ended
by an underrun are each counted once in all three, and TX_BYTES adds the bytes
that were sent, FCS included, which for a truncated frame is MAX_SDU. TX_BAD_FCS,
TX_TRUNC and TX_UNDERRUN count the same frames again by their fault. This keeps
the octet counter on the frames of its frame counter, as aOctetsTransmittedOK
follows aFramesTransmittedOK in IEEE 802.3, clause 30. Unlike
aFramesTransmittedOK, TX_FRAME includes frames that leave with a bad FCS.

Of port 8, only DROP_NO_CELL, DROP_DEST, PTP_DISCARDED, DROP_SGATE, DROP_METER
and DROP_SDU count, and its other counters read zero. Counter values are kept in
a register bank per port behind small pre-counters, and a read returns the sum
of both, so every event before the decode cycle of the read (section 7.1) is in
the value returned.

With CNT_CTRL.CLEAR_ON_READ set, a read of a counter returns its value and
restarts it from zero in its decode cycle. Events of that counter in the decode
cycle are then counted in the new value. With the bit clear, reads leave
the counters unchanged. A core reset clears every counter.

7.8 Global counters
-------------------

The global counters are at 0x0300 + 4i: 0 LEARN_REFUSED, 1 LEARN_NEW,
2 AGE_REMOVED, 3 TS_SET_FULL, 4 TS_AGED, 5 RR_UPDATE. They are 32 bits wide,
wrap, and follow CNT_CTRL.CLEAR_ON_READ like the port counters.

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
A counter read and an event of that counter       The event is counted in the next read. A read
in its decode cycle                               with CLEAR_ON_READ leaves the counter at the
                                                  events of its decode cycle
An FDB command and the switch's own lookups,      Each table operation is atomic. Lookups go first,
learns and aging                                  then commands, then learns, then aging
Lookups of several lanes in one cycle             PTP and scheduled lookups first. Every lookup is
                                                  answered within 16 cycles
Decisions of several lanes in one cycle           Served in rounds, each lane at most once in a
                                                  round. Within a round PTP and scheduled decisions
                                                  go first, the others in round-robin order
                                                  (section 4.9)
A frame shorter than 64 bytes ending while        It takes no decision and no queue place, and its
decisions of its lane wait                        lookup answer, if one is due, is discarded
                                                  (section 4.7)
A lookup point reached while the lane's earlier   The request waits for the answer. Only a frame
lookup is still unanswered                        behind a runt at a short gap can meet this
A TC_MODE write and a frame in flight             The frame uses the mode sampled at its decision
Any other configuration write and traffic         Takes effect from the next frame boundary of the
                                                  port, order with the frame in flight free
================================================  ==================================================

7.10 Unit register windows
--------------------------

The registers of the gate engines, the peer-delay engines, the servo, the
two-step table and the stream filters sit in windows of 4 KiB each, listed in
the following table. Offsets within each window are given in the unit's own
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

An aligned access to a window is passed to its unit as one request on
``o_reg_req[w]`` (``reg_req_t``, w as in ``reg_win_e``). The request is valid
for exactly one cycle, the cycle after the decode cycle (section 7.1), and
carries the byte offset ``i_paddr[11:0]``, the direction, and for a write the
data and strobes (a read carries zero data and strobes). The unit answers on
``i_reg_rsp[w]`` with ``ready`` high for exactly one cycle, which may be the
request cycle itself, together with ``err`` and, for a read, ``rdata``. Only
one window request is outstanding at a time.

The APB access completes in the cycle after ``ready``, with ``o_pslverr`` equal
to ``err``. Read data is zero when ``err`` is set. A unit must answer in the
request cycle or one of the 31 cycles after it. When no ``ready`` has come by
then, the access completes in the next cycle with ``o_pslverr`` high and zero
read data, and a late ``ready`` is ignored. An access to a window therefore
takes from 2 to 33 wait states. Each unit also drives a level interrupt on
``i_unit_irq[w]``, shown in IRQ_STATUS (section 7.2).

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
known at most 116 cycles after T and is shown in CHANGE_NS, CHANGE_LO and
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
a credit at or above zero, unless a shaped class above it holds it back
(section 8.7). Apart from that hold, the gate engine adds no cycle: a grant
follows the ``sel_req`` by one cycle as in section 4.4, and two blocked cycles
follow each grant. No grant is given while STATUS.BUSY is set.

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

For the shaper a class is sending from the grant of its frame to the last beat
that the MAC takes. The queue head can be empty between the grant and the first
beat, and the credit earned while waiting must survive that gap. A grant that
``zt_corr`` skips ends at the next ``sel_req``.

A ``sel_req`` can come while the frame ahead is still being sent. While a
frame is on the wire, a shaped class whose gate is open, whose next frame is a
queue frame and which is kept from a grant only by a negative credit or by its
own frame on the wire holds back every class below it. The choice among them
is made once the MAC has taken the last beat of the frame on the wire, with
the credits of that cycle, as at a frame boundary of IEEE 802.1Q, section
8.6.8. Every byte sent so far is then charged, so no shaped frame starts on a
negative credit, and a lower class is chosen at that boundary only if the
shaped class's credit is negative or its gate or guard band does not allow its
frame. A frame chosen at the boundary can leave a gap longer than the minimum
behind the frame before it. Classes above the shaped class are granted as
before. The local frame is not shaped and does not wait.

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
0x54     GATE_NOW         RO      0xFF    7:0 gate states in force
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
PENDING is set. GATE_NOW reads 0xFF while no oper list runs, and 0 after a time
set until the engine has fetched the entry in force.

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

Each port's list RAM (512 x 40) takes one access per cycle. The engine reads
one entry ahead of its use, at most one per cycle. An entry read ahead is
dropped when a cycle is cut short or at a swap, and read again when it is
needed. A register access takes the RAM for one cycle and goes first. The worst case is one access per cycle during the walk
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

9.1 Organization
----------------

The two-step table holds the corrections of two-step event messages until the
Follow_Up or Delay_Resp that carries them leaves. It has 256 entries in 64 sets
of four ways. A set is one word of a single-port RAM, read or written whole in
one cycle, and the table is never searched. The valid bit of every entry is
held in flops. Each entry holds the fields in the following table.

==========  =====  ==============================================================
Field       Bits   Content
==========  =====  ==============================================================
IS_DREQ     1      1 for a Delay_Req, 0 for a Sync
DOMAIN      8      domainNumber
PORT_ID     80     sourcePortIdentity of the event, the requester's for a Delay_Req
SEQ_ID      16     sequenceId
PORT        4      Egress port on which the event left
VALUE       64     Correction in units of 2^-16 ns
EPOCH       8      Age epoch at the insert
==========  =====  ==============================================================

VALUE is the correction that the one-step path would have written into the
event's own correctionField (section 5.3): the residence time scaled by RR, plus
the ingress port's LINK_DELAY for a Sync in peer-to-peer mode.

9.2 Hash
--------

The set of an entry is taken from the low bits of its sequenceId and egress
port, with the fields that name the source of the event folded onto them. The
source is the 90-bit vector

    S = {1'b0, IS_DREQ, DOMAIN[7:0], PORT_ID[79:0]},

and its fold H is the exclusive OR of the fifteen 6-bit slices of S,

    H = S[5:0] ^ S[11:6] ^ S[17:12] ^ ... ^ S[89:84].

The set is

    SET = {SEQ_ID[2:0], PORT[2:0]} ^ H.

SEQ_ID[15:3] and PORT[3] do not enter the set. PORT_ID[79:16] is the
clockIdentity, most significant octet first, and PORT_ID[15:0] the
portNumber. A lookup finds its set in the same way from its key and PORT.
Entries are made on ports 0 to 7 only, so a lookup with PORT 8 (section 9.4)
reads the set of port 0 and misses on the PORT compare.

For one source, which is one value of S, the set is a one-to-one function of
SEQ_ID[2:0] and PORT[2:0]. The copies of one Sync on different ports, and
events of one source whose sequenceIds differ by less than eight, therefore
never share a set.

9.3 Insert
----------

An insert is requested by the egress lane of the port on which the event
leaves, 8 cycles after the MAC commits to the frame, when its VALUE is known.
The events that insert are given in the following table. The mode is the one
sampled at the event's decision (PTP byte 32).

=================================  ==============  ===========================
Event                              TC mode         Entries
=================================  ==============  ===========================
Sync with twoStepFlag set          Two-step        One on every egress port
Delay_Req                          E2E, two-step   One, on port GM_PORT only
Any other frame                    Any             None
Any frame                          One-step        None
=================================  ==============  ===========================

Copies of a Delay_Req in two-step E2E mode on ports other than GM_PORT leave
unchanged and are counted neither as PTP_CORRECTED nor as PTP_UNCORRECTED.

An insert writes the lowest free way of its set, with EPOCH set to the current
epoch (section 9.5). It does not check for an entry with the same key. If all
four ways are valid the insert is refused, the table is left unchanged and
TS_SET_FULL counts it. An insert is made whether or not the event later leaves
with a bad FCS. A copy whose correction goes into the table leaves with its
correctionField unchanged and is counted neither as PTP_CORRECTED nor as
PTP_UNCORRECTED.

An entry is live from the cycle in which its insert is granted up to and
including the cycle after the grant of the lookup, register command or sweep
step that removes it (section 9.7). An entry whose Follow_Up or Delay_Resp
never comes stays live until aging removes it (section 9.5). A source is one
value of S. Each Delay_Req requester is a source of its own, set apart from
the Syncs of the same clock by IS_DREQ.

No insert is refused while the live entries, the new one included, meet the
load given in the following table. Under it every source holds at most one
entry in each set (section 9.2), so no set holds more than four.

===============================  ==================================================
Load                             Limit
===============================  ==================================================
Sources with live entries        At most four, counting every Delay_Req requester
SequenceIds per source           Within eight consecutive sequenceIds, modulo 2^16
Entries per sequenceId and port  At most one for each source
Syncs in flight per source       Eight, each with one entry on every egress port
                                 it leaves by
Delay_Req entries per requester  Eight, each on port GM_PORT
===============================  ==================================================

An insert is refused exactly when four other entries of its set are live in
the cycle of its grant. At the full load, four sources with eight Syncs each on
all eight ports, the table holds 256 entries with one of every source in every
set, and any further insert is refused. That includes an insert of a fifth
source and one of a ninth sequenceId of a source.

9.4 Lookup
----------

A lookup reads the set of its key and port and hits on a valid way whose key
and PORT match. The lowest matching way is taken and removed. A lookup finds
only entries whose insert was granted before it.

Each copy of a Follow_Up is looked up by the lane of its own egress port, with
PORT equal to that port, as soon as the buffer reader offers the first word of
the copy. The copy's first beat is held until the answer.

A Delay_Resp is looked up once per frame by its ingress lane, with PORT equal
to its ingress port, when requestingPortIdentity has arrived (PTP byte 54). Its
decision waits for the answer, and the hit and VALUE travel in the frame
descriptor to every copy. Decisions of later frames of the same port wait
behind it, so that each lane's decisions leave in frame order. Runts that end
during the wait take no decision and no place in the queue (section 4.7).
The host lane looks up with PORT 8, which never holds an entry. A Delay_Resp
whose frame ends before PTP byte 54 or with an error at that point is not looked up
and counts as a miss. An entry found by a Delay_Resp that is later dropped, or
that ends with a bad FCS, is still removed. A miss carries a VALUE of 0 in the
descriptor.

The outcome at each egress copy is given in the following table.

==========  ==============================================================
Result      Outcome
==========  ==============================================================
Hit         VALUE is added to correctionField, in either mode. The IPv4
            UDP checksum is zeroed and the IPv6 compensation bytes are
            rewritten as for an event message (section 6.3)
Miss        Two-step mode: the copy is dropped and TS_MISS counts it. The
            copy never reaches the MAC and its words are drained from the
            buffer reader
Miss        One-step mode: the copy is forwarded unchanged
==========  ==============================================================

The mode is the one sampled at the Follow_Up's or Delay_Resp's own decision. A
hit on a message over IPv6 without room for the compensation bytes is
forwarded unchanged and its entry removed. Follow_Up and Delay_Resp are general
messages, so a corrected copy is not counted as PTP_CORRECTED.

9.5 Aging
---------

An epoch counter of 8 bits advances once every AGE_TICK × 2,048 cycles while
AGE_EN is set. The age of an entry is the current epoch minus its EPOCH,
modulo 256. A sweep reads one set at a time in increasing set order and removes
the lowest valid way whose age is above AGE_LIMIT. A set with more than one such
way is read again before the sweep moves on. Each removal is counted by
TS_AGED. A pass over all sets takes at most 256 sweep steps of at most 29
cycles each, so an entry is removed at most 7,424 cycles after its age passes
AGE_LIMIT. With AGE_EN clear the epoch and the sweep stop, and no entry ages.

9.6 Arbitration and throughput
------------------------------

Every table operation takes one RAM cycle: an insert is a write, and a lookup,
a sweep step and a register read are each a read followed by an update of the
valid flops. The table accepts one operation per cycle, in grant order. The
requesters are the eight lane inserts, the eight lane lookups, the nine ingress
lookups, the register command and the sweep. They share one round-robin
arbiter of 27 positions, in this order: the inserts of lanes 0 to 7, the
lookups of lanes 0 to 7, the ingress lookups of writers 0 to 8, the register
command and the sweep. The grant goes to the first requester after the last
one granted, wrapping past the sweep to lane 0's insert. Every requester holds
at most one request, so each request is granted within 26 cycles after it is
first presented. A lookup is
answered 3 cycles after its grant and a register command completes 3 cycles
after its grant.

A lane presents its Follow_Up lookup one cycle after the first word of the copy
is offered, and the copy's first beat can be formed in the cycle after the
answer. The start of a Follow_Up copy is therefore delayed by at most 31 cycles
past the offer of its first word. At line rate that word is offered while the
preceding frame is still being sent. When only the lanes, the sweep and a
register command compete, a lookup is answered within 20 cycles, which is
early enough for a minimum-size Follow_Up sent right after its Sync. Such
pairs on all eight ports in lock step started every Follow_Up without delay and
lost no insert (make unit-corr). The table unit test found a worst grant wait
of 7 cycles for them (make unit-ts). A lane commits to frames at least 42
cycles apart and its insert is granted within 26 cycles, so a lane never holds
two inserts. The decision of a Delay_Resp is delayed by at most 31 cycles.

9.7 Concurrent requests
-----------------------

The outcome where requests meet on one set or entry is given in the following
table.

================================================  ==================================================
Requests                                          Outcome
================================================  ==================================================
Insert and lookup of the same key requested in    Served in grant order. A lookup granted before
one cycle                                         the insert misses, one granted after it hits
Insert granted in the cycle after a lookup,       Both take effect. The insert does not use the
command or sweep step that removes a way of the   way being removed, and is refused if no other
same set                                          way is free
Two inserts of the same key                       Both are stored. Lookups take the lower way first
Register read of an entry while an insert         Served in grant order. The read returns the entry
writes it                                         as before or after the insert, never a mixture
Register clear of an entry and a lookup of it     Served in grant order. The later one finds the
                                                  entry gone
Sweep and lookup of one expired entry             Served in grant order. Whichever is first removes
                                                  it, the other misses or skips it
Write of TS_CTRL while the sweep runs             A sweep step compares ages with AGE_LIMIT as it is
                                                  two cycles after the step's grant
Change of GM_PORT while a Delay_Req is in the     Each lane uses GM_PORT as it is when the lane
egress lanes                                      takes the first word of its copy
================================================  ==================================================

9.8 Registers
-------------

The registers of the TS window (base 0x5000) are listed in the following
table. A write of TS_CMD runs an indirect read of one entry and completes when
its result is in TS_ENTRY to TS_VALUE_HI, within 30 cycles. A write to a
read-only register has no effect. An access to any other offset completes with
an error. The table raises no interrupt, so the TS
bit of IRQ_STATUS is always 0.

======  ==============  ======  ==========  ====================================================
Offset  Name            Access  Reset       Fields
======  ==============  ======  ==========  ====================================================
0x000   TS_CTRL         RW      0x00001001  0 AGE_EN, 14:8 AGE_LIMIT (epochs)
0x004   TS_AGE_TICK     RW      0x00000200  15:0 epoch length in units of 2,048 cycles,
                                            0 acts as 1
0x008   TS_OCCUPANCY    RO      0           8:0 valid entries
0x00C   TS_EPOCH        RO      0           7:0 current epoch
0x010   TS_CMD          RW      0           7:2 set, 1:0 way, 8 CLEAR (remove the entry
                                            after it is read)
0x014   TS_ENTRY        RO      0           0 VALID, 1 IS_DREQ, 7:4 PORT, 15:8 DOMAIN,
                                            23:16 AGE
0x018   TS_SEQ_ID       RO      0           15:0 SEQ_ID
0x01C   TS_PORT_ID0     RO      0           PORT_ID[31:0]
0x020   TS_PORT_ID1     RO      0           PORT_ID[63:32]
0x024   TS_PORT_ID2     RO      0           15:0 PORT_ID[79:64]
0x028   TS_VALUE_LO     RO      0           VALUE[31:0]
0x02C   TS_VALUE_HI     RO      0           VALUE[63:32]
======  ==============  ======  ==========  ====================================================

The other fields of an entry whose VALID reads 0 are undefined. A CLEAR of
an invalid entry has no effect. Refused inserts are counted by the TS_SET_FULL
global counter (section 7.8) and removals by aging by the TS_AGED global
counter.

9.9 Reset
---------

A core reset clears every VALID bit, the epoch and the occupancy, sets the
registers to their reset values and drops every request in flight. The RAM
itself is not cleared. The table takes requests and register accesses from the
first cycle after reset.

9.10 queueMaxSDU truncation
---------------------------

Each grant carries the queueMaxSDU of the granted class as MAX_SDU, in bytes
with the FCS, and 0 means no limit. A frame longer than a non-zero MAX_SDU is
cut: exactly MAX_SDU bytes are sent, the last four of them an inverted FCS over
the bytes before them, and TX_TRUNC and TX_BAD_FCS count it. The rest of its
words are drained from the reader. A truncated frame is still edited where the
edit lies in front of the FCS. Its correctionField is edited only if it ends at
least four bytes before MAX_SDU (correctionField offset + 12 <= MAX_SDU), and
its IPv6 compensation bytes only if they end at least four bytes before
MAX_SDU. A byte in front of the FCS that is not edited keeps its received
value. MAX_SDU must be 0 or at least 64.

9.11 Local frames
-----------------

The peer-delay engines send their own PTP frames through the local word and
descriptor path of each lane. The lane reads only the descriptor fields in the
following table, taken with the first word. Every other field must be 0.

==================  ===============================================================
Field               Value for a local frame
==================  ===============================================================
in_port             The lane's own port
ts_req, tag         1 and a tag to return the egress time through the timestamp
                    FIFO, else 0
ptp.is_ptp          1
ptp.enc             ENC_L2
ptp.ptp_off         14
ptp.msg_type        Message type of the frame
ptp.msg_len         messageLength
ptp.corr_en         1 to add the turnaround, otherwise 0
rc_sec, rc_ns,      For corr_en, the RC stamp (seconds bits 1:0, ns, 2^-16 ns) and
rc_sub, rr_acc      the RR_ACC value of the Pdelay_Req's ingress
==================  ===============================================================

With corr_en set the lane adds (RC_egress - rc) + (RR_ACC_egress - rr_acc) to
the correctionField of the frame bytes, as for a residence time (section 5.3).
A local frame must not set add_link, ts_insert or ts_lookup.

The MAC's SFD stamp of every local frame (ToD and RC) is given by the egress
editor on its ``o_local_stamp[p]``, valid for one cycle, in the cycle after the
MAC reports it.

9.12 Per-class transmit events
------------------------------

``o_class_evt[p].tx_frame`` has one bit set, that of the granted class, in the
cycle after the last beat of each frame leaves the lane, dropped copies
excepted. The drop bits are 0.

10 Peer delay and rate ratio
============================

10.1 Design
-----------

The peer-delay unit (``zt_pdly``) holds eight port engines, a local frame
formatter per port, the cumulative rate-ratio estimator and one shared
sequential arithmetic unit. Each engine answers Pdelay_Req messages received on
its port and, when its initiator is enabled, measures the mean link delay and
the neighbor rate ratio toward its peer. The formatter of the port toward the
grandmaster also sends the servo's Delay_Req messages. Message formats follow
IEEE 1588-2008, sections 13.3, 13.6, 13.9, 13.10 and 13.11, and the peer-delay
mechanism follows IEEE 1588-2008, section 11.4, and IEEE 802.1AS-2011, section
11.2.

The engines answer and initiate only in peer-to-peer mode (TC_MODE.P2P set). In
end-to-end mode the switch forwards Pdelay messages like other event messages,
and the engines neither answer nor initiate. Every peer-delay stamp is taken
from the residence counter (RC). Delay_Req stamps are taken from the ToD.

Local frames are granted by the transmission selection in the port's PTP class
(PTP_TC), and the egress editor regenerates their FCS. A port sends one local
frame at a time: the formatter offers the next frame only after the egress SFD
stamp of the previous one has returned, or 2,048 cycles after its last byte was
taken, whichever is first.

10.2 Ports
----------

The ports of ``zt_pdly`` are listed in the following table.

=================  =====  ==========================  =========================================
Signal             Dir    Type                        Description
=================  =====  ==========================  =========================================
i_clk              in     logic                       Core clock
i_rst_n            in     logic                       Core reset, synchronous, active low
i_timebus          in     timebus_t                   RC, RR_ACC and addend
i_port_cfg         in     port_cfg_t [9]              LINK_DELAY and PTP_TC of each port
i_tc_cfg           in     tc_cfg_t                    TC mode, RR_EPS, rr_auto, gm_port, clock_id
i_ptp_rec          in     ptp_rec_t [8]               PTP message records of the MAC ports
o_local_head       out    qhead_t [8]                 Local frame waiting, with its length
o_local_word       out    eg_word_t [8]               Local frame words
o_local_desc       out    desc_t [8]                  Local frame descriptor
i_local_ready      in     logic [8]                   Word taken when valid and ready
i_local_stamp      in     tx_stamp_t [8]              Egress SFD stamp of each local frame
i_dreq             in     dreq_cmd_t                  Send one Delay_Req
o_dreq_sent        out    dreq_sent_t                 Egress ToD of that Delay_Req
o_link_delay       out    logic [8][32]               Link delay per port, units of 2^-16 ns
o_eps              out    logic [32]                  Rate ratio offset for the time base
i_reg_req          in     reg_req_t                   PDLY window access
o_reg_rsp          out    reg_rsp_t                   PDLY window answer
o_irq              out    logic                       Interrupt, level
o_evt              out    port_evt_t [8]              pdly_exchange and pdly_discard only
o_glob_evt         out    glob_evt_t                  rr_update only
=================  =====  ==========================  =========================================

10.3 Local frames
-----------------

Every local frame is an untagged L2 frame with EtherType 0x88F7 and source
address SRC_MAC. Pdelay messages go to 01-80-C2-00-00-0E and Delay_Req to
01-1B-19-00-00-00. The PTP header has transportSpecific 0 and versionPTP 2, and
its sourcePortIdentity is clock_id with portNumber p + 1 for port p (offset 34,
10 bytes). The fields that differ between the frames are given in the following
table, with offsets in frame bytes from the first destination address byte.
Multi-byte fields are sent most significant byte first. Bytes not listed are
zero, including the four FCS bytes that the egress editor replaces.

==================  ======  =============  =============  =============  =============
Field               Offset  Pdelay_Req     Pdelay_Resp    Resp_FU        Delay_Req
==================  ======  =============  =============  =============  =============
messageType         14      0x2            0x3            0xA            0x1
messageLength       16      54             54             54             44
domainNumber        18      DOMAIN         Request's      Request's      DOMAIN
flagField           20      0              0x0200 in      0              0
                                           two-step
correctionField     22      0              Table below    Table below    0
sequenceId          44      Own counter    Request's      Request's      Command's
controlField        46      5              5              5              1
logMessageInterval  47      LOG_INTERVAL   0x7F           0x7F           0x7F
Timestamp           48      0              t2 or 0        t3             0
requestingPortId    58      0              Request's      Request's      None
                                           source         source
Frame length        \-      72             72             72             64
==================  ======  =============  =============  =============  =============

The timestamp is 6 bytes of seconds and 4 bytes of nanoseconds. A Delay_Req is
padded with two zero bytes (58 and 59) before its FCS.

The responder's correctionField values depend on TC_MODE.TWO_STEP, sampled when
the Pdelay_Req record arrives, as the following table shows. t2 is the RC
ingress stamp of the Pdelay_Req and t3 the RC egress stamp of the Pdelay_Resp,
and sub(t) is the fraction of a nanosecond of a stamp in units of 2^-16 ns.

===========  ================================  ===============================
Mode         Pdelay_Resp                       Pdelay_Resp_Follow_Up
===========  ================================  ===============================
One-step     correctionField of the request,   Not sent
             plus the turnaround added by the
             egress editor; timestamp 0
Two-step     correctionField -sub(t2);         correctionField of the request
             timestamp t2 (seconds and whole   plus sub(t3); timestamp t3
             nanoseconds); twoStepFlag set
===========  ================================  ===============================

In one-step mode the descriptor of the Pdelay_Resp asks the egress editor for a
correction with the request's ingress stamps (rc_sec, rc_ns, rc_sub and
rr_acc) as the ingress side, so the editor adds (RC_egress - RC_ingress) +
(RR_ACC_egress - RR_ACC_ingress) by the arithmetic of section 5.3. The
turnaround is therefore scaled by RR like a residence time. This Pdelay_Resp is
counted as PTP_CORRECTED. The other local frames ask for no
correction and are not counted as PTP messages.

10.4 Responder
--------------

A Pdelay_Req record on port p, with P2P set and RESP_EN of the port set, is
answered with one Pdelay_Resp and, in two-step mode, one Pdelay_Resp_Follow_Up.
The Follow_Up is sent once the stamp t3 of its Pdelay_Resp has returned, and
before any other local frame of the port.

10.5 Initiator
--------------

An enabled initiator (INIT_EN and P2P set) sends its first Pdelay_Req within a
few cycles and then one every PD_INTERVAL cycles. The sequenceId is 0 in the
first request after reset and increments with every request. An exchange is
open from the request until it completes or is discarded. Responses are matched to the open exchange by sequenceId and by
requestingPortIdentity equal to the port's own sourcePortIdentity, and a
Follow_Up also by sourcePortIdentity equal to that of the Pdelay_Resp. A
Pdelay_Resp with twoStepFlag clear completes the exchange. A Pdelay_Resp with
twoStepFlag set waits for its Follow_Up.

The following events discard the open exchange. Each discard is counted once on
the port (pdly_discard) and sets the port's IRQ_STATUS bit. Records whose
requestingPortIdentity is not the port's own are ignored, and so are responses
while no exchange is open.

- No completion within PD_TIMEOUT cycles of the request.
- A response with the own requestingPortIdentity and another sequenceId.
- A second Pdelay_Resp for the exchange (duplicate), or a Follow_Up before its
  Pdelay_Resp, or a Follow_Up from another sourcePortIdentity.
- The next request becoming due while the exchange is still open.
- The request's egress stamp not returning (section 10.1).

Each completed exchange is counted (pdly_exchange). Its results are computed in
units of 2^-16 ns, where t1 and t4 are the RC egress stamp of the request and
the RC ingress stamp of the response, t2 and t3 the response's timestamps, and
c1 and c2 the correctionFields of the Pdelay_Resp and Follow_Up.

    turnaround = (t3 - t2) + c1 + c2        (two-step)
    turnaround = c1                         (one-step)
    D = floor(((t4 - t1) × (1 + NRR × 2^-41) - turnaround) / 2)

The product with NRR is rounded to the nearest unit. The first exchange after
INIT_EN is set loads MLD with D and sets MLD_VALID. Each later exchange updates

    MLD = MLD + floor((D - MLD) / 2^SHIFT)

The neighbor rate ratio is measured over NRR_N completed two-step exchanges.
With r = t3 + c2 (the responder's time of the response) and the same values
N exchanges earlier marked with 0,

    NRR = round(((r - r0) - (t4 - t40)) × 2^41 / (t4 - t40))

which is RR - 1 of the responder toward this port in units of 2^-41. NRR stays
0 until the first window ends. One-step exchanges give no t3 and leave the
window unchanged. A window longer than 2^27 cycles (2.1 s), or a ratio with
magnitude of 2^-10 or more, gives no result, and a new window starts at that
exchange.

The accuracy of D and MLD follows from the stamps of section 5.2, in which t2
and t4 are each within ±4 ns of the true time and t1 and t3 are exact. The
stamp errors e2 and e4 enter the round trip once each, so D is off by
(e2 + e4) / 2, which is within ±4 ns. The rounding of the product with NRR
moves D by at most a quarter unit either way and the floor of the halving by up
to half a unit down, so a D is within -4 ns - 0.75 units and +4 ns + 0.25 units
of the link delay when NRR is exact. An NRR error of e adds e (t4 - t1) / 2.

The filter never takes MLD above the highest D since it was loaded, and its
floor keeps MLD at most 2^SHIFT - 1 units below the lowest D. MLD is therefore
within -4 ns - (2^SHIFT - 0.25) units and +4 ns + 0.25 units of the link
delay, which is -4.0003 ns to +4.0001 ns at the reset SHIFT of 4. Averaging
narrows the spread of MLD for random stamp errors but does not tighten this
bound. The error of NRR is within (e3 + e4) / (t4 - t40), where e3 and e4 are the stamp
errors of t3 and t4, so 8 ns over a window of NRR_N × PD_INTERVAL cycles.
Applied to a round trip of 20 µs an NRR error of 1e-5 moves D by 0.1 ns.

o_link_delay[p] is MLD, limited to 0 and above, while MLD_VALID is set, and the
port's LINK_DELAY register otherwise. Clearing INIT_EN closes the open exchange
without counting it and clears MLD_VALID and NRR_VALID.

A local frame that is never taken stays offered, and the engine's exchanges
then end by time-out.

10.6 Delay_Req
--------------

A command on ``i_dreq`` makes the formatter of port GM_PORT (tc_cfg_t.gm_port)
send one Delay_Req with the command's sequenceId. Its egress ToD stamp is
returned on ``o_dreq_sent`` with the same sequenceId in the cycle after the
stamp arrives. A command is ignored when gm_port is not a MAC port.

10.7 Rate ratio
---------------

The estimator measures the rate of the grandmaster's time against the core
clock from Syncs received on port GM_PORT with domainNumber RR_DOMAIN. The
grandmaster time of a Sync is its originTimestamp plus its correctionField, or
for a Sync with twoStepFlag set the preciseOriginTimestamp plus the
correctionFields of the Sync and of the Follow_Up with the same sequenceId and
sourcePortIdentity. Syncs are used in either TC mode. The local time of a Sync
is the core cycle count at its ingress stamp, in units of 16 ns. It is found
from the cycle count at the record, less the RC elapsed since the stamp scaled
by 16 ns over the addend. Every RR_WINDOW Syncs the ratio of the
grandmaster interval g to the core interval c gives

    e = round((g - c) × 2^41 / c)

which is counted (rr_update). The offset of the RC against the core clock,
a = (addend - 16 ns) / 16 ns in units of 2^-41, is then removed as

    EPS = (e - a) - round((e - a) × a × 2^-41)

The first-order part follows a change of the addend in the next cycle, and the
product within 400 cycles. EPS_MEAS holds the result, and
``o_eps`` is EPS_MEAS when tc_cfg_t.rr_auto and RR_VALID are set, and RR_EPS
otherwise.

The first Sync after reset or after a change of GM_PORT opens a window, and
the Sync that closes a window opens the next, so estimates come at Syncs
RR_WINDOW + 1, 2 × RR_WINDOW + 1 and so on. A ratio with magnitude of 2^-10 or
more gives no result. A window still open 2^27 cycles after its first Sync
gives no result either, and the next Sync opens a new window in its place. A
Sync whose Follow_Up has not arrived before the next Sync is left out.

The estimate's error is set by the ingress stamps, each within ±4 ns, so the
error of e is within 8 ns / (RR_WINDOW × Sync interval). The correction budget
asks for an EPS error below 1e-8, which gives ±0.01 ns at a residence of 1 ms,
and a window of at least 0.8 s meets it. The reset RR_WINDOW of 128 Syncs is
1 s at 128 Syncs per second. The arithmetic adds less than 1e-11. An addend
change between the stamp of a Sync and its record, about 40 cycles apart, moves
that Sync's local time by the elapsed time times the relative change, below
0.13 ns for a change of 2e-4, which is 1.3e-10 of a 1 s window.

One sequential unit divides and multiplies for every engine and for the
estimator, one operation at a time in 35 cycles, taken in round-robin order.
Every request is answered within 350 cycles.

10.8 Registers
--------------

The registers of the PDLY window are listed in the following table. Port p has
its registers at 0x100 + 0x20 p. Offsets not listed answer with an error.

======  ============  ======  ==========  ==============================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ==============================================
0x000   PDLY_CTRL     RW      0x00000000  7:0 DOMAIN (of Pdelay_Req and Delay_Req),
                                          15:8 RR_DOMAIN
0x004   SRC_MAC_LO    RW      0x00000000  MAC address bytes 2 to 5 (byte 5 in bits 7:0)
0x008   SRC_MAC_HI    RW      0x00000000  15:0 MAC address bytes 0 and 1 (byte 0 in 15:8)
0x00C   RR_WINDOW     RW      0x00000080  15:0 Syncs per estimate, 0 is taken as 1
0x010   EPS_MEAS      RO      0x00000000  Measured EPS, signed, units of 2^-41
0x014   RR_STATUS     RO      0x00000000  0 RR_VALID, 31:16 estimates made (wrapping)
0x018   IRQ_STATUS    W1C     0x00000000  7:0 DISCARD of port p, 8 RR_REJECT
0x01C   IRQ_ENABLE    RW      0x00000000  Same bits; o_irq is the OR of enabled bits
+0x00   PD_CTRL       RW      0x00080401  0 RESP_EN, 1 INIT_EN, 11:8 SHIFT,
                                          23:16 NRR_N (0 is taken as 1),
                                          31:24 LOG_INTERVAL
+0x04   PD_INTERVAL   RW      0x03B9ACA0  Cycles between requests, at least 4,096
+0x08   PD_TIMEOUT    RW      0x00098968  Cycles from a request to its completion
+0x0C   PD_MLD        RO      0x00000000  Filtered meanLinkDelay, signed, 2^-16 ns
+0x10   PD_NRR        RO      0x00000000  Neighbor rate ratio - 1, signed, 2^-41
+0x14   PD_STATUS     RO      0xFFFF0000  0 MLD_VALID, 1 NRR_VALID, 2 OPEN,
                                          31:16 sequenceId of the last request
+0x18   PD_DELAY      RO      0x00000000  D of the last exchange, signed, 2^-16 ns
======  ============  ======  ==========  ==============================================

RR_REJECT is set when a window ends without an estimate. Every access is
answered in the cycle after its request.

10.9 Concurrent requests
------------------------

The outcome of requests that meet is given in the following table.

================================================  ==================================================
Requests                                          Outcome
================================================  ==================================================
A Pdelay_Req while the previous response waits    The new request replaces the waiting response,
to leave (not yet offered)                        and the older request is left unanswered
A Pdelay_Req while the previous response is       The offered frame leaves unchanged, and the new
offered or leaving                                response follows it
Two Pdelay_Req back to back                       Both are answered, unless the first answer is
                                                  still waiting behind another local frame, which
                                                  the later one then replaces
A Delay_Req command while a Pdelay frame is       The Pdelay frame leaves first. The Delay_Req
offered on the same port                          waits and then goes before any Pdelay_Req
Two Delay_Req commands before the first leaves    The later sequenceId is sent, once
A Follow_Up, Pdelay_Resp, Delay_Req and           Sent in that order of priority
Pdelay_Req all waiting
A write of PD_INTERVAL while an exchange is open  The exchange is unaffected. The next request is
                                                  due when the cycles since the last request reach
                                                  the new PD_INTERVAL, or in the next cycle if they
                                                  already have
A write of PD_TIMEOUT while an exchange is open   The open exchange is timed against the new value
A request due while the previous exchange's       The request waits until that arithmetic is done
arithmetic is still running
Software and measured RR at once                  rr_auto selects, section 10.7
================================================  ==================================================

11 Servo
========

The servo (``zt_servo``) slaves the ToD to the grandmaster seen through the port
GM_PORT. It pairs each Sync with its Follow_Up, computes the offset of the ToD
from the master time, and drives a PI loop whose integral term sets the
frequency addend and whose proportional term sets the ToD slew. The ToD is
therefore corrected in phase and frequency and never stepped by the servo. The
RC follows the addend alone, so a phase correction while a Sync is resident does
not change its residence time.

The path delay comes from the peer-delay engine of GM_PORT (LINK_DELAY, peer to
peer) or from the servo's own Delay_Req exchanges (end to end). In end-to-end
mode a Delay_Req is sent every DREQ_N paired Syncs, so the loop runs one way
between two-way exchanges with the last filtered delay.

11.1 Ports
----------

The ports of ``zt_servo`` are listed in the following table. All are on
``i_clk``.

=============  =====  ====================  ===================================================
Signal         Dir    Type                  Description
=============  =====  ====================  ===================================================
i_clk          in     logic                 Core clock
i_rst_n        in     logic                 Core reset, synchronous, active low
i_timebus      in     timebus_t             ToD, RC and the set pulse ``tod_set``
i_tc_cfg       in     tc_cfg_t              ``gm_port`` and ``clock_id`` are used
i_ptp_rec      in     ptp_rec_t [8]         PTP message records of the MAC ports
i_link_delay   in     [8][31:0]             meanLinkDelay per port, 2^-16 ns, unsigned
o_dreq         out    dreq_cmd_t            Delay_Req request to the GM_PORT formatter
i_dreq_sent    in     dreq_sent_t           Egress SFD ToD of that Delay_Req
o_servo        out    servo_adj_t           Addend and slew, ``valid`` one cycle per update
o_servo_en     out    logic                 CTRL.EN, selects the servo's addend in the time base
i_reg_req      in     reg_req_t             SERVO register window access
o_reg_rsp      out    reg_rsp_t             Response, one cycle after the access
o_irq          out    logic                 Interrupt, level, active high
=============  =====  ====================  ===================================================

The time base takes ``o_servo`` while ``o_servo_en`` is high. When CTRL.EN is
cleared the time base returns to its own ADDEND and SLEW registers.

11.2 Measurements
-----------------

Only records of port GM_PORT whose domainNumber equals CTRL.DOMAIN are used.
Times are handled as signed integers in units of 2^-16 ns. A PTP timestamp is
written (s, n) for its 48-bit seconds and 32-bit nanoseconds, and a stamp
(s, n, u) adds its 16-bit sub-nanoseconds. The difference of a stamp X and a
timestamp Y, less a correction C, is

    diff(X, Y, C) = ((X.s - Y.s) × 10^9 + X.n - Y.n) × 2^16 + X.u - C

and is called far when X.s - Y.s lies outside -4 to 3. A far difference is never
used for the delay, and a far offset always stops the loop (section 11.4).

A one-step Sync (twoStepFlag, bit 9 of flags, clear) is paired at once. A
two-step Sync is held until a Follow_Up with the same sequenceId and
sourcePortIdentity arrives. With t2 the Sync's ``stamp.tod``, t1 the Sync's
originTimestamp or the Follow_Up's preciseOriginTimestamp, and Cs and Cf the
correctionFields of the Sync and the Follow_Up (Cf = 0 for a one-step Sync),
each paired Sync gives

    ms = diff(t2, t1, Cs + Cf)

A Delay_Req exchange gives, with t3 the ToD stamp of ``i_dreq_sent`` and t4 and
Cr the receiveTimestamp and correctionField of the matching Delay_Resp,

    q = diff(t3, t4, -Cr)

The slew moves the ToD against the master between t2 and t3. The servo measures
that phase through the ToD less RC, which the slew alone changes. With
M = 10^9 × 2^16,

    phi(T, R) = ((T.n × 2^16 + T.u) - (R.n × 2^16 + R.u)) mod M

is taken at t2 from the Sync record (``stamp.tod``, ``stamp.rc``) and at t3 from
``i_timebus`` in the cycle that ``i_dreq_sent`` is taken (the upper 16 bits of
``frac`` serve as sub-nanoseconds). Their difference dphi = phi3 - phi2 is
brought into -M/2 to M/2 - 1 by adding or subtracting M. The Sync used for the
exchange is the last paired Sync before the Delay_Resp (ms and phi2 are its
values). The raw and filtered path delays are

    raw = (ms - q + dphi) >>> 1
    D   = raw                            first exchange after enable
    D   = D + ((raw - D) >>> F)          every later exchange

where ``>>>`` is an arithmetic shift (rounding toward minus infinity) and F is
CTRL.DELAY_FILT. In peer-to-peer mode D is LINK_DELAY of GM_PORT, sampled when
the offset is computed. The offset of the ToD from the master is

    theta = ms - D

so theta is positive when the ToD is ahead of the master.

11.3 Loop
---------

Every paired Sync with a valid delay that passes the limit check updates the
loop. KP and KI are unsigned with 24 fraction bits. ADJ is the signed integral
term in units of 2^-32 ns per cycle, and the products are rounded half up:

    p     = (theta × KP + 2^23) >>> 24
    i     = (theta × KI + 2^23) >>> 24
    SLEW  = min(max(-p, -SLEW_MAX), SLEW_MAX)
    ADJ   = min(max(ADJ - i, -ADDEND_RANGE), ADDEND_RANGE)
    addend = 16 ns + ADJ × 2^-32 ns

The integral term is the clamped state itself, so it never winds up. The update
leaves on ``o_servo`` within 32 cycles of the record that completed the pair,
and the time base applies the slew every cycle until the next update. A
gain G per Sync interval of N cycles is written as G × 2^40 / N. The reset
values KP = 0x00180D44 and KI = 0x000A4ED4 are 0.7 and 0.3 at 128 Syncs per
second (N = 488,281.25). They place the closed-loop poles at a radius of 0.55
per interval when the update follows its Sync closely.

When CTRL.EN rises the loop state is cleared (no Sync held, no exchange in
flight, no delay, lock count 0, STOPPED and TIMED_OUT clear) and an update with
ADJ and a slew of zero is sent at once. ADJ keeps its value, so software can
seed the frequency.

11.4 Lock, limit and time-out
-----------------------------

Every loop update with abs(theta) ≤ LOCK_BOUND × 2^16 counts one, and any other
update clears the count. STATUS.LOCKED is set when the count reaches LOCK_COUNT
(0 acts as 1), and cleared by an update beyond the bound, a stop, a time-out, a
ToD set or step, or CTRL.EN low.

A paired Sync whose ms is far, or whose abs(theta) exceeds OFFSET_LIMIT × 2^16,
stops the loop. STATUS.STOPPED is set and, if it was clear, an update with the
last ADJ and a slew of zero is sent. The check uses D = 0 in end-to-end mode
before the first exchange. While stopped, offsets and delay exchanges go on but
the loop is not updated. Software sets the ToD and writes CMD.REARM, and the
next paired Sync updates the loop again if it passes the check.

When SYNC_TIMEOUT is not zero and that many cycles pass without a paired Sync,
STATUS.TIMED_OUT is set and an update with the last ADJ and a slew of zero is
sent. The next paired Sync clears TIMED_OUT and updates the loop as usual.

11.5 Delay requests
-------------------

In end-to-end mode the first paired Sync after enable, and then every DREQ_N-th
paired Sync (0 acts as 1), asserts ``o_dreq`` for one cycle with a sequenceId
that starts at 0 after reset and rises by one for each request. The request
replaces any exchange still in flight. The ``i_dreq_sent`` with that sequenceId
gives t3. The exchange completes with the first Delay_Resp whose sequenceId
matches, whose requestingPortIdentity is ``clock_id`` with port number
GM_PORT + 1, and which arrives after t3. A Delay_Resp that arrives before t3 is
ignored and the exchange waits. No request is made in peer-to-peer mode.

11.6 Set and step of the ToD
----------------------------

A ``tod_set`` pulse on the time bus while CTRL.EN is high discards the Sync
held for its Follow_Up, the exchange in flight, the last ms and every
computation in progress. Records and ``i_dreq_sent`` that arrive in the 2,048
cycles after the pulse are ignored, because their stamps can predate the set.
An update with the last ADJ and a slew of zero is sent, LOCKED and the lock
count are cleared, and the delay request count restarts, so the next paired Sync
requests a Delay_Req. ADJ, D, STOPPED and TIMED_OUT are kept.

11.7 Concurrent events
----------------------

The outcome where events meet is given in the following table. Records of port
GM_PORT arrive at least 40 cycles apart, longer than every computation, so an
offset always uses the delay of every Delay_Resp received before its pairing
record.

===============================================  ===================================================
Events                                           Outcome
===============================================  ===================================================
A Follow_Up and a Delay_Resp in one cycle        Cannot occur, both come from GM_PORT, which
                                                 gives one record per cycle
A record and ``i_dreq_sent`` in one cycle        Both are taken
A second Sync before the Follow_Up               The second Sync replaces the first, whose
                                                 Follow_Up then matches nothing and is ignored
A Sync whose Follow_Up never comes               Replaced by the next Sync. The time-out counts on.
A Follow_Up with a matching sequenceId but       Ignored, the Sync stays held
another sourcePortIdentity
ADJUST write while the loop runs                 ADJ takes the written value unclamped, an update
                                                 with it and the current slew is sent, and the next
                                                 loop update starts from it
ADJUST write while a loop update is computed,    The written value is kept, and the update sets
or in the cycle of its result                    only the slew
``tod_set`` and a loop update in one cycle       The update is discarded (section 11.6)
A paired Sync whose difference is complete in    The Sync is counted in SYNC_COUNT, and its offset
the cycle of a ``tod_set`` pulse or of CTRL.EN   is discarded, so OFFSET and the loop keep their
low                                              values
CMD.REARM and a Sync beyond the limit            STOPPED stays set
A paired Sync and the time-out in one cycle      The Sync is taken, no time-out
A W1C clear and a new event of one IRQ bit       The bit stays set
===============================================  ===================================================

11.8 Registers
--------------

The registers of the SERVO window are listed in the following table. Widths not
given are 32 bits. OFFSET_LO and DELAY_LO latch the upper word of their value
for the following read of OFFSET_HI and DELAY_HI. Reserved bits read as zero,
and an access to an unlisted offset completes with ``err`` and no effect.

======  ============  ======  ==========  ====================================================
Offset  Name          Access  Reset       Fields
======  ============  ======  ==========  ====================================================
0x000   CTRL          RW      0x00000408  0 EN, 1 P2P (delay from LINK_DELAY),
                                          4:2 DELAY_FILT, 15:8 DREQ_N, 23:16 DOMAIN
0x004   CMD           WO      0           0 REARM (clears STOPPED)
0x008   STATUS        RO      0           0 LOCKED, 1 STOPPED, 2 TIMED_OUT, 3 DELAY_VALID
0x00C   IRQ_STATUS    W1C     0           0 LOCK, 1 UNLOCK, 2 STOP, 3 TIMEOUT
0x010   IRQ_ENABLE    RW      0           Same bits, o_irq is the OR of enabled status bits
0x014   KP            RW      0x00180D44  Proportional gain, 24 fraction bits
0x018   KI            RW      0x000A4ED4  Integral gain, 24 fraction bits
0x01C   SLEW_MAX      RW      0x10000000  30:0 slew clamp, 2^-32 ns per cycle
0x020   ADDEND_RANGE  RW      0x02000000  30:0 ADJ clamp, 2^-32 ns per cycle
0x024   LOCK_BOUND    RW      50          Lock bound, ns
0x028   LOCK_COUNT    RW      8           15:0 updates within the bound for LOCKED
0x02C   OFFSET_LIMIT  RW      1000000     Offset that stops the loop, ns
0x030   SYNC_TIMEOUT  RW      1953125     Cycles without a paired Sync, 0 disables
0x034   ADJUST        RW      0           Signed ADJ, 2^-32 ns per cycle, a write loads it
0x040   OFFSET_LO     RO      0           Bits 31:0 of the last theta, 2^-16 ns
0x044   OFFSET_HI     RO      0           Bits 63:32 of the last theta
0x048   DELAY_LO      RO      0           Bits 31:0 of D, 2^-16 ns
0x04C   DELAY_HI      RO      0           Bits 63:32 of D
0x050   SLEW          RO      0           Signed slew last sent
0x054   SYNC_COUNT    RO      0           Paired Syncs, wrapping
======  ============  ======  ==========  ====================================================

DELAY_VALID is high in peer-to-peer mode, and in end-to-end mode from the first
completed exchange after enable. OFFSET and DELAY hold theta and D saturated to
64 bits. OFFSET is the theta of the last paired Sync, including one that did not
update the loop. In peer-to-peer mode DELAY holds the LINK_DELAY used by that
Sync. The interrupt bits are set as follows: LOCK when LOCKED rises, UNLOCK
when LOCKED falls for any reason but CTRL.EN low, STOP when STOPPED rises, and
TIMEOUT when TIMED_OUT rises.

An access is answered in the cycle after ``i_reg_req.valid``. A core reset
returns every register to its reset value and clears all loop state, and an
access in the first cycle after reset is answered as usual.

11.9 Reference model
--------------------

The loop is checked against a double-precision model that takes the same
records, stamps and phases, follows sections 11.2 to 11.6 and computes raw, D,
p and i without rounding (the shifts become exact divisions by powers of two).
It is given the cycle of every record, of every ``i_dreq_sent`` and of every
``tod_set`` pulse, for the guard window and the time-out. Every update on
``o_servo`` must come in the model's order, a hold update with a slew of zero,
and at every loop update the design must match it within these bounds:

- theta within 2^-8 ns;
- SLEW within 1 + KP / 2^16 units of 2^-32 ns per cycle;
- ADJ within (n + 1) × (1 + KI / 2^16) units of 2^-32 ns per cycle, where n
  counts the loop updates since CTRL.EN rose or ADJUST was last written.

In peer-to-peer mode theta matches exactly.

12 Stream filters and meters
============================

12.1 Design
-----------

``zt_psf`` applies per-stream filtering and policing (IEEE 802.1Q, sections
8.6.5.1 stream filters, 8.6.5.2 stream gates and 8.6.5.3 flow meters) to every
frame that the forwarding table gives a stream handle. It holds 256 stream
filters indexed by the stream handle, 32 stream gates that share one schedule of
64 entries, and 256 flow meters. It is placed on the decision path between
``zt_fdb`` and ``zt_qm`` and changes only the ``drop`` and ``tc`` fields of a
decision. A frame without a stream handle, or whose decision already carries a
drop cause, passes unchanged.

The decision passes through ``zt_psf`` without a register in its path, so the
unit adds no cycle to any frame's latency. Only its outcome is registered, to
hold it while ``zt_qm`` is busy. Each ingress lane has four slots, each with a
filter and a copy of its meter. When the lookup answer of a lane carries a
stream handle that none of the lane's slots holds, the unpinned slot looked up
least recently (section 4.9) reads that filter in the cycle of the answer and
fetches the filter's meter in the next cycle or the one after, so that at the
decision the outcome is formed from flops alone. A slot loaded for a frame
that ends as a runt is given up at its last beat, and an answer for a runt
that has already ended loads nothing. The decision uses the slot of its lane
that holds its stream handle. A lookup that returns a stream handle that a
slot of the lane already holds keeps that slot and fetches only the meter copy
again, which replaces the copy when it returns. A meter copy is kept up to
date every cycle by the rule of section 12.5 and by the charges written to its
meter.

A software write of a filter is committed to the RAM and to every slot that
holds the filter in one cycle. A write with METER_EN set first fetches a copy
of its meter, which the commit gives to those slots, so no slot is reloaded.
A meter write is copied into every slot that holds the meter in the cycle of
the RAM write. A decision whose lane has no slot ready with its stream handle
is held until the slot is ready, at most 6 cycles after the lookup answer
that loaded it, and section 4.9 gives the cases in which that can happen.

12.2 Ports
----------

The ports of ``zt_psf`` are listed in the following table.

==============  =====  =================  ===============================================
Signal          Dir    Type               Description
==============  =====  =================  ===============================================
i_clk           in     logic              Core clock
i_rst_n         in     logic              Core reset, synchronous, active low
i_timebus       in     timebus_t          ToD for the gate schedule, tod_set
i_port_cfg      in     port_cfg_t [9]     Port configuration (not used by this unit)
i_lkp_req       in     lkp_req_t [9]      Lookup requests of the nine lanes, valid only
i_lkp_rsp       in     lkp_rsp_t [9]      Lookup responses of the nine lanes
i_rx_beat       in     rx_beat_t [9]      Ingress beats as the buffer writers see them
i_dec           in     dec_t              Decision from the arbiter of ``zt_fdb``
o_dec_ready     out    logic              Decision taken
o_dec           out    dec_t              Decision to ``zt_qm``
i_dec_ready     in     logic              Decision taken by ``zt_qm``
o_sdu_err       out    logic [9]          End of a frame that exceeded its maximum SDU
i_reg_req       in     reg_req_t          Register access of the PSF window
o_reg_rsp       out    reg_rsp_t          Register response
o_irq           out    logic              Interrupt, level
o_evt           out    port_evt_t [9]     drop_sgate, drop_meter, drop_sdu per ingress port
==============  =====  =================  ===============================================

A decision is offered to ``zt_qm`` (``o_dec.valid`` high) from the first cycle
in which ``i_dec.valid`` is high and the decision does not wait, whatever
``i_dec_ready`` is. It is taken in the cycle in which ``o_dec.valid`` and
``i_dec_ready`` are both high, and ``o_dec_ready`` is high in exactly that
cycle, so the arbiter holds ``i_dec`` until the take. Once offered,
``o_dec.valid`` stays high and ``o_dec`` stays unchanged until the take. A
decision waits, with ``o_dec.valid`` low, while the slot of its stream is
loading, before INIT_DONE, or while the counter queue is full. A decision
whose stream handle is loaded in a slot of its lane waits only for the counter
queue, which does not fill while ``zt_qm`` takes decisions at most one every
three cycles (section 4.9).

The cycle of the first offer is the decision cycle. The checks of this section
use the state at the start of that cycle, as the following table gives, and
the counters, events, BLOCKED and MARK_RED bits and the meter charge of the
decision follow from it. The take changes none of them, so a gate change, a
charge or a meter write between the offer and the take does not alter the
outcome.

====================================  ============================================
Input of the outcome                  Value used
====================================  ============================================
Gate state                            SG_OPER_STATES of the decision cycle
Meter color                           C(t) and E(t) of section 12.5, with t the
                                      decision cycle, and MARK_RED
Length for the maximum SDU check      Whole length when the last beat came before
                                      the decision cycle, otherwise the bytes
                                      received before it
BLOCKED and SG_IPV                    Values of the decision cycle
====================================  ============================================

``o_dec`` is ``i_dec`` with ``drop`` and ``tc`` possibly changed. The unit
relies on the lookup answers of ``i_lkp_rsp``, at most one a cycle, and on each
decision with a stream handle following a lookup answer of its lane with that
handle, as the parser guarantees. A request on ``i_lkp_req`` is taken as asked
by the frame of the lane's beat two cycles before it, which is the parser's
timing, and the next answer of the lane belongs to that frame. A decision with a
handle its lane was never answered waits for a load of its own.

``o_sdu_err[p]`` is high in the cycle of the last beat of a frame on lane p that
passed its decision and whose length, FCS included, exceeds the maximum SDU of
its filter. The buffer then ends the frame with an error, so it is dropped if no
egress has started it and sent with a bad FCS otherwise.

12.3 Filter checks
------------------

Each filter holds the fields in the following table.

=================  =====  ==================================================================
Field              Bits   Meaning
=================  =====  ==================================================================
ENABLE             1      Filter in use
PRIO_ANY           1      Match any class (wildcard)
PRIO               3      Class to match when PRIO_ANY is clear
GATE               5      Stream gate, 0 to 31
MAX_SDU            11     Maximum frame length with FCS, 0 for no check
METER_EN           1      Apply the flow meter METER
METER              8      Flow meter, 0 to 255
BLOCK_OVERSIZE     1      Block the stream after an oversize frame
=================  =====  ==================================================================

A frame matches its filter when the filter is enabled and PRIO_ANY is set or
PRIO equals the class of the decision (``dec.tc``). A frame that does not match
passes unchanged and is not counted. A matching frame is checked in the order of
the following table, and the first check that fails sets its drop cause. The
length in the table is the frame's whole length when its last beat came before
the decision cycle, and otherwise the count of its bytes received before the
decision cycle.

=====  ===================================================  ======================  ===========
Step   Check                                                Failing outcome         Event
=====  ===================================================  ======================  ===========
1      The stream is not blocked                            DROP_SDU                drop_sdu
2      MAX_SDU is 0 or the length is at most MAX_SDU        DROP_SDU, may block     drop_sdu
3      Gate GATE is open                                    DROP_SGATE              drop_sgate
4      With METER_EN, the meter color is not red, and not   DROP_METER              drop_meter
       yellow with DROP_YELLOW set
=====  ===================================================  ======================  ===========

A frame that passes every check leaves with its class replaced by the gate's IPV
when the gate's IPV is enabled. Events are counted on the ingress port
(``dec.in_port``) in the cycle after the decision.

Each lane keeps, oldest first, the lengths of up to three frames of 64 bytes or
more that have ended and still wait for their decisions (section 4.9). A frame
shorter than 64 bytes has no decision and is not kept. The decisions of a lane
come in frame order, so a decision is for the oldest of these frames, or for the
frame being received when none waits. Each frame is checked and charged with its
own length.

A frame that passes its decision before its end is counted as it arrives. When
its length exceeds MAX_SDU (not 0) at its last beat, ``o_sdu_err`` is raised and
drop_sdu is counted on its ingress port in the cycle after the last beat. In
both oversize cases, when BLOCK_OVERSIZE is set, the filter's BLOCKED bit is set
and IRQ_STATUS.BLOCKED with it. A blocked stream stays blocked until software
clears its BLOCKED bit.

12.4 Stream gates
-----------------

Each of the 32 gates is open or closed. While SG_CTRL.ENABLE is clear, or until
the first list change has taken effect, every gate follows SG_ADMIN_STATES.
Otherwise the gates follow the oper list, whose entries each hold the state of
every gate (bit g for gate g, 1 open) and an interval in ns.

The oper list starts each cycle at its cycle start with entry 0. Each entry lasts
its interval, and the list is cut at the end of the cycle time. When the
intervals add up to less than the cycle time, the last entry lasts until the
cycle ends. A gate state changes in the cycle after the first cycle whose ToD is at
or after the scheduled time. Intervals and the cycle time must be less than 10^9 ns. Each
entry is shown for at least 48 ns, because the next entry is read only once an entry is in
force. An entry shorter than 48 ns is therefore stretched to 48 ns, also when it is the
first entry after a swap, and the entries after it start late until one of them reaches
its scheduled end.

Software writes the admin list, length, cycle time and base time and then sets
SG_CTRL.CHANGE with ENABLE set. The change takes effect at the swap time, the
first cycle start of the admin list (base time plus a whole number of cycle
times) that is at or after both the base time and the request time plus a
horizon of 16,400 ns. The request time is the ToD two cycles after the cycle in
which the write of SG_CTRL is taken. A base time in the past is therefore
allowed. A cycle time below 1,000 ns is taken as 1,000 ns, and a length of 0 as
1. The change is pending from the cycle after the write of SG_CTRL is taken
until the swap, and SG_CTRL.CHANGE reads 1 for that time. While it is pending, a
write of the admin list (TBL_CMD table 2 with WRITE) or of SG_ADMIN_STATES,
SG_ADMIN_LEN, SG_ADMIN_CYCLE, SG_ADMIN_BASE_NS, SG_ADMIN_SEC_LO or
SG_ADMIN_SEC_HI completes with ``err`` set and has no effect, as for the port
gate control lists (section 8.11). Reads are answered as usual. Setting CHANGE
while a change is pending restarts the calculation with the admin values, which
cannot have changed. Clearing ENABLE stops the list at once and drops a pending
change.

At the swap the admin length, cycle time and base time become the oper values,
the admin list becomes the oper list, CHANGE clears and IRQ_STATUS.SWAP is set.
The admin registers and the admin list keep what software wrote, so a later
change needs only the entries that differ. The two lists share a RAM of two
banks, and each entry has a bank bit. An admin write goes to the bank that the
oper entry does not use, and at the swap every admin entry written since the
previous swap becomes the oper entry by its bank bit alone, in one cycle and
without a copy. The list reads return the following:

- A read of table 2 returns the admin entry as last written (0 after reset),
  before, during and after a swap.
- A read of table 3 returns the entry of the list in force in the cycle in
  which the command reads the RAM. A read that overlaps the swap may return
  either list, and a read issued after IRQ_STATUS.SWAP is set returns the new
  list.

The swap time is computed in at most 100 cycles after the request. The
calculation takes the remainder of (ToD + horizon − base) by the cycle time with
a shift and subtract loop, without a divide operator.

When the ToD is set by software (``timebus.tod_set``), the gates hold the states
they had, and the list is restarted by the same calculation at the first oper
cycle start at or after the horizon plus the ToD two cycles after ``tod_set``.
When a change is pending, its swap time is recomputed instead, and the gates
hold until it swaps.

Each gate has an internal priority value, IPV, in register SG_IPV. When its
enable bit is set, a frame that passes the gate leaves with that class.

12.5 Flow meters
----------------

Each meter is a pair of token buckets per the MEF 10.3 bandwidth profile, as used
by IEEE 802.1Q section 8.6.5.3. Its parameters are given in the following table.

=============  =====  =====================================================================
Field          Bits   Meaning
=============  =====  =====================================================================
CIR            16     Committed rate, units of 2^-12 bytes per cycle (about 122 kb/s)
EIR            16     Excess rate, same units
CBS            20     Committed burst size, bytes
EBS            20     Excess burst size, bytes
CF             1      Coupling flag, committed overflow goes to the excess bucket
DROP_YELLOW    1      Drop yellow frames
MARK_RED_EN    1      Mark all frames red after the first red frame
=============  =====  =====================================================================

Frames carry no color into the switch, so every frame is metered as green
(color-blind). The buckets C and E are held in units of 2^-12 bytes and may go
negative. Let CBS' = 4096 CBS and EBS' = 4096 EBS. From each cycle t to the next,
with L_C and L_E the charges written to the buckets in cycle t (4096 times the
frame length, or 0):

- s = C − L_C + CIR
- C(t+1) = min(CBS', s)
- o = max(0, s − CBS') when CF is set, else 0
- E(t+1) = min(EBS', E − L_E + EIR + o)

A decision whose decision cycle (section 12.2) is t colors the frame green when
C(t) ≥ 4096 (one byte), else yellow when E(t) ≥ 4096, else red. When the meter's MARK_RED bit is set every
frame is red. A red frame with MARK_RED_EN set sets MARK_RED. The decision takes
no tokens, because the length of a frame being received is not yet known.

A frame that passes its decision green is charged its length in bytes, FCS
included, to C, and one that passes yellow to E. Red and dropped frames are not
charged. The charge is known at T, the later of the cycle of the frame's last
beat and its decision cycle, whenever admission takes the decision. It is written in cycle T + 4 when no other
meter operation competes, and never later than T + 40. A decision in the cycle
of the write does not see the charge, and a decision in the cycle after does.
Writing a meter sets C to CBS' and E to EBS', seen by decisions from the cycle
after the write completes.

The buckets are kept in a RAM with the cycle of their last update, a 48-bit
count. They are brought up to date by multiplying the elapsed cycles by the
rates, which gives exactly the result of the per-cycle rule. The elapsed count
is clipped at 2^35 − 1 cycles (550 s). The clip changes no result, because a
rate of 1 fills the largest bucket in fewer cycles from the lowest value that
its 34 bits can hold (−2^33), and a bucket that receives no tokens (C with CIR
0, E with EIR 0 and no coupled overflow) keeps its value under the rule as well.

The 48-bit count wraps every 2^48 cycles (52 days), so each meter also counts
the carries into bit 46 since its last write, up to three. A meter that has
seen three has been idle for more than 2^47 cycles and is refilled with the
clipped count, which leaves every bucket that receives tokens full. A meter idle
for any time therefore gets the result of the per-cycle rule.

12.6 Counters
-------------

Each filter has the six counters of IEEE 802.1Q section 8.6.5.1.1, 32 bits each
and wrapping, listed in the following table.

=====  =================  ===============================================================
Word   Name               Counts
=====  =================  ===============================================================
0      MATCHING           Frames that matched the filter
1      PASSING            Matching frames that found the gate open
2      NOT_PASSING        Matching frames dropped at a closed gate
3      PASSING_SDU        Matching frames that passed a maximum SDU check (MAX_SDU not 0)
4      NOT_PASSING_SDU    Frames dropped at step 1 or 2, or ended by o_sdu_err
5      RED                Frames colored red
=====  =================  ===============================================================

The maximum SDU check is a filter specification of the stream filter, applied
before the gate and the meter (IEEE 802.1Q, section 8.6.5.1). PASSING_SDU
therefore counts a frame that passes step 2 and is then dropped at the gate or
the meter, at its decision, and a frame that passes every step when its length
is known, at its end or at its decision if it has already ended. A filter with
MAX_SDU 0 has no maximum SDU check, so its frames are never counted in
PASSING_SDU, and neither are frames of a blocked stream.

Counter events wait in short queues and are added within a few cycles. A read
through TBL_CMD returns the counts written before it and, with CLEAR, sets the
six counters to 0 in the same operation, so every event is counted in exactly
one read. An event still queued at the read is counted after it.

12.7 Registers
--------------

The registers of the PSF window are listed in the following table. Offsets are
relative to the window base. An access to an unlisted offset completes with
``err`` set and has no effect, and so does a write of a read-only register
(STATUS, SG_OPER_STATES, SG_OPER_LEN and SG_OPER_CYCLE), as in the gate control
window (section 8.8).

======  ================  ======  ==========  ================================================
Offset  Name              Access  Reset       Fields
======  ================  ======  ==========  ================================================
0x000   STATUS            RO      0           0 INIT_DONE, 1 SG_PENDING, 2 SG_RUNNING
0x004   IRQ_STATUS        W1C     0           0 BLOCKED, 1 SWAP
0x008   IRQ_ENABLE        RW      0           Same bits. o_irq is the OR of enabled bits
0x010   TBL_CMD           RW      0           7:0 INDEX, 10:8 TABLE, 12 WRITE, 13 CLEAR
0x020   TBL_DATA0         RW      0           Table data word 0
...     ...
0x034   TBL_DATA5         RW      0           Table data word 5
0x040   BLOCKED[k]        W1C     0           Bit i is BLOCKED of filter 32k + i, k = 0 to 7
0x060   MARK_RED[k]       W1C     0           Bit i is MARK_RED of meter 32k + i, k = 0 to 7
0x080   SG_IPV[k]         RW      0           Gate 8k + j in bits 4j+3:4j, bit 3 EN,
                                              2:0 class, k = 0 to 3
0x100   SG_CTRL           RW      0           0 ENABLE, 1 CHANGE (write 1 to request, reads
                                              1 while pending)
0x104   SG_ADMIN_STATES   RW      0xFFFFFFFF  Gate states while not running
0x108   SG_ADMIN_LEN      RW      1           6:0 admin list entries, 1 to 64
0x10C   SG_ADMIN_CYCLE    RW      1000000     29:0 admin cycle time, ns
0x110   SG_ADMIN_BASE_NS  RW      0           29:0 admin base time nanoseconds
0x114   SG_ADMIN_SEC_LO   RW      0           Admin base time seconds 31:0
0x118   SG_ADMIN_SEC_HI   RW      0           15:0 admin base time seconds 47:32
0x120   SG_OPER_STATES    RO      0xFFFFFFFF  Current gate states
0x124   SG_OPER_LEN       RO      0           6:0 oper list entries
0x128   SG_OPER_CYCLE     RO      0           29:0 oper cycle time, ns
======  ================  ======  ==========  ================================================

A write of TBL_CMD starts a table command, and the access completes when the
command is done, within 32 cycles. The tables are given in the following table.
INDEX bits above the table size are ignored.

=====  ================  ====================================================================
TABLE  Name              Data words
=====  ================  ====================================================================
0      Filter            DATA0: 0 ENABLE, 1 PRIO_ANY, 4:2 PRIO, 9:5 GATE, 10 METER_EN,
                         18:11 METER, 19 BLOCK_OVERSIZE. DATA1: 10:0 MAX_SDU
1      Meter             DATA0: 15:0 CIR, 31:16 EIR. DATA1: 19:0 CBS. DATA2: 19:0 EBS.
                         DATA3: 0 CF, 1 DROP_YELLOW, 2 MARK_RED_EN. A read also returns
                         DATA4 and DATA5, the whole bytes of C and E (signed), as of the read
2      Admin gate list   DATA0: gate states. DATA1: 29:0 interval, ns. INDEX 5:0
3      Oper gate list    As table 2, read only
4      Counters          DATA0 to DATA5, the counters of filter INDEX (section 12.6).
                         CLEAR sets them to 0 after the read. WRITE has no effect
=====  ================  ====================================================================

A command with WRITE set writes DATA0 to DATA5 into the entry, and a read returns
it in DATA0 to DATA5. After a meter write, DATA4 and DATA5 hold the reset buckets
(CBS and EBS). A write to table 3 or 4, a table value above 4, a TBL_CMD write
with a strobe other than 0xF and any command before INIT_DONE complete with
``err`` set and have no effect.

After reset the unit clears its filter, meter, counter and list RAMs, one entry
per cycle, and sets STATUS.INIT_DONE within 260 cycles after reset ends. Until then a
decision with a stream handle is held. Direct registers answer from the first
cycle after reset.

12.8 RAMs
---------

Every RAM of the unit is single-port. The following table gives each RAM's
worst-case load in accesses per cycle, with 64-byte frames and a stream handle
on all nine lanes (one frame per lane every 42 cycles).

==============  =========  ====================================================  =====
RAM             Size       Accesses per frame                                    Load
==============  =========  ====================================================  =====
Filters         256 × 31   One read at the lookup of a stream new to its lane    0.21
Meters          256 × 191  One read at the lookup, one read and one write at     0.64
                           the charge
Counters, A     256 × 128  One read and one write at the decision                0.43
Counters, B     256 × 64   One read and one write at the end                     0.43
Gate lists      128 × 62   One read per list entry, not per frame                0.33
==============  =========  ====================================================  =====

Software commands take the spare cycles. A charge, a software command or a
counter operation on an entry that is being written waits for the write, so no
update is lost, while a meter fetch takes the row of a charge being written in
place of the RAM's. The filter RAM serves the slot load of a lookup answer
ahead of software commands and of other slot reads. The meter RAM serves, in
order: the fetches of meter copies not yet loaded in the order of their slot
loads, a lane with one free place left in its charge queue, the staged copy of
a filter write with METER_EN, charges round robin over the lanes, software
commands, and the refresh of a loaded copy. No charge is issued while a fetch
of a copy not yet loaded waits, and no write is issued in the cycle of a lookup
answer that loads a slot or in the cycle after another write. The counter RAMs
serve their event queues ahead of a counter read while two events or more wait.

12.9 Concurrent requests
------------------------

The outcome where requests meet is given in the following table.

================================================  ==================================================
Requests                                          Outcome
================================================  ==================================================
Software writes a filter while a frame of its     A decision during the command uses the old or the
stream is between lookup and decision             new filter, and from the cycle after the access
                                                  completes the new one. Slots that hold the stream
                                                  take the new filter, and with METER_EN a copy of
                                                  its meter fetched before, in the cycle of the RAM
                                                  write. No decision is held for it. The maximum SDU
                                                  checked at the frame's end is the one its decision
                                                  used
Software writes a meter while frames are          The write resets both buckets, in the RAM and in
metered                                           every slot copy of the meter, in one cycle.
                                                  Charges written before it are lost, later ones
                                                  apply
A charge written in the cycle of another          The decision does not see the charge. It sees it
frame's decision on the same meter                from the next cycle
Several charges of one meter, or of several       Every charge is written exactly once, within
lanes, in one cycle                               T + 40. The order among lanes is free
A gate list swap or entry change in the cycle     The decision uses SG_OPER_STATES of its own
of a decision                                     cycle. A change scheduled for time X is seen
                                                  from the cycle after the first cycle whose ToD
                                                  is at or after X
The last beat of a frame in the cycle of the      The decision is for the earlier frame. The ending
decision of an earlier frame of its lane          frame keeps its own length and waits behind any
                                                  other ended frame for its decision, unless it is
                                                  shorter than 64 bytes and takes none
Software clears BLOCKED in the cycle in which     The block wins, and the bit stays set
an oversize frame sets it
Software clears MARK_RED in the cycle in which    The mark wins, and the bit stays set
a red frame sets it
A counter read and events of that filter          Events written before the read are in it, later
                                                  ones after it. None is lost or counted twice
CHANGE written while a change is pending          The calculation restarts with the current admin
                                                  values
timebus.tod_set while a swap is being computed    The calculation restarts from the new ToD
================================================  ==================================================

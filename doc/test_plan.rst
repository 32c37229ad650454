.. =============================================================================
.. test_plan.rst : tests of the switch and what each one covers
.. =============================================================================

#########
Test plan
#########

1 Testbench
===========

The top-level testbench (``dv/tb``) drives the eight GMII ports through PHY
models with set latencies and receive clocks that drift within ±100 ppm, the host
streams through AXI4-Stream drivers and the registers through an APB4 driver. A
C reference model (``dv/model``) receives every ingress frame with its exact time
over DPI and predicts the egress ports and bytes, with CRCs from zlib. The PTP
tests add an ideal grandmaster and an ideal slave, predict every edited byte, and
write egress PTP frames to pcap files that tshark decodes to check
correctionField, the FCS and the UDP checksum. Stimulus frames are built with
scapy (``dv/tests``). Every test checks itself, has a cycle watchdog, and runs
with assertions on under the simulator and under Verilator.

2 Top-level tests
=================

The top-level tests are listed in the following table with their simulated
length.

===============  ===========  ======================================================
Test             Cycles       Covers
===============  ===========  ======================================================
fwd_basic        43 k         Unicast, multicast, broadcast, flooding, learning,
                              aging, a full set
fwd_order        70 k         Random traffic on all ports and classes, no loss,
                              duplication or reordering within a class
line_rate_64     20 k         Lock-step line rate with 64-byte frames on all ports
                              and the host, broadcast then every port (R1, R7)
line_rate_65     21 k         The same with 65-byte frames (R1, R7)
latency_ct       19 k         Cut-through latency to an idle port beside lock-step
                              best-effort traffic (R1)
errors           9 k          Bad FCS, runt, jabber and PHY error frames, before and
                              after egress starts
reserved_class   118 k        A reserved class under full best-effort overload,
                              with an IPv6 Sync with a VLAN tag (R5)
reset_rx         14 k         A receive reset alone in mid-traffic, and an access of
                              every port in the first cycle after it
reset_core       17 k         A core reset alone in mid-traffic, likewise
random_init      5 k          Traffic from a random initial state
host_pause       4 k          A host frame paused for 100 cycles (P3)
mcast_reserve    91 k         A multicast frame to a reserved and a congested queue
                              (P2)
id_reuse         102 k        Long cut-through frames with a nearly full buffer (P1)
tc_accuracy      494 k        Correction error over 20,000 event messages at ±100 ppm,
                              residences to 1 ms, L2, VLAN, IPv4, IPv6, E2E and P2P
tc_lock_phase    127 k        Correction error with locked clocks (R9)
tc_freq_step     130 k        Addend and RR_EPS changes while a Sync is resident (P5)
tc_bad_fcs       12 k         A bad-FCS Sync cut through, corrected with a bad FCS
tc_tod_step      33 k         A ToD step and a slew while a Sync is resident
tc_b2b_l2        20 k         Back-to-back untagged L2 one-step Syncs (R8)
tc_modes         53 k         Two-step, one-step, P2P discards, uncorrected counts
pps_capture      14 k         PPS edges and both capture inputs
tc_rollover      3.9 M        A seconds rollover during residence (release run)
===============  ===========  ======================================================

3 Unit tests
============

The buffer, the MAC, the parser, the forwarding table, the egress editor, the
register block and the gate engines have unit testbenches in ``dv/unit``, with
expected values from their own models.

The gate engine testbench (``make unit-gcl``) drives the ToD, the queue heads
and a model of the egress lane and MAC that takes each grant within the
guard-band allowance. Its model predicts every class's gate state from the lists
and the ToD, the change time of each list change, and the grant that strict
priority and the guard band allow. Every cycle it checks the gate states
exactly, the granted class, and that every beat of a frame falls inside its
class's window. Its tests are listed in the following table.

===============  ==============================================================
Test             Case
===============  ==============================================================
open             No list, strict priority over eight saturated classes
basic            Random list of long entries, edges and guard band exact
short            Eight entries of 5 us keep class 0 open, 1,522-byte frames at
                 line rate without a hold (R6)
tiny             Entries of 64 to 900 ns, checks that the guard band is
                 conservative and no window is overrun
past             Base time one second in the past, odd cycle time
late             Base time nearer than the change bound (P6)
ext              Cycle-time extension, one change stretched and one cut
tod              ToD set back by 1 s, to 0 and to a present-day time (P4)
tod_pending      ToD set while a change is pending
requests         Second change and admin writes while pending, bad offsets,
                 the swap interrupt
cbs              Shaped share of 0.25 at saturation, credit held while closed
local            Local frames and queue frames of the PTP class together
reset            Core reset in mid-traffic and a read in the first cycle after
===============  ==============================================================

4 Pending tests
===============

The following tests wait for units that are not built yet.

============================  ==============================================
Test                          Case
============================  ==============================================
ts_flood_dresp                Flooded two-step Delay_Resp with several slaves
                              and busy egress ports, table occupancy (R2)
ts_mode_switch                Mode switch between a Sync and its Follow_Up,
                              in both directions (R3)
ts_cut_key                    Cut-through Follow_Up and Delay_Resp over IPv4
                              and IPv6 into idle ports (R4)
gcl_short_entries             An always-open list of short entries passes
                              1,522-byte frames at line rate (R6)
gcl_tod_set                   A ToD set while gate lists run (P4)
gcl_late_change               A list change requested shortly before its
                              base time (P6)
latency_gated                 The latency target in a protected window at full
                              best-effort load
============================  ==============================================

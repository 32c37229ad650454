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

2.1 Time-triggered egress and stream filters
--------------------------------------------

The tests of the gate engines, the shapers, the stream filters and the counters
are listed in the following table. A window monitor checks every frame sent on
a MAC port against the model's open windows of its class: the frame, from its
first preamble byte for 8 (L + 8) ns, must lie in one window, with one core
cycle allowed at its start for the ToD reference. The cycle counts are those
that the SUMMARY lines reported on the design before the gate engines and
stream filters were added, from the build of make dv-build and, for
gcl_swap_mid_frame, gcl_late_change, cbs_share and apb_tables, from make
sim-run-<test>. Most of these tests fail on that design, and their counts will
change with the units.

==================  ===========  ======================================================
Test                Cycles       Covers
==================  ===========  ======================================================
ptp_trap            6 k          Announce, Signaling and Management over L2, VLAN,
                                 IPv4 and IPv6, each with the forward, copy, trap and
                                 drop actions, host IN_PORT, REASON and ToD stamp
vid0                23 k         Priority-tagged frames looked up and learned under
                                 the PVID of their port
sp_order            22 k         Strict priority among eight classes queued behind a
                                 long frame
latency_gated       180 k        The latency target for a scheduled class in its
                                 window at 600% best-effort load, 64 to 1,518 bytes
gcl_edges           130 k        Random lists on every port and random traffic, every
                                 frame inside its window, gate edges to first byte
                                 within one cycle
gcl_swap_mid_frame  181 k        List swaps whose change time falls inside long
                                 frames, class 7 opening alone at the swap
gcl_base_past       64 k         Base times of zero, an hour ago, a few cycles ago and
                                 nearer than the bound
gcl_cte             136 k        A change 10 us after an old cycle start, stretched
                                 with an extension of 15 us and cut with 5 us
gcl_short_entries   51 k         Eight 5 us entries keep class 0 open, 1,522-byte
                                 frames back to back (R6)
gcl_tod_set         169 k        A pending change across a set from zero to the
                                 present day, a step back by 1 s and a set before the
                                 base time, BUSY length (P4)
gcl_late_change     182 k        Changes requested 1 to 24 us before their base time
                                 under saturation (P6)
cbs_share           295 k        Shares of two shaped classes at saturation, and the
                                 credit held while the gate is closed
qmaxsdu_trunc       11 k         Truncation at queueMaxSDU with an inverted FCS,
                                 TX_TRUNC and TX_BAD_FCS
psf_filter          13 k         Gate closed, priority mismatch, red, oversize with a
                                 block and its clear, per-filter counters
psf_oversize        25 k         Oversize at the end before and after egress starts,
                                 and at the decision of an IPv6 Sync with a VLAN tag
psf_meter           64 k         Four meters at their rates, with and without
                                 DROP_YELLOW
psf_ipv             9 k          The internal priority value of a stream gate
stats               18 k         Every port, byte, class and global counter after
                                 mixed traffic, reads without and with CLEAR_ON_READ,
                                 the filter counters' read with CLEAR
apb_tables          59 k         Every table in mid-traffic, reads in cycles 0 and 1
                                 of a core reset, o_pready low in reset, tables after
                                 each receive reset
==================  ===========  ======================================================

Every gate test also requires TX_OVERRUN to stay zero on every port, except
gcl_tod_set, where a frame granted before a time set may be sent under the new
time and counted. That test reports the counts. GB_HOLD is checked only where no
list runs, because the model does not predict when the guard band holds a head
frame.

3 Unit tests
============

The buffer, the MAC, the parser, the forwarding table, the egress editor and
the register block have unit testbenches in ``dv/unit``, with expected values
from their own models.

4 Pending tests
===============

The following tests wait for units that are not built yet. The tests of
section 2.1 are written and run, and fail until the gate engines and stream
filters are in the design.

============================  ==============================================
Test                          Case
============================  ==============================================
ts_flood_dresp                Flooded two-step Delay_Resp with several slaves
                              and busy egress ports, table occupancy (R2)
ts_mode_switch                Mode switch between a Sync and its Follow_Up,
                              in both directions (R3)
ts_cut_key                    Cut-through Follow_Up and Delay_Resp over IPv4
                              and IPv6 into idle ports (R4)
============================  ==============================================

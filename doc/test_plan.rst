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
register block and the stream filters have unit testbenches in ``dv/unit``,
with expected values from their own models.

The stream filter testbench (``make unit-psf``, seeds 1 and 2) drives the nine
lanes with beats, lookup responses and decisions, and checks every decision,
every ``o_sdu_err`` bit, the drop events and the six counters of each filter
against a model of section 12 of the interface specification. Its tests are
listed in the following table.

=========  ==================================================================
Test       Case
=========  ==================================================================
filters    Open and closed gate, priority match and mismatch, disabled filter,
           no stream handle, earlier drop cause, IPV, oversize before and after
           the decision, blocking and clearing BLOCKED, a clear in the cycle of
           a block, decisions after the frame's end, then random filters and
           traffic with backpressure
meters     Committed and excess buckets per lane at their rates, coupling,
           drop on yellow, mark all red and its clear, a one-byte bucket,
           minimum frames at line rate, and the long-run rate
line_rate  Nine lanes of 64-byte frames at line rate, no decision held
regs       Filter rewrites, gate state and counter reads during traffic,
           read-back, and the error response of bad offsets and commands
sched      Gate list swap with a base time in the past and in the future,
           gates compared every cycle, and a ToD set with a change pending
reset      Core reset during traffic, a register access in the first cycle
           after it, and traffic after INIT_DONE
=========  ==================================================================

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

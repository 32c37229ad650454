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

The buffer, the MAC, the parser, the forwarding table, the egress editor and
the register block have unit testbenches in ``dv/unit``, with expected values
from their own models.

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

5 Formal proofs
===============

The harnesses in ``dv/formal`` are checked by SymbiYosys, and the same files run
in the simulator with random stimulus. The following table gives each property
set, its engine and its result.

===========================  ==============  ================  ======  ===============
Property                     Engine          Bound             Result  Make target
===========================  ==============  ================  ======  ===============
Receive FIFO order and       abc bmc3        48 steps          PASS    make formal
restart (zt_cdc_fifo_fv)
Round-robin pick             smtbmc          unbounded         PASS    make formal
(zt_fdb_rr_fv)               k-induction     (induction
                                             depth 20)
Both harnesses, random       simulator       200,000 cycles,   PASS    make formal-sim
resets and clock phases                      seeds 1 to 3
===========================  ==============  ================  ======  ===============

The FIFO harness drives both sides from their own clocks, each free to tick
on any step as long as neither clock runs more than twice as fast as the
other. Every word carries the count of words written since the write side last
left its hold, and the read side must receive exactly that count, so a lost,
repeated, reordered or stale word fails. The harness also checks that a word
is never read while busy or written while full, and that each gray pointer
changes by at most one bit outside a hold. Resets follow the rules of the
Zanzibar-TSN interface, section 3.1, and apart from those either side can be
reset at any step.

One step is one tick of the global clock, and a clock edge needs two steps, so
48 steps hold at most 24 cycles of either clock. This reaches the power-up
reset, the first restart and a second reset of either side shortly after it.
The failures of earlier versions of the exchange lay at steps 39 to 44. A
longer run is not proven. An unbounded proof by abc pdr did not
finish within 5 minutes and is not part of the target. The synchronizers are
modelled as plain flop chains, so metastability is not covered by the proof.

The simulation draws every half period of both clocks between 4.5 and 8 ns,
resets each side about 1,000 times in a run, mostly within 8 cycles of the end
of its previous restart, and fails on any assertion, on an unknown handshake
flop after power-up, or if fewer than 50,000 words pass.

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
tests add an ideal grandmaster, an ideal slave and an ideal peer, predict every
edited byte, and write egress PTP frames to pcap files that tshark decodes to
check correctionField, the FCS and the UDP checksum. The two-step tests predict
every Follow_Up and Delay_Resp copy with a model of the table
(``dv/model/zt_model_ts.c``), which places each insert and removal within the
cycles that the specification allows for it and leaves an insert into a set
that may be full undecided until its Follow_Up or Delay_Resp shows the outcome.
The servo tests hold every loop update to a double-precision model of the loop
(``dv/model/zt_model_servo.c``), and a window monitor checks every frame sent on
a MAC port against the permitted windows that the gate model
(``dv/model/zt_model_gcl.c``) computes from the lists and the ToD.
Stimulus frames are built with scapy (``dv/tests``). Every test checks itself
and has a cycle watchdog. The models and tests were written from the interface
specification without the RTL.

2 Top-level tests
=================

The top-level tests are listed in the following table with their simulated
length, as reported by the simulator runs of ``make test``.

====================  ========  ============================================================
Test                  Cycles    Covers
====================  ========  ============================================================
fwd_basic             46 k      Unicast, multicast, broadcast, flooding, learning, aging, a
                                full set
fwd_order             69 k      Random traffic on all ports and classes, no loss,
                                duplication or reordering within a class
line_rate_64          20 k      Lock-step line rate with 64-byte frames on all ports and the
                                host, broadcast then every port (R1, R7)
line_rate_65          21 k      The same with 65-byte frames (R1, R7)
latency_ct            19 k      Cut-through latency to an idle port beside lock-step best-
                                effort traffic, with the latency of each stage (R1)
errors                9 k       Bad FCS, runt, jabber and PHY error frames, before and after
                                egress starts
reserved_class        116 k     A reserved class under full best-effort overload, with an
                                IPv6 Sync with a VLAN tag (R5)
reset_rx              15 k      A receive reset alone in mid-traffic, and an access of every
                                port in the first cycle after it
reset_core            17 k      A core reset alone in mid-traffic, likewise
random_init           5 k       Traffic from a random initial state
host_pause            4 k       A host frame paused for 100 cycles (P3)
mcast_reserve         91 k      A multicast frame to a reserved and a congested queue (P2)
id_reuse              102 k     Long cut-through frames with a nearly full buffer (P1)
tc_accuracy           497 k     One-step correction error over 20,000 event messages at ±100
                                ppm, residences to 1 ms, L2, VLAN, IPv4, IPv6, E2E and P2P
tc_lock_phase         128 k     Correction error with locked clocks (R9)
tc_freq_step          132 k     Addend and RR_EPS changes while a Sync is resident (P5)
tc_bad_fcs            13 k      A bad-FCS Sync cut through, corrected with a bad FCS
tc_tod_step           34 k      A ToD step and a slew while a Sync is resident
tc_b2b_l2             21 k      Back-to-back untagged L2 one-step Syncs (R8)
tc_modes              54 k      Two-step, one-step, P2P discards, uncorrected counts, two-
                                step drops on a miss
pps_capture           16 k      PPS edges and both capture inputs
ts_accuracy           764 k     20,000 two-step messages at +100 and -100 ppm, 17,812 Sync
                                and Follow_Up pairs and 2,188 Delay_Req and Delay_Resp,
                                residences to 1 ms, every copy corrected
ts_flood_dresp        47 k      Flooded Delay_Req and Delay_Resp with four slaves and busy
                                egress ports, table occupancy (R2)
ts_mode_switch        65 k      TC mode written between a Sync and its Follow_Up and between
                                a Delay_Req and its Delay_Resp, both ways, entries resident,
                                one-step mode with a two-step grandmaster (R3)
ts_cut_key            23 k      Cut-through Follow_Up and Delay_Resp over IPv4 and IPv6,
                                with and without VLAN, into idle ports (R4)
ts_mcast_miss         14 k      A flooded Follow_Up whose Sync was dropped on one port: that
                                copy dropped and counted, six corrected
ts_aging              40 k      Aging out, aging stopped, a full set, entries read through
                                TS_CMD
runt_after_dresp      534 k     336 two-step Delay_Resp on three grandmaster ports, each
                                followed after one idle beat and a preamble of two or
                                seven bytes by a runt of 8 to 63 bytes or a 64-byte frame
                                with a bad FCS, among unicast and flooded pairs, then
                                bursts of 82 frames of 1,518 bytes from two ports into
                                one, near the pool size (85 frames overflow it) (known
                                failure)
dresp_pool_full       88 k      Padded IPv6 Delay_Resp with a VLAN tag, looked up, to two
                                ports whose best-effort queues hold the shared pool at or
                                near zero free cells, PTP class with a reserve (R5)
pdly_resp             132 k     Responder in one-step and two-step against an ideal
                                initiator, turnaround, t2 and t3
pdly_init             355 k     Initiator against ideal responders at +100 and -100 ppm,
                                DELAY, MLD and NRR, lost, duplicated and mismatched
                                responses
rr_track              349 k     Rate ratio at +100 ppm, an addend change, a step to -100
                                ppm, RR_AUTO applied to residences
p2p_sync              104 k     P2P Sync correction with the measured link delay
servo_lock_short      396 k     Servo lock at 8,192 cycles per Sync, E2E with a Delay_Req
                                every fourth Sync and P2P, every update held to the double-
                                precision model
servo_phase_resident  66 k      Servo slew while Syncs are resident
servo_limits          514 k     Offset limit and rearm, Sync loss, ToD step while locked
ptp_trap              6 k       Announce, Signaling and Management over L2, VLAN, IPv4 and
                                IPv6 with the forward, copy, trap and drop actions, host
                                IN_PORT, REASON and ToD stamp
vid0                  4 k       Priority-tagged frames looked up and learned under the PVID
                                of their port
sp_order              22 k      Strict priority among eight classes queued behind a long
                                frame
latency_gated         230 k     The latency target for a scheduled class in its window at
                                full best-effort load to the same port, 64 to 1,518 bytes
gcl_edges             198 k     Random lists on every port and random traffic, every frame
                                inside its window, gate edges to first byte within one cycle
gcl_swap_mid_frame    271 k     List swaps whose change time falls inside long frames
gcl_base_past         124 k     Base times of zero, an hour ago, a few cycles ago and nearer
                                than the bound
gcl_cte               136 k     A change 10 us after an old cycle start, stretched with an
                                extension of 15 us and cut with 5 us
gcl_short_entries     51 k      Eight 5 us entries keep class 0 open, 1,522-byte frames back
                                to back (R6)
gcl_tod_set           287 k     A pending change across a set from zero to the present day,
                                a step back by 1 s and a set before the base time (P4)
gcl_late_change       222 k     Changes requested 1 to 24 us before their base time under
                                saturation (P6)
cbs_share             800 k     Shares of two shaped classes at saturation, and the credit
                                held while the gate is closed
qmaxsdu_trunc         8 k       Truncation at queueMaxSDU with an inverted FCS, TX_TRUNC and
                                TX_BAD_FCS
psf_filter            14 k      Gate closed, priority mismatch, red, oversize with a block
                                and its clear, per-filter counters
psf_oversize          26 k      Oversize at the end before and after egress starts, and at
                                the decision of an IPv6 Sync with a VLAN tag
psf_meter             67 k      Four meters at their rates, with and without DROP_YELLOW
psf_ipv               9 k       The internal priority value of a stream gate
stats                 18 k      Every port, byte, class and global counter after mixed
                                traffic, reads without and with CLEAR_ON_READ
apb_tables            80 k      Every table in mid-traffic, reads set up in cycles -1 and 0
                                of a core reset, o_pready low in reset, tables after each
                                receive reset
chain_short           798 k     Two switches between the ideal grandmaster and slave, E2E
                                one-step and P2P two-step, idle and loaded both ways, 4,096
                                cycles per Sync
====================  ========  ============================================================

``chain_short`` has its own testbench top (``dv/tb/tb_chain.sv``) with two
``zt_top`` instances. The release runs of ``make release-test`` are
``tc_rollover`` (a seconds rollover during residence, 3.9 million cycles),
``ts_accuracy_full`` (48,000 two-step messages), ``servo_lock`` (lock from
±100 ppm and ±10 us at 128 Syncs per second, four runs of about 20 million
cycles) and ``chain_full`` (the chain at 128 Syncs per second).

3 Unit tests
============

The MAC, the parser, the forwarding table, the buffer, the egress editor, the
two-step table, the register block, the peer-delay unit, the servo, the stream
filters and the gate engines have unit testbenches in ``dv/unit``, each with
expected values from its own model, run by ``make unit-<unit>``.

The buffer testbench (``make unit-qm``) works out the free count of the shared
pool and the outcome of every copy at each admission by the rule of the
interface specification, section 4.6, from the queue configuration, the queue
charges and the held cells, and compares both with the design. It also checks
in every cycle that the charges above the reserves stay within the shared pool.

The peer-delay testbench (``make unit-pdly``, about 1.1 million cycles) answers
the unit's Pdelay_Req frames from an ideal link peer with a set link delay and a
rate offset of ±100 ppm, in one-step and two-step form, and with lost, late,
duplicated and mismatched answers. The same peer sends Pdelay_Req messages to
the responder and computes the link delay from the answers. An ideal
grandmaster sends Syncs, with and without Follow_Up, across rate and addend
steps. The servo's Delay_Req, the register window and a reset in the middle of
an exchange are also covered. The rate ratio is checked with exact stamps over
windows of 12,000 cycles, which is far shorter than the 0.8 s the correction
budget needs, so its bound from stamp quantization is given by the calculation
in the interface specification and not by a run.

The servo testbench (``dv/unit/servo``) closes the loop through the time base
(``zt_tod``). An ideal grandmaster runs at a set frequency offset from the core
clock, sends one-step or two-step Syncs through a path of fixed delay with
random transparent-clock corrections, and answers Delay_Req. Receive stamps get
a uniform error within ±4 ns. Records of other ports and other domains, and
Delay_Resp to other requesters, are mixed in. Every update on ``o_servo`` is
compared with the double-precision model (``servo_model.c``) within the bounds
of the interface specification, section 11.9, and the true offset of the ToD
from the grandmaster is checked against ±50 ns from the 40th Sync interval on.

``make unit-servo`` runs the cases below with the Sync interval scaled to 1/8
(61,035 cycles, gains scaled to the same loop and SLEW_MAX widened to
0x7FFFFFFF). ``make unit-servo-release`` runs the four lock cases at 128 Syncs
per second with the reset gains and clamps, 23.4 million cycles each. The
cases are listed in the following table.

=================  ==========================================================
Case               Stimulus
=================  ==========================================================
regs               Reset values, reserved bits, unknown offsets, ADJUST while
                   disabled
lock_p2p.pos/neg   Peer to peer, +100 ppm and +10 us, -100 ppm and -10 us
                   (two-step)
lock_e2e.pos/neg   End to end, Delay_Req every 4 or 8 Syncs, ±100 ppm, ±10 us
lock_e2e.disturb   Lost Follow_Ups, repeated Syncs, Follow_Ups of another
                   source, Delay_Req every Sync, no delay filter
lock_e2e.wrap_*    ToD less RC crosses zero inside an exchange, in each
                   direction
lock_p2p.gains     Other gains (0.4 and 0.1 per interval) from 30 ppm and 2 us
limit.e2e          A ToD 5 s behind (far), then 1.5 s ahead, 0.99 to 4.5 s
                   behind and 2 ms ahead each stop the loop. Software sets the
                   ToD, clears the interrupt and rearms each time, and the loop
                   then locks
loss.p2p           Syncs stop after lock, time-out and unlock interrupts, slew
                   0, then Syncs return and the loop relocks
set.e2e            A ToD step of -800 ns while locked, placed so that a Sync
                   record falls in the guard window after it, then relock
clamps.p2p/neg     SLEW_MAX and ADDEND_RANGE below the acquisition values, in
                   both directions, an ADJUST write while the loop runs and
                   one while a loop update is computed
reset.e2e          Core reset in mid-traffic, a register read in the first
                   cycle after it, relock
=================  ==========================================================

Every lock case ends by reading OFFSET, DELAY, SLEW, ADJUST and SYNC_COUNT
against the model. The line coverage of ``make unit-servo`` (Verilator, merged
over the cases) reaches every line of the servo RTL. The one point not reached
is the saturation of the time-out counter, which takes 2^32 cycles.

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

4 Formal proofs
===============

The harnesses in ``dv/formal`` are checked by SymbiYosys, and the same files run
in the simulator with random stimulus. The following table gives each property
set, its engine and its result.

===========================  ==============  ================  ======  ===============
Property                     Engine          Bound             Result  Make target
===========================  ==============  ================  ======  ===============
Receive FIFO order and       abc bmc3        72 steps          PASS    make formal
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

The design's flops start free, as in a run of the netlist from unknown state.
Once both sides have left their power-up reset, and while neither is reset
again, each busy output must fall within 32 cycles of its own clock
(``a_wr_busy_falls``, ``a_rd_busy_falls``).

One step is one tick of the global clock, and a clock edge needs two steps, so
72 steps hold at most 36 cycles of either clock. Both sides are in reset
together at power-up, so each waits the extra round trip of the interface
specification, section 3.2, before it requests, and the first word is read at
step 54 at the earliest. The bound was therefore raised from 48 steps, where no
word is read at all, to 72, which reaches the power-up reset, the first restart
and the first words after it. A second reset after traffic is not reached, and
the busy bound of 32 cycles lies beyond the bound, so ``a_wr_busy_falls`` and
``a_rd_busy_falls`` are checked only by the simulation. Earlier versions of the
exchange, which forced req or ack while both sides were in reset without the
extra round trip, failed ``a_order`` between steps 35 and 49. A longer run is
not proven, and an unbounded proof by abc pdr did not finish within 5 minutes
and is not part of the target. The synchronizers are modelled as plain flop
chains, so metastability is not covered by the proof. The length of the extra
round trip assumes that neither clock runs more than twice as fast as the
other, as the harness does.

The simulation draws every half period of both clocks between 4.5 and 8 ns,
resets each side about 1,000 times in a run, mostly within 8 cycles of the end
of its previous restart, and fails on any assertion, on an unknown handshake
flop after power-up, or if fewer than 50,000 words pass.

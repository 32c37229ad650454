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
cycles that the specification allows for it. An insert is decided as stored
when its set surely has a free way, or when every entry that may be live, the
pending inserts and the entries removed within the last cycles included, meets
the load of the interface specification, section 9.3. Any other insert into a
set that may be full is left undecided until its Follow_Up or Delay_Resp shows
the outcome.
The servo tests hold every loop update to a double-precision model of the loop
(``dv/model/zt_model_servo.c``), and a window monitor checks every frame sent on
a MAC port against the permitted windows that the gate model
(``dv/model/zt_model_gcl.c``) computes from the lists and the ToD.
The stream gate model (``dv/model/zt_model_psf.c``) follows the gate lists
from their swap times and leaves undecided a frame whose decision window meets
a gate edge. The window starts at the frame's decision byte on the wire and
ends 48 cycles later, or later in a test that widens it (``psf_churn``). The
gate state, the meter colour and the length for the maximum SDU check are all
taken in the decision cycle (interface specification, section 12.2), so the
model brackets each of them with the same window, and a frame may have up to
two bytes a cycle of the window past its decision byte at the length check.
The window of 48 cycles is shorter than the 92 cycles that the interface
specification, section 4.9, allows a decision to wait behind other lanes, so a
test whose outcome depends on the decision time must keep its lanes from
meeting at the arbiter or widen the window. The tests have not been checked
one by one against that rule. A test that rewrites filters, meters or gate states under traffic
announces each write with the window of its access, and the model leaves
undecided only the frames whose decision windows meet that window. Host
frames with LOOKUP set pass the stream filters as the frames of a MAC port do,
and the model dates their decisions from the first beat, at two bytes a cycle.
Every random stream of the testbench is seeded from ``+SEED``: the main process
takes the seed itself, and every other process that draws values seeds its own
generator from the seed and a fixed name, in both simulators. Stimulus frames
are built with scapy (``dv/tests``). Every test checks itself
and has a cycle watchdog. The models and tests were written from the interface
specification without the RTL.

2 Top-level tests
=================

The top-level tests are listed in the following table with their simulated
length, as reported by the simulator runs of ``make sim-test``. ``make test``
runs the same tests under Verilator, the long ones at their CI span (section
2.1).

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
tc_phy_rr             7 k       RX_PHY_LAT of port 0 and TX_PHY_LAT of port 1 at 0xFFFF,
                                RR_EPS at 0x7FFFFFFF and 0x80000001: a flooded one-step
                                Sync, a two-step Sync with its Follow_Up, and the
                                responder's one-step Pdelay_Resp on both ports, each
                                within 4.02 ns (the stamp bound, plus 16 ns of lane offset
                                times RR - 1) of the residence from stamp to stamp times
                                RR
tc_phy_rr_change      113 k     RX_PHY_LAT or TX_PHY_LAT at 0xFFFF while RR_EPS changes
                                sign during residence (68 to 100 ppm, eight port pairs):
                                the receive side with the write 600 to 1,390 cycles after
                                the ingress SFD, the transmit side with the write 8 to 15
                                cycles before the egress SFD, over one-step Syncs, the
                                Follow_Up of two-step Syncs and the responder's Pdelay_Resp
                                (R18)
tc_msg_cross          34 k      Sync, two-step Sync with its Follow_Up, Delay_Req with its
                                Delay_Resp, Pdelay_Req, Pdelay_Resp and
                                Pdelay_Resp_Follow_Up over L2, VLAN, IPv4 and IPv6, each IP
                                form with and without a tag, in E2E and P2P, one-step and
                                two-step: every copy against the model, PTP_DISCARDED on
                                ingress, and the responder's answers to every Pdelay_Req in
                                P2P with their fields
pps_capture           16 k      PPS edges and both capture inputs
tod_reset_state       2 k       No capture and no capture interrupt after the start-up reset
                                and after a later core reset
ts_accuracy           1.35 M    20,000 two-step messages at +100 and -100 ppm, Sync and
                                Follow_Up pairs and Delay_Req and Delay_Resp, residences
                                to 1 ms, within the two-step load of the interface
                                specification, section 9.3. Each port sends batches of
                                eight messages of one source and holds one of four source
                                tokens until the batch's last Follow_Up or Delay_Resp has
                                left. Every copy corrected, TS_SET_FULL and TS_MISS zero,
                                no insert or lookup left undecided by the model, and no
                                copy refused for want of cells (DROP_NO_CELL), with the
                                lowest BUF_FREE of each phase reported (R14)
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
dresp_pool_full       145 k     Padded IPv6 Delay_Resp with a VLAN tag, looked up, to two
                                ports whose best-effort queues hold the shared pool at or
                                near zero free cells, PTP class with a reserve, BUF_LOW at
                                zero. Then Delay_Req in lock step with flooded pairs, and
                                the PTP class and class 6 behind closed gates filling their
                                whole reserves (600 cells) on every port under the full
                                pool, while 1,518-byte frames from the other ports hold
                                spares: every QDEPTH at its reserve and no copy of either
                                class refused (R5)
runt_storm            586 k     Runts of 1 to 63 bytes, one to three behind each Delay_Resp,
                                Delay_Req, Sync and Follow_Up pair and frame with a new
                                source address on all eight ports, gaps from one idle beat
                                and two preamble bytes up to 12 bytes and seven, two
                                grandmaster ports in turn, then BUF_FREE, BUF_LOW and every
                                QDEPTH idle and a burst near the pool size (R2, R5, known
                                failure)
dresp_pool_late       95 k      As dresp_pool_full, with each answer's lookup placed among
                                the inserts and lookups of a flooded pair and TS_CMD reads,
                                BUF_FREE below the cells of one answer and BUF_LOW at zero
                                at every answer, the buffer idle at the end (R5, known
                                failure)
runt_sweep            34 k      Every runt length from 1 to 63 bytes on all eight ports
                                together, each after a Delay_Req or a frame with a new
                                source address at one idle beat and two preamble bytes,
                                Delay_Resp with runts behind them from the grandmaster
                                port, then BUF_FREE, BUF_LOW and every QDEPTH idle (R2)
mixed_line_rate       46 k      Syncs, an identified stream and a metered stream at line
                                rate from seven ports, each to its own egress port, and
                                64-byte best-effort frames at line rate from the eighth,
                                every frame against the model, no refused copy (R1)
ingress_waits         36 k      Syncs, frames of an identified stream in scheduled class 6
                                (RESERVE 64 on every port), unidentified class 6 frames
                                and frames of a metered stream at line rate from seven
                                ports, nearly all of 64 bytes, each port to its own egress
                                port, and 64-byte best-effort frames at line rate from the
                                eighth, all started in one cycle for 30,000 cycles: every
                                frame against the model in order within its class, every
                                frame sent matched on its egress port, no optional copy
                                missing, no copy refused, filter, meter and drop counters
                                against the model (R11). Its sent frames and counter
                                reads sample the one-step E2E Sync bins of cg_event and
                                the match, gate_open, sdu_pass and meter_pass points of
                                cg_psf (section 5.1)
pdly_resp             132 k     Responder in one-step and two-step against an ideal
                                initiator, turnaround, t2 and t3
pdly_init             355 k     Initiator against ideal responders at +100 and -100 ppm,
                                DELAY, MLD and NRR, lost, duplicated and mismatched
                                responses
rr_track              349 k     Rate ratio at +100 ppm, an addend change, a step to -100
                                ppm, RR_AUTO applied to residences
p2p_sync              104 k     P2P Sync correction with the measured link delay
servo_lock_short      399 k     Servo lock at 8,192 cycles per Sync, E2E with a Delay_Req
                                every fourth Sync and P2P with the switch measuring its
                                link, every update held to the double-precision model
servo_phase_resident  66 k      Servo slew while Syncs are resident
servo_limits          514 k     Offset limit and rearm, Sync loss, ToD step while locked
rr_windows            401 k     Rate-ratio windows Sync by Sync from reset, at RR_WINDOW 4
                                and 0: the estimate count, RR_VALID, RR_REJECT, RR_UPDATE
                                and EPS_MEAS against the stamp bound after every Sync, over
                                one-step and two-step Syncs, Syncs without their Follow_Up,
                                Syncs of the old GM_PORT and of another domain, three
                                GM_PORT changes and windows at +1,500 and -1,500 ppm that
                                give no estimate (section 6.5, item 51)
servo_flush           822 k     CTRL.EN low and a ToD set placed at every cycle of one P2P
                                Sync's path at an offset of 1 us, twice: the Sync counted
                                at most once and never before a later trial's, OFFSET and
                                ADJUST kept or updated as the outcome requires, SYNC_COUNT,
                                OFFSET and ADJUST held and SLEW 0 after EN rises and across
                                the guard window, a Sync inside the guard ignored and the
                                first one after it used, every outcome reached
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
gb_hold               38 k      A gate window of 3 us that a stored 1,518-byte frame cannot
                                finish in and a 64-byte frame can: GB_HOLD against the long
                                frames, the hold seen at the pins, every frame in its
                                window, and CHANGE refused while pending and with
                                ADMIN_CYCLE 0
cbs_share             800 k     Shares of two shaped classes at saturation, the credit
                                held while the gate is closed, and no shaped frame started
                                on a negative credit (seeds 1 to 5)
cbs_lower             83 k      A shaped class against a backlogged lower class on four
                                ports (64 against 1,518-byte frames, equal frames of 64 to
                                300 bytes, a gate list): the share, a replay of the credit
                                from the frames at the pins that fails a lower frame sent
                                while the shaped class had credit, gate windows and zero
                                overruns (R19)
qmaxsdu_trunc         8 k       Truncation at queueMaxSDU with an inverted FCS, TX_TRUNC and
                                TX_BAD_FCS
psf_filter            14 k      Gate closed, priority mismatch, red, oversize with a block
                                and its clear, per-filter counters
psf_oversize          26 k      Oversize at the end before and after egress starts, and at
                                the decision of an IPv6 Sync with a VLAN tag
psf_meter             67 k      Four meters at their rates, with and without DROP_YELLOW
psf_meter_pass        7 k       A metered filter with a maximum SDU under its committed
                                rate: MATCHING and PASSING_SDU equal to the frames sent, no
                                red
psf_ipv               9 k       The internal priority value of a stream gate
stats                 18 k      Every port, byte, class and global counter after mixed
                                traffic, reads without and with CLEAR_ON_READ
apb_tables            80 k      Every table in mid-traffic, reads set up in cycles -1 and 0
                                of a core reset, o_pready low in reset, tables after each
                                receive reset
sgate_pending         32 k      Three stream gate list changes, writes of the admin list and
                                registers refused while pending, both lists read back, first
                                entries of 32 and 16 ns, a gated stream checked against the
                                gate model around each swap
octet_counters        15 k      RX_BYTES and TX_BYTES of every port read as 64-bit values
                                through the high-word latch, grown by exactly the bytes
                                received and sent
psf_churn             71 k      64-byte frames at the least gap on every port, alternating
                                between two streams on every frame with runts of the other
                                stream between them, while filters, meters and gate states
                                in use are rewritten every 96 cycles: every frame against
                                the model, which takes each write in the window of its
                                access, the six counters of 16 filters, DROP_SGATE,
                                DROP_METER, no copy refused and BUF_FREE, BUF_LOW and every
                                QDEPTH idle at the end
sg_short_run          70 k      A stream gate list with a run of eight entries of 48 to
                                64 ns, one stream stepped through every phase of the cycle:
                                one offset from SFD to check fits every frame, every entry
                                of the run checked by frames surely inside it, and a run
                                delayed a cycle an entry left without a fit
qcfg_reserve_full     65 k      A reserve raised past F with the shared pool full and the
                                classes behind closed gates: another queue then takes its
                                whole reserve with no copy refused, BUF_FREE never above its
                                value before the raise, the idle counts with the new
                                reserve, and the raised reserve filled under a full pool
                                once in force
host_lookup_mix       27 k      Host frames with and without a lookup, mixed, of six
                                identified, metered streams (open, a shut gate, a red
                                meter, a class mismatch), half of them back to back, a
                                direct frame to the address of such a stream, and on every
                                MAC port frames of two identified, metered streams at the
                                least gap, each followed by one or two runts of 20 to 63
                                bytes naming four other streams of the port in turn:
                                every frame against the model, the six counters of 54
                                filters, DROP_SGATE and DROP_METER of all nine ports,
                                RX_RUNT, no copy refused and the buffer idle at the end
dresp_runt_wait       97 k      Every MAC port in turn as the grandmaster port under a
                                shared pool held full by 64-byte best effort, each
                                two-step IPv6 Delay_Resp with a tag, padded to 400 bytes
                                and of an identified, metered stream, sent right behind
                                five runts of 20 to 63 bytes that name five different
                                streams of six of the port: every Delay_Resp corrected
                                and checked in the capture, no PTP copy refused, the
                                filter, drop, runt and two-step counters against the
                                model and the buffer idle at the end (R5)
chain_short           600 k     Two switches between the ideal grandmaster and slave, E2E
                                one-step and P2P two-step, each locked from cold in 24 Syncs
                                and measured over 24 Syncs idle and 24 loaded both ways,
                                4,096 cycles per Sync
====================  ========  ============================================================

``chain_short`` has its own testbench top (``dv/tb/tb_chain.sv``) with two
``zt_top`` instances. In each mode the Sync after the idle span starts the
background traffic and is not counted, so that the loaded span starts with
full queues. Each direction of the link between the switches
(``dv/tb/zt_tb_link.sv``) replays every change of the transmit clock and beat
from a queue, 95 ns later for the beat and half a period more for the clock.

The release runs of ``make release-test`` are given in the following table.
The make variables in the table set their spans, and a run with a span other
than the default is reported with its span.

================  ===========  =====================================================
Test              Cycles       Stimulus and span
================  ===========  =====================================================
tc_rollover       3.9 M        A seconds rollover during residence
ts_accuracy_full  2.9 M        48,000 two-step messages
servo_lock        19.5 M       Lock from ±100 ppm and ±10 us at 128 Syncs per second
                  a case       in four cases (E2E +100 ppm and +10 us, E2E -100 ppm
                               and -10 us, P2P +100 ppm and -10 us, P2P -100 ppm and
                               +10 us), 40 Syncs each (``SERVO_LOCK_CASES``,
                               ``SERVO_LOCK_SYNCS``). In the P2P cases the switch
                               measures its link to the grandmaster, one exchange
                               a Sync interval, half an interval from the Syncs
chain_full        5.9 M        The chain at 128 Syncs per second (488,281 cycles),
                  a mode       E2E one-step and P2P two-step (``CHAIN_MODES``). Each
                               mode starts warm, with ADJ seeded with the rate of
                               the switch's clock and the ToD within 15 ns, locks
                               over 3 Syncs (``CHAIN_LOCK_SYNCS``) and is measured
                               over 4 Syncs idle and 4 loaded
                               (``CHAIN_MEASURE_SYNCS``)
================  ===========  =====================================================

2.1 CI spans
------------

The longest tests run a shorter span when they are given ``+SPAN=ci``, which
``make coverage`` passes (``COV_SPAN``), and so ``make test``. Without it they
run their full span, as in ``make sim-run-<test>``, ``make dv-run-<test>`` and
``make release-test``. The CI span keeps every check of the test. Only the
number of messages, Syncs, windows or frames is smaller, or the Sync interval
shorter, and in four gate tests the flooded queues are held to a LIMIT of 256
cells, because their backlog sets the length of the drain. A minimum count of
checked frames is lowered with the span. The line and branch coverage of ``make
coverage`` is that of the CI span. The figures in the README for these tests
are those of the full span, which ``make release-test`` runs in the simulator
(``make sim-test``). The spans are given in the following table.

====================  ===========================================  ===========================================
Test                  CI span                                      Full span
====================  ===========================================  ===========================================
tc_accuracy           4,000 messages                               20,000 messages
ts_accuracy           4,000 messages                               20,000 messages
cbs_share             Shares over 30,000 of 40,000 cycles, then    Shares over 60,000 of 80,000 cycles, then
                      over 8 gated cycles from the second, the     over 30 gated cycles from the tenth, LIMIT
                      three flooded queues at LIMIT 256, at least  2,047, at least 500 frames checked
                      150 frames checked
servo_lock_short      20 Syncs a case at 4,096 cycles a Sync,      24 Syncs a case at 8,192 cycles a Sync,
                      lock by Sync 16                              lock by Sync 16
servo_limits          4,096 cycles a Sync, 14, 8 and 16 Syncs in   8,192 cycles a Sync, 20, 12 and 20 Syncs in
                      its three runs                               its three runs
servo_flush           Events at both ends of the path and at the   Events at every cycle from 8 (EN) or 16
                      15 or 16 cycles around the count, twice      (set) cycles before the Sync to 8 cycles
                                                                   after ADJUST shows it, twice
runt_after_dresp      12 rounds on each grandmaster port           48 rounds on each grandmaster port
pdly_init             12 exchanges a port at 4,096 cycles          24 exchanges a port at 8,192 cycles
rr_track              Window of 8 Syncs                            Window of 32 Syncs
rr_windows            2,048 cycles a Sync                          8,192 cycles a Sync
gcl_tod_set           5 list cycles after each set, traffic for    20 list cycles after each set, traffic for
                      40,000 cycles, the two flooded queues at     100,000 cycles, LIMIT 2,047, at least 200
                      LIMIT 256, at least 60 frames checked        frames checked
gcl_swap_mid_frame    3 swaps, traffic for 60,000 cycles, the two  8 swaps, traffic for 200,000 cycles, LIMIT
                      flooded queues at LIMIT 256, at least 60     2,047, at least 300 frames checked
                      frames checked
latency_gated         12 probes, at least 50 frames checked        24 probes, at least 100 frames checked
gcl_late_change       4 changes, traffic for 50,000 cycles, the    10 changes, traffic for 150,000 cycles,
                      two flooded queues at LIMIT 256, at least    LIMIT 2,047, at least 200 frames checked
                      40 frames checked
gcl_edges             Traffic for 60,000 cycles, at least 250      Traffic for 180,000 cycles, at least 1,000
                      frames checked                               frames checked
psf_churn             Traffic and rewrites for 10,000 cycles       Traffic and rewrites for 60,000 cycles
sg_short_run          400 frames                                   1,600 frames
====================  ===========================================  ===========================================

3 Unit tests
============

The MAC, the parser, the forwarding table, the buffer, the egress editor, the
two-step table, the register block, the peer-delay unit, the servo, the stream
filters and the gate engines have unit testbenches in ``dv/unit``, each with
expected values from its own model, run under Verilator by ``make
unit-<unit>``. ``make test`` runs them in the simulator (``make
sim-unit-<unit>``).

The register block testbench (``make unit-csr``) holds the register tables of
the interface specification, section 7, typed in, and checks reset values,
read-back under byte strobes, unmapped addresses, every counter against an
event model under traffic and with CLEAR_ON_READ, the timestamp FIFO, table
commands and the unit windows. The byte counters of port 2 are set through the
hierarchy just below a carry into bit 32, three times, and read back to back
across it. RX_BYTES_HI and TX_BYTES_HI are checked after every read of their low
word, and a clearing read must restart all 64 bits. The clearing reads are
spaced at random, and the run fails unless some of them meet the flush of
their own counter in their decode cycle. A frame truncated at
queueMaxSDU is given as the egress units report it, and TX_FRAME, TX_BAD_FCS,
TX_TRUNC, its TX_CLASS and TX_BYTES must grow by the amounts of section 7.7.
BUF_FREE, BUF_LOW and QDEPTH are read while the buffer status changes, against
the low mark of section 7.6.

The buffer testbench (``make unit-qm``) works out the free count of the shared
pool and the outcome of every copy at each admission by the rule of the
interface specification, section 4.6, from the queue configuration, the queue
charges and the held cells, and compares both with the design. It also checks in
every cycle that the charges above the reserves stay within the shared pool. In
the case ``reserve`` every third scheduled frame is decided at byte 252, the
latest decision that section 4.6 allows, while minimum frames from a port whose
MAX_LEN charges one cell hold the shared pool at zero free cells, and each such
frame must arrive whole. In the case ``runt_close`` frames end in the same cycle
on every MAC lane, so that their status records queue at the status RAM, and
each is followed at the minimum gap by a runt of one to six bytes. The longer
frames are read cut-through, every frame must arrive whole, and at least one
runt must end while the status of the frame before it still waits. In the case
``host_long`` three host frames in ten are longer than 1,996 data bytes, so the
host adapter cuts them at 2,000 bytes, and each is dropped by its decision at
byte 64. No other frame may be refused or cut. Every case reports the cycles
in which a writer held its second end record (interface specification,
section 4.6.1), which no case has reached, and fails if the head of a dropped
frame goes back to its writer's store while either end record still holds
it. In the case ``bank_lag`` every MAC lane sends 60 frames of 65 bytes, one
every 43 cycles (10 cycles of gap and preamble), and lane q starts 8 × ((q − 7) mod 4) − 1 cycles after lane
7, so that the other lanes' words ask for each bank one cycle ahead of lane
7's word of the same word time. Word 4 of each frame and word 0 of the next
share a bank. The testbench also holds every bank request of lane 7's writer
for 20 cycles (``+lag_hold``) before the bank sees it, as if each access met a
queue of other requests, and the bank then arbitrates it as usual. Every frame
must arrive whole, and the case reports the most words the writer staged and
the longest and mean wait of its accesses. After every
quiet spell of 64 cycles the buffer status (``o_stat``) is compared with the
testbench's own count: each queue's charge from the lengths of its queued
frames, and the free count from those charges once the free list holds every
other cell.

The admission testbench (``make sim-unit-qm_adm``) builds admission alone at
16 cells with 4 held for the stores. A copy that fits its queue's reserve of 12
cells is decided, the reserve is lowered to 0 in the cycle after admission
takes it, and a copy of 12 cells to another queue follows after 0 to 11
cycles. By section 4.6 the first copy then holds 6 cells above its reserve, so
the second must be refused at every offset. On the RTL before the reserve in
force was held for a decision in its cycles c − 1 and c, the second copy was
admitted at offsets 5 and 6 and the pool overdrawn.

The peer-delay testbench (``make unit-pdly``, about 1.1 million cycles) answers
the unit's Pdelay_Req frames from an ideal link peer with a set link delay and a
rate offset of ±100 ppm, in one-step and two-step form, and with lost, late,
duplicated and mismatched answers. The same peer sends Pdelay_Req messages to
the responder and computes the link delay from the answers. An ideal
grandmaster sends Syncs, with and without Follow_Up, across rate and addend
steps. The servo's Delay_Req, the register window and a reset in the middle of
an exchange are also covered. Every D is checked against the exact formula
within the rounding range of the interface specification, section 10.5, and
against the link delay within the stamp bound given there. MLD is checked
against the filter run on both ends of the range of D. The rate ratio is checked with exact stamps over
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

The stream filter testbench (``make unit-psf``, seeds 1 and 2, and ``make
sim-unit-psf``, seeds 1 to 6) drives the nine lanes with beats, lookup requests
(two cycles after the beat that completes byte 18, one out per lane, as the
parser asks), lookup responses (at most one a cycle, as the forwarding table
answers) and decisions, and checks every decision at its first offer, every
``o_sdu_err`` bit, the drop events and the six counters of each filter against
a model of section 12 of the interface specification. Its tests are listed in
the following table.

===========  ==================================================================
Test         Case
===========  ==================================================================
filters      Open and closed gate, priority match and mismatch, disabled filter,
             no stream handle, earlier drop cause, IPV, oversize before and after
             the decision, blocking and clearing BLOCKED, a clear in the cycle of
             a block, decisions after the frame's end, then random filters and
             traffic with backpressure
meters       Committed and excess buckets per lane at their rates, coupling,
             drop on yellow, mark all red and its clear, a one-byte bucket,
             minimum frames at line rate, and the long-run rate
line_rate    Nine lanes of 64-byte frames at line rate, no decision held
regs         Filter rewrites, gate state and counter reads during traffic,
             read-back, and the error response of bad offsets and commands
sched        Gate list swap with a base time in the past and in the future,
             gates compared every cycle, and a ToD set with a change pending
reset        Core reset during traffic, a register access in the first cycle
             after it, and traffic after INIT_DONE
sg_admin     Writes of the admin list and of every SG_ADMIN register while a
             change is pending, each answered with err, the registers and both
             lists read back unchanged, and the same writes taken after the swap
sg_short     A swap in the cycle in which the next entry of the old list is
             read, with a first entry of 16 ns. Every gate value after the swap
             must belong to the new list at its time or within the 48 ns stretch
sdu_count    PASSING_SDU with MAX_SDU 0, with a drop at the gate and at the
             meter, with an oversize end and with a passed check, against counts
             worked out by hand from section 12.6
sg_cover     A list of 64 entries cut by its cycle time, IRQ_STATUS.SWAP,
             length 0 and a short cycle time, list reads across a swap, a ToD
             set while a change is pending, ENABLE cleared with a change
             pending, and the error answers of TBL_CMD
sg_ro        Writes of STATUS, SG_OPER_STATES, SG_OPER_LEN and SG_OPER_CYCLE
             without a list and with one running, each answered with err and
             read back unchanged
sg_phase     24 swaps of random lists with a first entry of 8 to 32 ns and
             isolated short entries in the old list, at base times that move
             by 8 ns steps, so that the swap meets entry reads in every phase.
             Every gate value from a cycle before each swap to a cycle after
             it must belong to the entry of its list in force at its time,
             where every entry is shown for 48 ns from its start, also one
             that starts late behind a stretched entry
alternate    Three lanes alternating two metered streams at the minimum
             spacing, each decision after the lookup of the frame behind it,
             while software rewrites both filters and both meters. No decision
             may be held
churn        Frames of 64 bytes at the line rate of all nine lanes, each on the
             next of four metered streams of its lane, decided 76 to 88 cycles
             after byte 64, while software rewrites the gate, MAX_SDU,
             METER_EN and METER of filters in use and the meters in use. No
             decision may be held, and decisions must meet all four slots of
             their lane loaded
runt_churn   Frames of 64 bytes on every lane, each followed by runts of four
             other streams, all on one meter. No decision may be held and
             every charge must be written within its bound
runt_late    Runts of 20 bytes answered 16 cycles after their requests, each
             followed 4 cycles after its last beat by a frame whose request
             waits for that answer and whose own answer takes 16 cycles, with
             its decision 35 cycles after its first beat, on the eight MAC
             lanes. No decision may be held more than 3 cycles, and no pin may
             be left at the end
runt_least   As runt_late, with the frame's first beat 2 cycles after the
             runt's last beat, the least gap at the MAC's output. No decision
             may be held more than 3 cycles
host_lookup  Host frames with and without a lookup, back to back, mixed with
             runts and frames on the MAC lanes and answers up to 14 cycles
             after their requests. No decision may be held more than 3
             cycles, and no pin may be left at the end
dec_hold     Decisions kept waiting by the output for 12 cycles while software
             opens or closes their gate. A decision offered on ``o_dec`` must
             stay unchanged, every field, until it is taken
dec_offer    Admission's ready held low from before each decision until after
             its frame has ended, while the gate closes, the IPV changes and
             the frame grows past MAX_SDU. Every decision must be offered while
             ready is low, keep the outcome of its first offer until it is
             taken, and its frame must be ended by ``o_sdu_err``
===========  ==================================================================

The two-step table testbench (``make unit-ts`` and ``make sim-unit-ts``, seeds
1 and 2) drives the eight lane inserts and lookups, the nine ingress lookups
and the register window, and replays every grant in grant order on its model
(``ts_model.c``), whose set function is written from the interface
specification, section 9.2. Its load cases check the load rule of section 9.3.
For them the testbench keeps its own count of the live entries of every set and
predicts each refusal from that count alone, and every case is also built so
that the rule gives a known total, which the count must reproduce. The load
cases are listed in the following table.

===================  ================================================  ====================
Case                 Stimulus                                          Expected
===================  ================================================  ====================
load rule            After a reset, four clocks send Syncs on all      No refused insert,
                     eight ports, two of them with one fold and one    940 lookups and
                     across the sequenceId wrap. Then two clocks, one  every one a hit
                     on five ports, and two Delay_Req requesters on
                     one master port, one with the identity of the
                     first clock. Every source keeps eight events in
                     flight over 20 events
past the load rule   Four clocks fill the table, then a ninth          16 refused and 16
                     sequenceId of one clock and a fifth clock each    misses
                     send one event on all eight ports. Next, three
                     clocks on all ports and a fourth on ports 0 to 3
                     are followed by a fifth clock on all ports and a  Then 8 refused and
                     ninth sequenceId of the fourth                    8 misses
===================  ================================================  ====================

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
cycle_short      A new list of one 2,500 ns entry, shorter than the fetch
                 horizon, with class 7 open through both lists and frames of
                 400 bytes, so that the guard band stays exact before the swap
                 only if the new list's later cycles are fetched
tod              ToD set back by 1 s, to 0 and to a present-day time (P4)
tod_pending      ToD set while a change is pending
requests         Second change and admin writes while pending, bad offsets,
                 the swap interrupt
cbs              Shaped share of 0.25 at saturation, credit held while closed
cbs_short        Shaped class of 64-byte frames at 0.2693 over a backlogged
                 lower class of 1,518-byte frames, share over 400 us and no
                 shaped frame started on the bench's own negative credit (R19)
cbs_equal        Frames of 64 to 300 bytes in both classes at 0.5239, share
                 over 1 ms (R19)
cbs_late         A shaped class whose credit reaches zero during a lower
                 class's frame, after the request, wins the next boundary (R19)
local_defer      Local frames of a class below a deferring shaped class are
                 granted without waiting (R19)
local            Local frames and queue frames of the PTP class together
reset            Core reset in mid-traffic and a read in the first cycle after
held             Write of the admin entry held in the entry register before a
                 swap, with the register window's refusal forced off, and the
                 gates after the swap as the list was last written
held_refused     The same write as software makes it while the change is
                 pending: LIST_INTERVAL answered with err, the list RAM and the
                 entry register unchanged, the gates and the oper entry after
                 the swap as first written, and a write of the admin entry of
                 the index in use after the swap that reaches no oper entry
===============  ==============================================================

4 Formal proofs
===============

The harnesses in ``dv/formal`` are checked by SymbiYosys, and the same files run
in the simulator with random stimulus. Each harness drives one unit, or a few
units wired as in the buffer, through its ports, keeps its own record of what
the unit must do and compares the unit's outputs with that record. The proof
takes each property as an immediate assertion or a clocked assertion of one
expression (``a_*``), and each is written again as a concurrent assertion
(``s_*``) that only the simulator runs.

Each job has a proof task and a cover or witness task. The cover properties
(``c_*``) reach the behaviour that the proof claims, and a bounded proof counts
only to the depth at which its covers are reached, so a bounded proof runs past
the step of its deepest cover. A proof by k-induction holds at every step, and
its depth is the number of steps over which the induction assumes the
properties. ``make formal`` runs the proof, cover and witness tasks.
It fails on a missing tool, an error, an undecided proof, a time-out, a cover
task that leaves any of its covers unreached, a bounded proof whose depth does
not pass the last step reached by the cover and witness tasks of its level, a
job without both tasks or an input of a unit that the harness leaves without a
connection. It prints the step of every cover, the depth of every bounded proof
against its covers and the process time of every task. ``make formal-full``
runs the deeper tasks, which are too long for every landing, and checks their
depths in the same way. A witness task holds one deep cover written as an
assertion (``w_*``) that must fail, with every other assertion removed, because
abc bmc3 finds such a trace far sooner than the cover search of smtbmc does.
Tasks named ``proof_*``, ``cover_*`` and ``witness_*`` run a harness again with
another parameter or guide, such as the lane it follows. One step is one core
cycle, except in the FIFO proof, where a clock edge takes two steps.

The following table gives each proof, its engine, its bound and the step at
which its deepest cover is reached.

========================================  ===========  ============  ========  ======  ================
Proof (harness)                           Engine       Bound         Covers    Result  Make target
========================================  ===========  ============  ========  ======  ================
Receive FIFO order through the power-up   abc bmc3     60 steps      step 58   PASS    make formal
exchange, full and drained
(zt_cdc_fifo_fv)
Receive FIFO order and restart after      abc bmc3     74 steps      step 73   PASS    make formal-full
traffic (zt_cdc_fifo_fv)
Round-robin pick (zt_fdb_rr_fv)           smtbmc       unbounded,    step 10   PASS    make formal
                                          k-induction  depth 20
Rounds and lane wait of the decision      smtbmc       unbounded,    step 56   PASS    make formal
arbiter (zt_fdb_arb_fv)                   k-induction  depth 8
Decision order of a parser lane, four     smtbmc       unbounded,    step 13   PASS    make formal
places (zt_parse_dec_fv)                  k-induction  depth 12
Selection progress and top class          smtbmc       unbounded,    step 6    PASS    make formal
(zt_gcl_sel_fv)                           k-induction  depth 8
Free list ownership, RAM round trip and   smtbmc       unbounded,    step 10   PASS    make formal
empty list, 16 cells (zt_qm_free_fv)      k-induction  depth 3
Chain walk, multicast copies and the      smtbmc       unbounded,    step 15   PASS    make formal
release of a chain's charge, 8 cells      k-induction  depth 3
(zt_qm_walk_fv)
Free list, links, egress counts and the   smtbmc       unbounded,    step 19   PASS    make formal
full multicast round of a cell, 8 cells   k-induction  depth 3
(zt_qm_buf_fv)
Frame order in the egress queues of two   smtbmc       unbounded,    step 11   PASS    make formal
ports and two classes, 8 cells            k-induction  depth 3
(zt_qm_order_fv)
Wait bound of a cell buffer bank, 18      smtbmc       unbounded,    step 8    PASS    make formal
requesters (zt_qm_bank_fv)                k-induction  depth 2
Grant after a wait of 22 cycles at a      abc bmc3     witness       step 24   PASS    make formal
bank (zt_qm_bank_fv)                                   only
Ended frames of each of the nine stream   smtbmc       unbounded,    step 134  PASS    make formal
filter lanes (zt_psf_dec_fv)              k-induction  depth 4
Queue of ended frames filled and drained  abc bmc3     witness       step 134  PASS    make formal
on lanes 0 and 8 (zt_psf_dec_fv)                       only
Every cover of the ended frames on lane   smtbmc       164 steps     step 161  PASS    make formal-full
0 (zt_psf_dec_fv)                         cover
Slot load of the stream filter within 6   smtbmc       14 steps      step 11   PASS    make formal
cycles, full size (zt_psf_load_fv)        bmc
Staged words of a buffer writer against   smtbmc       40 steps      step 28   PASS    make formal
banks that grant within 23 cycles, no
word behind a word of the frame before
(zt_qm_stage_fv)
Stage filled by words held behind the     abc bmc3     witness       step 109  PASS    make formal-full
frame before at one bank                               only
(zt_qm_stage_fv)
Every harness but zt_psf_load_fv,         simulator    200,000                 PASS    make formal-sim
zt_qm_stage_fv and zt_qm_pool_fv, random               cycles,
resets and clock phases                                seeds 1 to 3
========================================  ===========  ============  ========  ======  ================

In the run of ``make formal`` on revision 7cf0a80 with FORMAL_PAR=2, the 30
tasks took the times of the following table, as sby reports them. The process
times add up to 732 s (12.2 minutes). The wall times are those of a shared
machine whose load average stood between 31 and 40 during the run, so they are
far longer than the process times, and the target took 11.4 minutes of wall
time. On revision 69bf9a8, before the buffer proofs became inductions, the same
target on the same machine took 833 s of process time and 8.6 minutes of wall
time. Its six buffer tasks took 459 s of process time (the walker's bounded
proof alone 190 s), against 380 s for the eight buffer tasks here. Its
``qm_buf.cover`` was timed in a run of its own, because the harness was changed
while that run went on. A second run on revision 105c47e, whose proof inputs
differ from 7cf0a80 in comments only, passed in 783 s of process time and 10.6
minutes of wall time, with 441 s for the buffer tasks, so process times vary by
about a tenth from run to run on this machine.

=======================  ==========  ==============
Task                     Wall (s)    Process (s)
=======================  ==========  ==============
cdc_fifo.proof           72          40
cdc_fifo.witness         35          19
rr.proof                 11          7
rr.cover                 3           1
arb.proof                13          6
arb.cover                9           3
arb.witness              101         57
parse_dec.proof          7           3
parse_dec.cover          8           4
gcl_sel.proof            6           2
gcl_sel.cover            5           2
psf_dec.proof            21          10
psf_dec.proof_lane1      19          10
psf_dec.proof_lane2      20          10
psf_dec.proof_lane3      23          11
psf_dec.proof_lane4      22          10
psf_dec.proof_lane5      20          9
psf_dec.proof_lane6      22          9
psf_dec.proof_lane7      21          9
psf_dec.proof_lane8      22          9
psf_dec.witness          112         55
psf_dec.witness_lane8    136         66
qm_free.proof            163         97
qm_free.cover            11          5
qm_walk.proof            82          47
qm_walk.cover            13          8
qm_walk.cover_multi      31          18
qm_buf.proof             144         79
qm_buf.cover             8           4
qm_buf.cover_round       201         122
Sum                      1361        732
=======================  ==========  ==============

In the run of ``make formal`` on revision 2b83f71 with FORMAL_PAR=2, all 35
tasks passed, in 1,280 s of process time summed over the tasks and 21 minutes of
wall time, on a machine whose load average stood near 34. The five tasks of the
queue and bank proofs took the times of the following table. ``qm_bank.proof``
took 189 s of process time in a run of its own.

=======================  ==========  ==============
Task                     Wall (s)    Process (s)
=======================  ==========  ==============
qm_order.proof           94          53
qm_order.cover           203         123
qm_bank.proof            409         230
qm_bank.cover            57          29
qm_bank.witness          58          31
Sum                      821         466
=======================  ==========  ==============

``make formal-full`` runs ``cdc_fifo.deep``, ``cdc_fifo.deep_witness`` and
``psf_dec.deep_cover``. The free list's 11-step bound with its covers and the
buffer's witness of the full round were taken out of it, because the
inductions and the cover tasks of ``make formal`` now prove those properties
and reach those covers. In the run of ``make formal-full`` on revision 7cf0a80
with FORMAL_PAR=1 all three tasks passed, in 862 s of process time and 22
minutes of wall time. ``cdc_fifo.deep`` took 291 s of process time and checked
74 steps, past ``w_restart_after_traffic`` at step 73 in
``cdc_fifo.deep_witness`` (57 s). ``psf_dec.deep_cover`` took 514 s and reached
its four covers, the last (``c_full_turn``) at step 161. Its witness of the
drained queue, ``psf_dec.deep_witness`` before, now runs in ``make formal``. After the stream filter's change of its lookup requests, ``psf_dec.deep_cover``
was run again alone with its make target and passed in 502 s of process time.

4.1 Receive FIFO
----------------

The FIFO harness drives both sides from their own clocks, each free to tick
on any step as long as neither clock runs more than twice as fast as the
other. Every word carries the count of words written since the write side last
left its hold, and the read side must receive exactly that count, so a lost,
repeated, reordered or stale word fails. The harness also checks that a word
is never read while busy or written while full, and that each gray pointer
changes by at most one bit outside a hold. Resets follow the rules of the
Zanzibar-TSN interface, section 3.1, and apart from those either side can be
reset at any step. The design's flops start free, as in a run of the netlist
from unknown state.

The covers are listed in the following table with the step at which each is
first reached. ``make formal`` runs ``w_drained_after_full`` as a witness, whose
trace also reaches the first two covers, because the FIFO was full and has been
read empty with no restart in between. ``make formal-full`` runs
``w_restart_after_traffic`` as a witness. The steps of the first three covers
were read from a cover run of smtbmc (107 s of process time at 60 steps, too
long for every landing).

=========================  ====  ===================================================
Cover                      Step  Behaviour
=========================  ====  ===================================================
c_first_word               54    First word read after the power-up exchange
c_full                     54    FIFO full, outside a hold
c_drained_after_full       58    FIFO read empty again after it was full
c_restart_after_traffic    73    Read side held again after traffic, by a reset of
                                 either side, and a word read after that exchange
=========================  ====  ===================================================

Both sides are in reset together at power-up, so each waits the extra round
trip of the interface specification, section 3.2, before it requests, and the
first word cannot be read before step 54. ``make formal`` runs 60 steps, which
reach the first three covers. ``make formal-full`` runs 74 steps, which also
reach the second restart after traffic. A longer bound is not run, because the
74-step run already takes 393 s of process time, and an unbounded proof by abc
pdr did not finish within 5 minutes. A k-induction would need invariants that tie
each side's request, acknowledge and pending flags to the flags in flight through
both synchronizers and to the pointers cleared in a hold, and these are not
written, so the bound is kept. Each busy output must fall within 32 cycles of its
own clock once both sides have left their power-up reset (``a_wr_busy_falls``,
``a_rd_busy_falls``). Those 32 cycles lie beyond both bounds, so these two
properties are checked only by the simulation. The synchronizers are modelled as
plain flop chains, so metastability is not covered by the proof. Earlier versions
of the exchange, which forced req or ack while both sides were in reset without
the extra round trip, failed ``a_order`` between steps 35 and 49.

The simulation draws every half period of both clocks between 4.5 and 8 ns,
resets each side about 1,000 times in a run, mostly within 8 cycles of the end
of its previous restart, and fails on any assertion, on an unknown handshake
flop after power-up, or if fewer than 50,000 words pass.

4.2 Cell buffer
---------------

The three buffer proofs are k-inductions, so their properties hold at every
step after reset and not only up to a bound. The free list proof runs at 16
cells, three ports and three pre-allocated cells per port, against five at full
size (Zanzibar-TSN interface, section 4.6), with cells 0 to 8 at the ports and
cells 9 to 15 in the free list. The walker and buffer proofs run at 8 cells,
three ports, chains of one or two cells and a job FIFO of two entries, with
cells 0 to 3 at the ports and cells 4 to 7 in the free list. No property counts
cells or ports beyond the harness's own record, and the free list, the link RAM
and the egress count RAM take these sizes through parameters whose defaults are
the package sizes, as do admission and its pool (NUM_CELLS, PRE_CELLS) and the
writer (STORE_CELLS). At larger sizes the induction step had not finished:
the buffer at 16 cells after 5 minutes with chains of four and a FIFO of eight
and after 7 minutes with chains of two and a FIFO of two, and the walker at 16
cells with chains of four after 3 minutes, and at 8 cells after 6 minutes with
chains of three and after 5 minutes with chains of four and a FIFO of four.
Chains of three and four cells and the deeper job FIFO are therefore checked
only in the simulation, which runs every harness at its defaults of 16 cells,
chains of up to four cells and a job FIFO of eight. Each harness keeps its own
record of where each cell is, and every property compares the design with that
record.

The free list harness (``zt_qm_free_fv``) lets the three writers request one or
two cells in any cycle. Four returners (three readers and the walker) each hold
a request until it is granted, and each returns only a cell that is outside the
free list and held by no other returner. The properties are listed in the
following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_alloc_free            A granted cell is free, and the second cell of a pair differs
a_alloc_ready           No cell is granted before the free list is filled
a_free_or_owned         After filling, a cell is in the free list exactly when no owner
                        holds it
a_free_once             No cell sits twice in the accumulator, the pop buffer and the
                        live RAM words
a_free_count            o_free_count equals the number of free cells
======================  ==================================================================

The induction of the free list also proves the harness's invariants: the
accumulator and pop buffer counts in range, the word count and its pointer
distance, the RAM word in flight, the returners' requests and the state while
the list fills (``a_acc_range`` to ``a_init``).

The walker harness (``zt_qm_walk_fv``) models the writers, readers and
decisions as one request a cycle from free inputs, and drops any request that
breaks the ownership rules: a port takes a free cell, writes the link of a cell
it holds, returns a cell it holds, or hands a chain of held cells whose links
are written to the walker (a dropped frame) or to the egress count RAM with two
or three copies (a multicast decision). Each reader asks for the count of one
copy at a time, and after the last copy it hands the chain to the walker. The
free list takes the walker's cell in any cycle. The properties are listed in the
following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_walk_ret              The walker returns only cells of chains it was handed, each once
a_walk_drained          With the job FIFO empty and the walker idle, no handed cell is left
a_done_owner            A copy is reported done only to the reader that asked
a_last_copy             o_last is raised with the last copy of a frame and with no other
a_walk_head             The walker starts every chain at the head cell of a chain it was
                        handed
a_release_when          The release record (``o_walk_rel``) is raised exactly when the
                        last cell of a chain goes back, so once for each chain
a_release_cells         The released charge equals the cells of the chain, and the
                        record names the requester and class that handed it over
======================  ==================================================================

The walker takes one job input for each writer and reader. Every job carries a
class from a free input, a multicast chain the class of its decision, and the
harness records the length, requester and class of each chain at its head when
the walker takes the job. The release properties compare ``o_walk_rel`` with
that record, which is counted along the chain as its cells go back.

The buffer harness (``zt_qm_buf_fv``) wires the free list, the link RAM with
its walker and the egress count RAM together, as the buffer does. The walker
returns its cells through the free list's last return port, and the three ports
return cells they hold through the others. The requests are those of the walker
harness, and the writers ask for cells from free inputs. Every property reads
the units' ports, apart from the walker's idle flag and job count in
``a_walk_drained`` and its remaining cell count in ``a_walk_order``. The
properties are those of the walker harness and the following.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_alloc_free            A granted cell is free in the record, and the second cell of a
                        pair differs, so no cell is handed out twice
a_alloc_ready           No cell is granted before the free list is filled
a_free_count            o_free_count equals the number of free cells in the record, so
                        no cell is lost
a_walk_order            Within a chain, each cell the walker returns is the one linked
                        from the cell it returned before, so cells leave in the order
                        they were linked
======================  ==================================================================

A cell of a multicast frame is taken out of the frame only when the reader of its
last copy hands the chain to the walker, so ``a_walk_ret`` with ``a_last_copy``
states that such a cell returns to the free list exactly once, after its last
copy.

The walker and buffer harnesses state the invariants that tie every unit's
state to the record. The induction proves them as assertions (``a_inv_*``),
and the simulation checks them at the harness defaults (``s_inv_*``). They are
listed in the following table. The walker harness has all but the first two,
with the port group reduced to the link writes and the links
(``a_inv_link``).

======================  ==================================================================
Invariant               Statement
======================  ==================================================================
a_inv_free              Every live slot of the accumulator, the pop buffer and the RAM
                        words (with a word in flight) holds a free cell, no two live
                        slots hold the same cell, the counts and pointers are in range
                        and the word in flight is the RAM word it was read from
a_inv_init              While the free list fills, the free cells are those after the
                        pre-allocated ones, the words written hold them, and no other
                        word, pointer or count of the list is live
a_inv_walk              Every job in the walker's FIFO and the rest of the chain being
                        walked are chains of cells handed to the walker, with written
                        links, matching the record at their heads, and together they
                        hold exactly the cells handed to the walker, each once
a_inv_frame             Pending jobs and undecided multicast frames hold exactly the
                        cells in frames, each once, and the copies left of a frame
                        equal its copies not yet asked for plus those being counted
a_inv_port              Cells on their way back from a port and cells with a link write
                        pending are held by exactly one request, and the link RAM holds
                        every link the record has written
a_inv_ecnt              The egress count RAM holds the copies left of every undecided
                        frame, less one while a done report that was not the last is on
                        its way, and the count engine serves a reader that waits for it
======================  ==================================================================

An earlier induction of the buffer harness with these invariants had not
finished after 10 minutes. Two things were missing. The invariants did not bound
the accumulator and pop buffer counts, nor state the free list's own pointers,
counts and RAM words while it fills, which the free list harness already did.
These are now part of ``a_inv_free`` and ``a_inv_init``, and without them the
induction step fails on ``a_inv_free``. The induction step also needs
bitwuzla: at 8 cells and two ports it had not finished after 6 minutes with
yices and closed in about a minute with bitwuzla. The assertions are clocked,
so each is sampled one step late, and the depth of 3 assumes every property on
the two steps before the one it checks.

Three deliberate test bugs, each applied to a copy of the RTL, were run against
the inductions, and each proof failed (section 4.9).

The covers are listed in the following table with the step at which each is
first reached. The covers of a full multicast round are searched under a guide
that follows one cell (``qm_buf.cover_round``): writer 0 takes one cell at a
time, and cell 4, the first one handed out, is linked to cell 0, decided as a
two-cell multicast frame to ports 0 and 1, copied to both, walked back after
its last copy and handed out again. The walker's multicast release is searched
in the same way for cells 1 and 0 (``qm_walk.cover_multi``). Every trace found
under a guide is also a trace of the free inputs. The other covers are searched
without a guide.

===============  ===============  =====  ========================================================
Harness          Cover            Step   Behaviour
===============  ===============  =====  ========================================================
zt_qm_free_fv    c_pair           5      Two cells granted to one writer at once
zt_qm_free_fv    c_reuse_acc      8      A returned cell granted again from the accumulator
zt_qm_free_fv    c_reuse_ram      10     A returned cell granted again after a RAM word write and
                                         read
zt_qm_free_fv    c_empty          10     Every cell held
zt_qm_walk_fv    c_copies         6      One copy of a multicast frame done, copies left
zt_qm_walk_fv    c_last_copy      8      Last copy of a multicast frame done
zt_qm_walk_fv    c_drop_walk      8      Second cell of a dropped chain walked back
zt_qm_walk_fv    c_release        8      Charge of a two-cell chain released with its last cell
zt_qm_walk_fv    c_release_multi  15     Charge of a multicast chain released after its last copy
                                         (guided)
zt_qm_buf_fv     c_port_return    5      A port returns a cell while a writer is granted one
zt_qm_buf_fv     c_linked         6      A link written on a cell allocated since reset
zt_qm_buf_fv     c_round_copy     11     First copy of that cell's multicast frame done (guided)
zt_qm_buf_fv     c_round_last     13     Last copy of that frame done (guided)
zt_qm_buf_fv     c_round_back     18     That cell walked back after its last copy (guided)
zt_qm_buf_fv     c_release_multi  19     Charge of that frame released (guided)
zt_qm_buf_fv     c_round          19     That cell allocated again, closing the round (guided)
===============  ===============  =====  ========================================================

Each harness is also run in the simulator with random requests and a reset
about every 20,000 cycles. The run fails if fewer than 1,000 cells are walked
back, fewer than 100 last copies are seen or fewer than 10 full rounds of
``c_round`` are made. In seeds 1 to 3 the buffer harness made 1,235, 1,155 and
1,174 rounds, with every ``s_inv_*`` invariant of the walker and buffer
harnesses holding.

The spare invariant of admission (``a_spare_cover``, the free list holds every
unused reserve and every cell owed to a writer's store) and ``a_pool_bound``
are in no proof (section 4.8). They are checked by the buffer unit cases
``reserve_all`` and ``sof_storm``.

The queue harness (``zt_qm_order_fv``) proves the order of frames within the
egress queues of admission (``zt_qm_adm``) by k-induction at depth 3.
Admission is built at 8 cells (NUM_CELLS), so each next-frame RAM and the
status RAM hold 8 entries, and the harness commits and pops frames on the four
queues of ports 0 and 1 and classes 0 and 1. The proof cuts admission's commit
nets and ties them to the harness's inputs, so the decision unit, the reserves
and the pool drop out of the model, and the simulation forces the same nets.
The flag of a commit whose frame may be shown at once as the head of an empty
queue (the head bypass) is a free input of the proof, so any such frame can be
popped straight through. The simulation holds that flag low, because a head
shown by the bypass must belong to a frame that a writer still holds, and the
harness has no writer. No status is written, so every other new head becomes
valid through a status read.

The harness bounds its inputs by assumptions (``m_*``), which the simulator
checks as assertions. They are the guarantees of the rest of the buffer
(Zanzibar-TSN interface, section 4.6). A decision is committed at most once in
three cycles, with or without copies, and a copy goes to a port only while no
queue of that port holds its id and the port is not still reading the next
frame of that id. A reader pops only a valid head, and a port at most once in
three cycles, as the selection grants it. Admission's own assertions on the
next-frame reads (``a_one_pop_read``, ``a_next_write_gap``,
``a_next_read_wait`` and ``a_pop_gap``) run in the simulation at the highest
rates these rules allow.

The harness keeps each of the four queues as a FIFO of frame ids. Two
different frames A and B and one of the four queues are picked from free
inputs at each reset, and B is behind A when it was committed to that queue
while A was in it. The properties are listed in the following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_pop_head              Every frame popped from a queue is the first of its FIFO, or the
                        frame committed in that cycle when it is popped straight through
                        an empty queue
a_count                 Each queue's frame count equals the length of its FIFO
a_order                 B never leaves the queue while A, committed before it, is still
                        in it
======================  ==================================================================

The invariants of the following table tie admission's queue state to the
FIFOs. The induction proves them as assertions, and the simulation checks the
first three as ``s_inv``.

======================  ==================================================================
Invariant               Statement
======================  ==================================================================
a_inv_queue             The ids of each FIFO are distinct, the tail register holds the
                        last, and each id but the last is linked in its port's next-frame
                        RAM to the one after it. The head register holds the first id,
                        unless the queue waits for a next-frame read (H_WAIT). Then it
                        holds the frame just popped, whose link is the first id, and the
                        read is pending at that frame or returns that link.
a_inv_port              A port has one next-frame read in flight at most, for its one
                        queue in H_WAIT, the frame just popped is in no queue of the
                        port, no id is in two queues of the port, and the read lies
                        within the pop and commit gaps that the assumptions allow
a_inv_tag               While B is behind A, A comes before B in the picked FIFO
a_inv_gap               The gap counters of the record are in range
======================  ==================================================================

Frame ids are only addresses to this logic, and every queue and port runs the
same logic, so 8 cells and four queues reach each case of it: a pop and a
commit to one queue in the same cycle, a commit to the other class of a port
while its next-frame read waits, a copy to both ports and a frame popped
straight through. The 61 other queues are in the model but take no commits or
pops, so the host queue, whose class is ignored, is not checked. The covers
are listed in the following table with the step at which each is first
reached.

==========  ====  ==================================================================
Cover       Step  Behaviour
==========  ====  ==================================================================
c_through   2     A frame of the picked queue popped straight through the bypass
c_three     9     The picked queue holds three frames
c_order     11    B leaves right after A
==========  ====  ==================================================================

The induction closes because the record holds the whole FIFO of each queue
and the link of every queued frame. A bounded run of the earlier harness,
whose record held the tagged pair alone, had checked 9 steps after 632 s. The
simulation resets the harness about every 2,000 cycles and fails if fewer than
20 pairs leave in order (``c_order``). Seeds 1 to 3 saw 151, 157 and 157 in
``make formal-sim`` on revision 2b83f71. Cells within a frame are not part of
this harness. Their order is proved for the walker (``a_walk_order``) and not
for the readers, which follow the same links.

The bank harness (``zt_qm_bank_fv``) proves the wait bound of one cell buffer
bank (``zt_qm_bank``) by k-induction at depth 2, at the full size of 18
requesters. Requests come from free inputs, and each requester holds its
request unchanged until it is granted (the bank's ``a_req_stable``), and a
reader never writes. One requester is picked at reset from a free input, and
the harness counts the cycles its request has waited. The bank's RAM output is
not read, so the RAM drops out of the model. The properties are listed in the
following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_wait_bound            A request of the picked requester has waited at most
                        WAIT_BOUND = AGE_LIMIT + NUM_REQ - 1 = 23 cycles
a_one_grant             At most one request is granted in a cycle
a_grant_req             Only a request at this bank is granted
a_grant_served          A bank with a request grants one
a_inv_state             The picked requester's wait counter equals the record, is not
                        zero exactly while it waits and is at most 23
a_inv_order             The waiting flags equal the record, and the age matrix orders the
                        waiting requests strictly, totally and transitively
a_inv_ahead             Once the picked request has waited AGE_LIMIT cycles, its wait
                        and the number of waiting requests older than it add up to at
                        most 23
======================  ==================================================================

The last three are the invariants of the induction. Once the picked request
has waited AGE_LIMIT cycles no first read passes it, so every cycle grants a
request older than it, whatever the other requesters have waited, and their
wait counters are left free. The requester is picked freely, so the bound holds
for each of the 18. The covers and the witness are listed in the following
table with the step at which each is first reached.

================  ====  ==============================================================
Cover             Step  Behaviour
================  ====  ==============================================================
c_first_passes    3     A first read granted while an older request waits
c_aged            8     A waiting request granted ahead of a first read, because a
                        request has waited AGE_LIMIT cycles
w_long_wait       24    A request granted after 22 cycles (witness, guided)
================  ====  ==============================================================

The witness is searched under a guide in which every requester asks for the
bank in every cycle and only requester 0 reads first words, and every trace
found under it is also a trace of the free inputs. The longest wait reached is
22 cycles, one short of WAIT_BOUND. The requester that passes a request is not
waiting, so at most 16 requests can be ahead of one that was passed. The proof
shows the bound of 23 and not that 22 is the largest wait. The simulation
sends all 18 requests to one bank in bursts, with one requester reading first
words, and fails if fewer than 100,000 grants are made or no wait reaches 20
cycles. Seeds 1 to 3 made about 150,000 grants each and reached 22 cycles in
``make formal-sim`` on revision 2b83f71. An earlier induction that tied every
requester's wait counter to the record and bounded each by its own count of
older requests also passed, in 382 s of process time, and one that stated the
age order through the wait counters instead of transitivity had not finished
after 10 minutes.

4.3 Transmission selection
--------------------------

The selection harness (``zt_gcl_sel_fv``) drives one port's selection with
every input free: gate states, open times, queue and local heads, the
configuration, the lane's request and the transmit beats. The shaper credit and
the flag of a shaped frame still on the wire are read from the selection's own
registers, so each property holds for any credit value. No assumption is made.
A class is taken as allowed when it has a head frame, its gate is open,
STATUS.BUSY is clear, its shaper (unless the head is the local frame) holds a
credit at or above zero with no frame of its own still being sent
(section 8.7), and its guard band holds by
the rule of the Zanzibar-TSN interface, section 8.5, which the harness computes
on its own. The properties are listed in the following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_progress              While the lane asks and a class is allowed, a grant is shown
                        within 3 cycles (at most 2 cycles without one)
a_grant_top             A grant names the highest class allowed in the cycle before it
a_grant_asked           A grant follows a cycle in which the lane asked
======================  ==================================================================

The 3 cycles are the grant one cycle after the request and the two blocked
cycles after each grant (section 8.6). A queued frame whose gate is open and
that passes its guard band is therefore granted within 3 cycles when its class
is the highest one allowed. The bound holds for the highest allowed class
only, because strict priority lets higher classes hold a lower one back
without limit. The grant is the start as far as selection goes. The frame's
first beat at the MAC is not part of this harness. The covers are listed in
the following table.

==============  ====  ===============================================================
Cover           Step  Behaviour
==============  ====  ===============================================================
c_band_exact    3     A frame granted whose guard band fits its open time exactly
c_lower_passes  3     A lower class granted while a higher one waits for its window
c_local         3     The local frame granted
c_wait_bound    6     A grant after the longest wait that a_progress allows
==============  ====  ===============================================================

4.4 Decision queue of a parser lane
-----------------------------------

The decision harness (``zt_parse_dec_fv``) drives one lane's decision queue
with free records, lookup answers, two-step answers and the arbiter's picks.
A pick comes in a free cycle other than that of a taken pulse, and its taken
pulse follows in the next cycle, when the lane pops. The queue has four places, three pending slots and the output register. The
records are masked to what a lane can present: a frame is offered only while a
place is free, that is while fewer than three frames wait behind the output
register or while the oldest of them forms in that cycle, which the waits of
the Zanzibar-TSN interface, section 4.9, guarantee. One lookup and one
two-step lookup are out at a time, and each frame carries its trigger number
as its id. The properties are listed in the following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_dec_in_order          The decision offered carries the id of the oldest frame not yet
                        popped, so decisions leave in frame order, none is skipped and
                        none is matched to another frame
a_taken_offered         The taken pulse finds the decision that was picked still offered
a_dec_in_flight         A decision is offered only for a frame in flight
a_flight_count          The frames in flight are exactly those triggered and not popped
a_flight_held           The queue and the output register hold every frame in flight
a_flight_bound          At most four frames are in flight
a_slot_free             A frame offered finds a free place (the unit's own a_slot_free)
a_ts_out                One entry waits for a two-step answer exactly while one is out
a_slot_id               Each slot holds the frame that follows the one before it
a_slot_packed           Slots are filled from slot 0
======================  ==================================================================

The proof is unbounded, by k-induction at depth 12, and the cover task runs 24
steps. The covers are listed in the following table.

=================  ====  ============================================================
Cover              Step  Behaviour
=================  ====  ============================================================
c_two_step         4     A two-step answer for the second slot
c_queue_full       6     A decision popped with all four places in use
c_full_turn        6     A frame offered to the full queue in the cycle in which its
                         oldest decision is popped
c_full_drained     12    After all four places were in use, the last decision popped
                         with no frame behind it
c_lookup_wait      13    A full queue whose oldest pending frame waited for its
                         lookup, drained to one frame
=================  ====  ============================================================

4.5 Round-robin pick and decision arbiter
-----------------------------------------

The round-robin harness (``zt_fdb_rr_fv``) checks the pick of nine requesters
with urgent requests first. A grant is one-hot, requested and a candidate, and
a candidate waits fewer than nine picks. The proof is unbounded, by k-induction
at depth 20. The cover ``c_urgent_first`` (step 2) passes a waiting request
with an urgent one, and ``c_longest_wait`` (step 10) grants a requester after
eight lost picks, the longest wait the bound allows.

The arbiter harness (``zt_fdb_arb_fv``) drives the decision arbiter of the
forwarding table with nine lanes. Each lane offers a decision from free inputs
and holds it, with its urgency, until its taken pulse, which comes in the
cycle after the take. The lane pops on the pulse and may offer its next
decision in the cycle after it, as a parser lane does. Each decision carries
its lane as its ingress port and the count of its lane's decisions popped
before it as its id. Admission takes
one decision at most every three cycles and may hold for any number of cycles,
as the Zanzibar-TSN interface, section 4.9, describes. One lane, chosen by a
free value at reset, is followed: the harness counts the decisions of other
lanes taken while it waits and the cycles it waits, less the cycles in which
admission held a decision. The properties are listed in the following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_lane_pass             A waiting lane sees at most 16 decisions of other lanes taken
                        ahead of it
a_lane_wait             A waiting lane is taken within 49 cycles of the first cycle in
                        which it offers, plus one cycle for each cycle of a hold
a_round_once            Within a round no lane is taken twice
a_urgent_first          Within a round an urgent lane is never passed over for one that
                        is not urgent
a_take_one              At most one lane is taken in a cycle, and only one that offers a
                        decision not yet taken
a_taken_pulse           The taken pulse comes in the cycle after the take, for the lane
                        taken alone, while that lane still offers the decision
a_out_order             The decision offered to admission is the oldest one of its lane
                        not yet admitted, so each lane's decisions leave in order, none
                        is lost or repeated and none carries another lane
======================  ==================================================================

The invariants ``a_skid_order``, ``a_lane_count``, ``a_pass_served``,
``a_pass_open``, ``a_wait_pace`` and ``a_fresh_skid`` carry the induction. A lane that has already been served in
the current round sees at most the lanes still open in it and then one whole
round, eight and eight. Each take costs at most three cycles, because the
arbiter takes from the lanes only while its skid entry is free. A lane that
meets all sixteen was served alone in its round and offers again two cycles
after that take at the earliest, when admission's gap of three cycles has run
out, so the first decision ahead costs it at most one cycle, and the fifteen
others and its own take at most three each: 1 + 15 × 3 + 3 = 49. The 49 cycles lie
within the 51 that section 4.9 counts for the sixteen decisions and the
lane's own. The proof is unbounded, by
k-induction at depth 8.

The covers ``c_urgent_pass`` (step 3, an urgent lane taken while a lane that
is not urgent waits), ``c_lane_twice`` (step 6, two decisions of one lane in
the output and skid registers, the older one admitted) and ``c_served_alone``
(step 7, a lane served alone in its round that offers again behind a full skid
entry) run as a cover task of 12 steps. The worst case runs as the witness ``w_worst``, in which lane 0 is taken
after exactly 16 decisions of other lanes and 49 cycles of waiting, reached at
step 56 of a 60-step search with admission free of holds. Both bounds are
therefore reached. The simulation of the harness reports the most decisions
ahead and the longest wait of the lane it follows (16 and 49 in seed 1).

4.6 Ended frames of a stream filter lane
----------------------------------------

The stream filter keeps, for each lane, the frames that have ended before their
decision, oldest first, in ENDED_SLOTS (4) slots. The harness (``zt_psf_dec_fv``)
instantiates the whole of ``zt_psf`` and checks one lane (LANE) against its own
record of the lane: the frame being received, its length in bytes and whether it
has been decided, and the lengths of the ended frames that wait. The proof runs
once for each of the nine lanes (``proof`` for lane 0 and ``proof_lane1`` to
``proof_lane8``), with the other lanes free in each run.

The free inputs are masked to what a lane can present. A beat of the lane starts a
frame exactly when none is open. A decision of the lane comes only while an ended
frame waits or the frame being received is undecided, so decisions come in
frame order and none is given to a frame shorter than MIN_FRAME that was not
kept. An undecided frame of MIN_FRAME bytes or more never ends while four ended
frames wait, unless the oldest is decided in the same cycle. This is the bound
of the parser's decisions of one lane (Zanzibar-TSN interface, section 4.9). The
filter, meter, stream gate, counter and register units are cut at their outputs
for the proof, so their answers (stream handle match, meter view, gate states,
the counter queue's full flag and the end of initialization) are free on every
step. The properties are listed in the following table.

======================  ==================================================================
Property                Statement
======================  ==================================================================
a_ended_held            The slots in use are exactly those of the record, packed from
                        slot 0, so no ended frame is lost or added
a_ended_len             Each slot in use holds the length of its frame in the record,
                        oldest in slot 0
a_dec_oldest            A decision of the lane while ended frames wait is applied to the
                        oldest one, with that frame's length
a_dec_current           A decision of the lane while none waits is applied to the frame
                        being received, with its length so far
a_ended_bound           No ended frame is added to a full queue unless one leaves in the
                        same cycle
a_lane_state            The lane's frame flag, length and decided flag match the record
a_count_range           The record counts at most ENDED_SLOTS frames, which the induction
                        needs
======================  ==================================================================

The proof is unbounded, by k-induction at depth 4, on every lane. The covers
are listed in the following table, with the steps at which they are first
reached on lane 0.

===============  ====  ==============================================================
Cover            Step  Behaviour
===============  ====  ==============================================================
c_kept           34    One ended frame waits for its decision
c_full           130   Four ended frames wait, the queue's depth
c_full_turn      161   At depth 4, the oldest frame is decided in the cycle in which
                       another one ends (make formal-full)
c_drained        134   After the queue was full, the last waiting frame is decided
===============  ====  ==============================================================

``make formal`` runs the nine proofs and ``c_drained`` as the witness
``w_drained`` on lane 0 (``witness``) and on lane 8, the host lane
(``witness_lane8``), in a search of 136 steps. At four slots the witness is
reached at step 134, and its trace passes through ``c_kept`` and ``c_full``.
``make formal-full`` runs the four covers on lane 0 at 164 steps
(``psf_dec.deep_cover``). At four slots that search reached all four covers
by step 161 in 857 s (502 s of process time), within its time-out of 30
minutes, and the task passed when run alone with its make target. The witness and cover searches are
guided along frames of exactly MIN_FRAME bytes on the lane, with decisions of
that lane only once the queue is full. A frame of MIN_FRAME bytes takes 32
beats, so no trace fills the queue sooner. Lanes 1 to 7 have no witness of
their own. The lanes are built by one loop, in which the lane number only
selects the lane's beats, the decisions whose ingress port it is and its own
registers, so the traces of lanes 0 and 8 carry over to them with the lane
number changed.

The proof does not cover the decision itself (the drop, the class and the
counter events), the end checks of a frame decided before its end (``arm_r``),
the charges to the meters or any unit behind the cut. The per-lane bound is
taken from the parser and is not proven here, and the parser's decision queue
proof (section 4.4) offers a frame only while a place is free, so a frame that
the parser meets with a full queue is covered by neither proof. The waits that
keep both queues from filling are the arithmetic of the Zanzibar-TSN interface,
section 4.9, whose arbiter term is proven in section 4.5. In the simulation the full
filter runs with its units, decisions carry no stream handle, lane 0 alone
receives frames of 1 to about 80 beats, and decisions are held back in spells
so that the queue fills. The run fails if fewer than 300 decisions of ended
frames are seen or the queue fills fewer than 50 times.

4.7 Slot load of the stream filter
----------------------------------

A slot that a lookup answer loads must hold its filter and its meter copy at
most LOAD_CYCLES (6) cycles after the answer (Zanzibar-TSN interface, section
4.9). The harness (``zt_psf_load_fv``) wires ``zt_psf_filter`` and
``zt_psf_meter``, with the meter's load queue, as ``zt_psf`` does, at their
full size of nine lanes of four slots, 256 filters and 256 meters. For each slot
it counts the cycles in which the slot is used and not ready, as
``a_load_bound`` does in ``zt_psf``. The read data of the filter and meter RAMs,
the buckets, rates, stamps and ages are cut, so the bound holds whatever the
tables hold, and the proof does not check the meter arithmetic. Both units
start with their tables cleared, because clearing them takes 256 cycles.

The free inputs are masked to what the unit is given. The forwarding table
answers at most one lookup a cycle, and a lane's answers come at least 12
cycles apart, because a lane has one lookup out at a time and asks with the
beat that completes byte 18 of frames that start at least 12 cycles apart. A
table command comes only when none is pending, and a charge never comes to a
full charge queue (``a_charge_room`` in the simulation). No decision loads a
slot, because a decision loads one only for a stream that its lane was never
answered. Pins, cancels, charges and commands are otherwise free. The property
and covers are listed in the following table, with the steps at which the
covers are first reached.

==================  ====  =========================================================
Property or cover   Step  Statement or behaviour
==================  ====  =========================================================
a_load_bound              A used slot is ready at most 6 cycles after the answer
                          that loaded it, on each of the 36 slots
c_load_longest      11    A load waits its longest, on slot 0 and on slot 35
c_fwd_s1            6     A fetch takes the row of a charge of its meter written
                          while the fetch is in stage 1
c_fwd_s2            6     The same in stage 2, for the staged copy of a filter
                          write
==================  ====  =========================================================

The proof is bounded at 14 steps from reset, past the last cover at step 11. A
load that breaks the bound shows it 7 steps after its answer, so the proof
covers the loads answered in the first 6 steps after reset, with up to five
loads ahead of each in the queue, and says nothing of later loads. At 12 steps
it missed the fault of section 4.9 that drops the write hold in the cycle of a
lookup answer, whose trace needs 14. On revision dc03ebd the proof took 100 s of
process time (299 s of wall time) in ``make formal-psf_load.proof`` on the
shared machine, and the cover task 29 s (83 s). An induction at depth 12 failed
its induction step from a state that no trace reaches, because the harness has
no invariants that tie the slots, the load queue and the meter pipeline
together, and they were not written.

4.8 Open items
--------------

The following are not proven, and are listed with their reasons.

* The spare invariant of the buffer (``a_spare_cover``: the free list holds at
  least the unused reserves of all queues and the cells owed to the writers'
  stores) and the pool bound (``a_pool_bound``) have no proof.
* The pool bound did not hold when a RESERVE was lowered while a decision
  for its queue was in stage 1 or 2 of admission. The copy was admitted with
  the draw taken against the higher reserve, so its charge grew beyond its
  draw, and six cycles later the free count of the pool showed room that was
  not there. The pool harness (``zt_qm_pool_fv``, 16 cells, ports 0 and 1,
  classes 0 and 1) found it, its induction failing on the stage 2 invariant,
  and a directed simulation of admission broke ``a_pool_bound`` at 16 and at
  2,048 cells. The reserve in force is now held while a decision is in its
  cycles c − 1 and c (interface specification, section 4.6), and the
  admission test ``tb_qm_adm`` (section 3) fails on the earlier RTL and passes.
  The induction of the harness with the lowering held off was stopped
  unfinished at depth 4 after 10 minutes, so the bound is still in no proof,
  and the formal target lists its job as not run. Its cover task reaches a
  pool drawn to zero (``c_pool_empty``) and a scheduled queue charged up to
  its reserve while another queue holds pool cells (``c_reserve_full``), both
  at step 9, in 48 s.
* The spare invariant also needs the free list, the writers' owed counts and
  the walker's release of charges, and admission and its units are still
  built for the 65 queues and nine ports of the package, with no parameter for
  fewer. Its harness is not written.
* Only lane 0 of the stream filter is checked, with the filter's units cut
  (section 4.6).
* The slot load bound of the stream filter is proven only to 14 steps from
  reset, and its harness does not run in ``make formal-sim`` (section 4.7).
* The meter data that a fetch takes from a charge in flight is cut from the
  slot load proof, and no unit case of the stream filter testbench fails when
  the stage 1 forwarding is removed (cases churn, runt_churn, meters,
  alternate and host_lookup, seed 1). Its correctness rests on reading and on
  the cases that pass with it.
* The order of frames in the host queue, and in the queues of ports 2 to 7 and
  classes 2 to 7, which the queue harness does not drive (section 4.2).
* The properties of the walker and buffer harnesses at more than 8 cells, with
  chains of three or four cells or with a job FIFO deeper than two entries,
  which only the simulation checks (section 4.2), and the FIFO's busy bound of
  32 cycles, as given in section 4.1.
* A frame offered to a full decision queue of a parser lane is kept from the
  queue by the harness, so the proof says nothing about such a frame.
* The staged words of a buffer writer are bounded only while no word waits
  behind a word of the frame before at its bank (section 4.9). Across frame
  boundaries the per-access bound of a bank does not bound the stage, and the
  witness ``qm_stage.deep_witness`` fills it. The buffer case ``bank_lag``
  with ``+lag_hold=21`` fails ``a_stage_room`` and is a known issue kept out
  of the unit list. The egress reader still asks for one word at a time.

4.9 Deliberate test bugs
------------------------

Each proof was checked against one-line faults planted by hand in a copy of the
tree. These are deliberate test bugs, never part of the design. The following
table gives each fault and the outcome of its proof or of the simulation.

==================  ===================================================  ==========================
Proof               Fault                                                Outcome
==================  ===================================================  ==========================
zt_qm_free_fv       A pair grant drops one cell from the pop buffer      a_alloc_free, step 6
zt_qm_free_fv       A returned cell is stored at the accumulator count   a_free_or_owned, step 8
                    from before the same cycle's grant
zt_qm_walk_fv       The walker returns the fetched link, not its cell    a_walk_ret, step 4
zt_qm_walk_fv       The walker keeps its cell instead of the next one    a_walk_ret, step 8
zt_qm_walk_fv       o_last is raised when two copies are left            a_last_copy, step 6
zt_qm_buf_fv        o_free_count leaves out the word on its way from     a_free_count, step 4
                    the RAM
zt_qm_buf_fv        The walker keeps its cell instead of the next one    a_walk_ret, a_walk_order
                                                                         and s_walk_order in
                                                                         make formal-sim, seed 1
zt_gcl_sel_fv       The blocking after a grant never ends                a_progress, step 7
zt_gcl_sel_fv       The guard band refuses a frame that fits exactly     a_grant_top, step 3
zt_qm_free_fv       A RAM word is written with its last cell replaced    a_free_or_owned, induction
                    by its first                                         step
zt_qm_walk_fv       The walker keeps its cell instead of the next one    a_walk_ret and a_inv_walk,
                                                                         induction step
zt_qm_buf_fv        The egress count is written back without the         a_inv_ecnt, induction step
                    decrement
zt_psf_dec_fv       The end of a frame decided before it is still kept   a_ended_held, induction
                                                                         step
zt_psf_dec_fv       The slot lengths are not shifted when the oldest     a_ended_len (slot 1),
                    ended frame is decided                               induction step
zt_psf_load_fv      No write hold in the cycle of a lookup answer        a_load_bound, step 13
zt_fdb_arb_fv       A lane is not left out of the pick in the cycle of   a_take_one, step 4
                    its taken pulse
zt_parse_dec_fv     The taken pulse does not free the output register    a_slot_free, step 6
zt_qm_order_fv      A next-frame link is written at the head of its      a_inv_queue, induction
                    queue instead of its tail                            step, and step 9 bounded,
                                                                         a_pop_head and a_order
                                                                         step 13 bounded without
                                                                         the invariants
zt_qm_bank_fv       A first read may pass at any wait, with the age      a_inv_ahead step 10, and
                    limit left out                                       a_wait_bound step 26
                                                                         without the invariants,
                                                                         bounded and guided
==================  ===================================================  ==========================

The rows of zt_qm_free_fv, zt_qm_walk_fv, zt_qm_buf_fv and zt_gcl_sel_fv that
give a step were run on an earlier revision of their harnesses, when the buffer
proofs were bounded at 7 to 9 steps, and without the covers, and were not run
again. The three buffer rows that end in an induction step were run against
the inductions of this revision at the sizes of section 4.2, and each proof
ended undecided, which fails ``make formal``. Both faults of zt_psf_dec_fv need
more than the 4 steps of the base case to show, so the proof ends undecided
with a failed induction step, which fails ``make formal``.

The row of zt_qm_order_fv was run on revision 2b83f71 and the row of
zt_qm_bank_fv on revision 57ca730. The order fault was run against the
induction, which ended undecided with a failed induction step, and in bounded
runs of abc bmc3 with every assertion and with the invariants removed. The
bank fault was run in bounded runs of abc bmc3 under the witness guide of
section 4.2, with every assertion and with the invariants removed, and not
against the induction.

4.10 Staged words of a buffer writer
------------------------------------

The stage harness (``zt_qm_stage_fv``) drives the stage of one ingress writer
with the words of one lane and four banks. A full word follows the word or
frame end before it by at least eight cycles, a frame's last word may follow
the word before it in the next cycle, a runt has at most three words before
its last beat and every other frame at least four. Each bank grants only what
is asked and grants a request by the cycle in which it has waited 23 cycles
(WAIT_BOUND), and at any cycle before that. The link into a cell is taken as
written before the cell's first word is staged, and data and cell addresses
are left at zero.

The proof (``qm_stage.proof``) also assumes that no word is staged while an
earlier word of the writer still waits at its bank, which the interface
specification, section 4.6.1, gives as the case of a single frame. It checks
``a_stage_room``, the wait bound of every bank and that the stage holds at
most four words (``a_four_words``), by bounded model check to 40 steps. An
induction at depth 30 failed on ``a_four_words`` from an unreachable state,
because the harness has no invariant that ties the ages of the staged words
to the lane's spacing, so the proof is bounded. The covers are reached in the
cover tasks at the steps of the following table.

==============  ======  ============  ==========================================
Cover           Step    Task          Behaviour
==============  ======  ============  ==========================================
c_behind        4       cover_behind  A word staged behind an earlier word of
                                      the writer at its bank
c_out_of_order  11      cover         A word granted while an older one waits
c_wait_bound    26      cover         A grant after the full wait of 23 cycles
c_four_words    28      cover         Four words staged
==============  ======  ============  ==========================================

The witness (``qm_stage.deep_witness``) takes away that assumption and follows
frames of 65 bytes at the least gap in the harness, with every access granted
at the bound. Word 4 of each frame and word 0 of the next share a bank, and
the stage fills at step 109 (``w_stage_full``).

The following table gives the runs of each task's make target on revision
ccc094a, whose stage and harness are those of a33366d and whose package
adds only a constant of the reader, with the process times that sby reports. The stage harness is not
part of ``make formal-sim``.

===========================  ==========  ==============  =====================
Task                         Result      Process (s)     Reached
===========================  ==========  ==============  =====================
qm_stage.proof               PASS        66              40 steps
qm_stage.cover               PASS        132             3 covers by step 28
qm_stage.cover_behind        PASS        121             4 covers by step 28
qm_stage.deep_witness        PASS        28              ``w_stage_full``,
                                                         step 109
===========================  ==========  ==============  =====================

The buffer case ``bank_lag`` (section 3) was run in the simulator with ``make
sim-unit-qm`` and on its own with the lag set by plusarg. The following table
gives the results. Revision cfe1e8e holds the stage that asks for its head
word only, and c9ac8a2 the new stage.

==========  =========  ========  ===========  ==============  ======================
Revision    Lag hold   Staged    Wait most    Wait mean       Result
==========  =========  ========  ===========  ==============  ======================
cfe1e8e     20         3         20           20              FAIL, ``a_stage_room``
                                                              and 60 frames of lane
                                                              7 with wrong bytes
c9ac8a2     20         4         20           20              PASS
c9ac8a2     21         7         28           21              FAIL, ``a_stage_room``
c9ac8a2     23         7         27           23              FAIL, ``a_stage_room``
==========  =========  ========  ===========  ==============  ======================

Waits are in cycles from the request shown by the stage to its grant, over
the accesses of lane 7's writer. With a hold of 21 or more the bank's own
arbitration lengthens some waits past 23 cycles, so those runs go beyond the
bound, and the witness above shows the same fill within it.

5 Cover points
==============

5.1 Sampling
------------

The cover points sit in ``dv/tb/zt_tb_cover.sv`` and see only what the
testbench drives, monitors and reads. Each frame handed to a PHY driver is
parsed by the cover class and sampled with the TC_MODE value last written. Each
frame that a PHY monitor sees leave is compared with the last change time read
from the gate registers of its port, with the ToD taken from the last read of
TOD_NS and TOD_SEC. Every APB access is sampled after it completes, so a counter
point is hit when a test reads that counter as non-zero and a register point
when the test reads or writes that register. The guard band point is sampled
by the window monitor of the gate tests, from the frame times at the pins and
the gate lists written. The reset points are sampled from
the reset, valid and select signals of the testbench itself. No point reads a
signal inside the design.

Every point is a plain coverpoint or a plain cross, so that Verilator
(``--coverage-user``) records it. ``make coverage`` merges the data of every
test, prints the count of each point with ``dv/scripts/cover_points.py`` and
fails if a point is never hit, unless ``dv/cover_known_miss.tsv`` lists it with
its reason. The same covergroups run in the simulator, which writes no
coverage data, so the counts come from Verilator alone.

5.2 Points
----------

The points are listed in the following table. Each group counts in its own
covergroup, a point is named as ``make coverage`` prints it, and the last
column names the test written for the case.

===================================  =========================================================  ====================
Point                                Hit when                                                   Test
===================================  =========================================================  ====================
cg_event.x_event (64 bins)           An event message (Sync, Delay_Req, Pdelay_Req,             See 5.3
                                     Pdelay_Resp) over L2, VLAN, IPv4 or IPv6 is sent to a
                                     port with TC_MODE in E2E or P2P and one-step or
                                     two-step
cg_parse.cp_kind.ptp_event           A PTP event message is sent                                tc_modes
cg_parse.cp_kind.ptp_general         A PTP general message is sent                              tc_modes
cg_parse.cp_kind.other_type          A frame of another EtherType is sent                       fwd_basic
cg_parse.cp_kind.other_ip            An IP frame that is not UDP to port 319 or 320 is sent     tc_modes
cg_parse.cp_kind.ipv6_ext            An IPv6 frame with an extension header is sent             tc_modes
cg_parse.cp_kind.ipv4_options        PTP over IPv4 with options is sent                         tc_modes
cg_parse.cp_kind.ptp_version         A PTP message of a version other than 2 is sent            tc_modes
cg_parse.cp_kind.ipv6_no_room        An IPv6 event message without room for the two             tc_modes
                                     compensation bytes is sent
cg_parse.cp_kind.uncorrected         PTP_UNCORRECTED is read non-zero                           tc_modes
cg_mac.cp_kind.fcs                   RX_FCS is read non-zero                                    errors
cg_mac.cp_kind.runt                  RX_RUNT is read non-zero                                   errors
cg_mac.cp_kind.jabber                RX_JABBER is read non-zero                                 errors
cg_mac.cp_kind.phy                   RX_PHY is read non-zero                                    errors
cg_mac.cp_kind.rx_reset              RX_RESET is read non-zero                                  reset_rx
cg_two_step.cp_kind.set_full         TS_SET_FULL is read non-zero                               ts_aging
cg_two_step.cp_kind.aged             TS_AGED is read non-zero                                   ts_aging
cg_two_step.cp_kind.miss             TS_MISS is read non-zero                                   ts_mcast_miss
cg_gcl.cp_kind.at_base               A change time read back equals the admin base time         gcl_cte
cg_gcl.cp_kind.after_base            A change time read back lies after the admin base time     gcl_base_past
cg_gcl.cp_kind.mid_frame             A frame on the port is on the wire at its change time      gcl_swap_mid_frame
cg_gcl.cp_kind.extension             A change time is read back for a change with a non-zero    gcl_cte
                                     ADMIN_CYCLE_EXT
cg_gcl.cp_kind.tod_set_pending       TIME_CMD is written while a change is pending              gcl_tod_set
cg_gcl.cp_kind.guard_band            The window monitor sees a frame wait, on an idle port      gb_hold
                                     without a shaper, through a whole open window of its
                                     class of at least 200 ns that began 1 us or more after
                                     its decision
cg_gcl.cp_kind.refused               A write of CTRL.CHANGE completes with PSLVERR              gb_hold
cg_buffer.cp_kind.pool_full          DROP_NO_CELL is read non-zero on a port whose classes      mcast_reserve
                                     all have the full LIMIT
cg_buffer.cp_kind.queue_full         DROP_NO_CELL is read non-zero on a port with a class       gcl_swap_mid_frame
                                     LIMIT below 2,047 cells
cg_buffer.cp_kind.reserve            DROP_NO_CELL is read non-zero while a queue has a          mcast_reserve
                                     RESERVE
cg_psf.cp_kind.match                 A filter's MATCHING is read non-zero                       psf_filter
cg_psf.cp_kind.sdu_pass              A filter's PASSING_SDU is read non-zero                    psf_filter
cg_psf.cp_kind.sdu_drop              NOT_PASSING_SDU or DROP_SDU is read non-zero               psf_oversize
cg_psf.cp_kind.blocked               A BLOCKED word is read non-zero                            psf_filter
cg_psf.cp_kind.gate_open             A filter's PASSING is read non-zero                        psf_filter
cg_psf.cp_kind.gate_closed           NOT_PASSING or DROP_SGATE is read non-zero                 psf_filter
cg_psf.cp_kind.gate_ipv              PASSING is read non-zero after a non-zero IPV was written  psf_ipv
cg_psf.cp_kind.meter_pass            PASSING_SDU is read non-zero on a filter with its meter    psf_meter_pass
                                     enabled
cg_psf.cp_kind.meter_red             A filter's RED is read non-zero                            psf_meter
cg_psf.cp_kind.meter_drop            DROP_METER is read non-zero                                psf_meter
cg_reset.cp_kind.core_mid_traffic    i_rst_n is released after an assertion that came within    reset_core
                                     16 cycles of traffic on any port or that a port was busy
                                     during, with no receive reset asserted
cg_reset.cp_kind.rx_mid_frame        The receive reset of one port alone falls while that       reset_rx
                                     port receives a frame
cg_reset.cp_kind.first_apb           The first APB access after such a core reset               reset_core
cg_reset.cp_kind.first_host          The first host transmit beat after such a core reset       reset_core
cg_reset.cp_kind.first_rx            The first frame on a port after such a receive reset       reset_rx
===================================  =========================================================  ====================

Each coverpoint of ``cg_event`` (message, encapsulation, mode and step) is also
reported alone. The mode of an event message is the one written before the
frame is handed to its driver, which can differ from the mode sampled at its
decision when a test writes TC_MODE while the frame waits in the driver.

5.3 Event messages
------------------

The bins of ``cg_event.x_event`` are named message, encapsulation, mode and
step, for example ``sync_x_ipv6_x_p2p_x_two_step``. The tests written to send
event messages are listed in the following table.

==================  ==============================================================
Test                Event messages
==================  ==============================================================
tc_modes            Sync and Delay_Req over L2, VLAN, IPv4 and IPv6, in E2E
                    one-step, E2E two-step and P2P one-step
tc_msg_cross        Every event message over every encapsulation in all four
                    modes, which hits every bin of the cross
ts_mcast_miss       Two-step Sync in E2E over every encapsulation
ts_aging            Two-step Sync in E2E over L2
psf_oversize        One-step Sync in E2E over IPv6
pdly_resp           Pdelay_Req and Pdelay_Resp from the ideal peer in P2P
pdly_init           Pdelay_Resp from the ideal responders in P2P
==================  ==============================================================

Delay_Req, Pdelay_Req and Pdelay_Resp are discarded or terminated in some modes
(Zanzibar-TSN interface, section 6.2), so their bins count frames sent, not
frames forwarded.


6 Measured results and findings
===============================

The figures of the README are measured by the tests and runs that this section
describes. It gives how each was run, the secondary figures behind it, and the
faults found on the way with their causes.

6.1 Frame path and transparent clock
------------------------------------

The shares are measured over a span of a few hundred frames, and the test
allows two frames of the class and one lower-class frame either way. The
latency figures are taken at the GMII pins from the first preamble byte in to
the first preamble byte out, without PHY latency. Under Verilator, whose PHY
clocks drift differently, ``latency_ct`` gave 919.8 ns on revision f6d9d27. The
stage probes of ``latency_ct`` give the cycles in the following table against
the plan, on revision 391fb55.

====================================  =====  ========  =======================
Stage                                 Plan   Measured  Make target
====================================  =====  ========  =======================
Receive preamble to first beat        8      10        make sim-run-latency_ct
First beat to decision                37     36        make sim-run-latency_ct
Decision to enqueue                   1      4         make sim-run-latency_ct
Enqueue to grant                      1      1         make sim-run-latency_ct
Grant to first read                   2      3         make sim-run-latency_ct
First read to transmit beat (lane)    2      3         make sim-run-latency_ct
Transmit beat to first preamble byte  2      1         make sim-run-latency_ct
Total                                 53     57        make sim-run-latency_ct
====================================  =====  ========  =======================

``chain_short`` runs at 4,096 cycles per Sync, 24 Syncs idle and 24 loaded in
each mode. ``chain_full`` runs at 128 Syncs per second (488,281 cycles per
Sync). Each switch starts warm, with its ADJ seeded from its clock's rate and
its ToD within 15 ns of the grandmaster, and then locks for 3 Syncs. The slave
offsets are taken over 4 Syncs idle and 4 Syncs under near-100% background
traffic both ways by default. The figures in the table were measured over 6
Syncs idle and 6 loaded (``CHAIN_MEASURE_SYNCS=6``), so each mean rests on 6
offsets. One mode at that span is 7.82 million cycles of two switches, which
took 44 wall minutes (E2E) and 56 wall minutes (P2P) in the simulator (2,965
and 2,329 cycles per wall second), with each mode in its own run on a machine
loaded by other work. An E2E run at the default span (5.86 million cycles) took
22 wall minutes on revision 69bf9a8 and gave 6.045 ns worst idle, 5.677 ns
worst loaded and a -5.002 ns shift, the same as on revision d85850f. Verilator
ran the same top at 367 cycles per CPU second with the earlier link model,
which lost frames (section 6.5, item 21), and at about 470 with the queued link, so the
long runs use the simulator. ``chain_short`` took 375 CPU seconds in the
simulator, build included, for 603,000 cycles. Lock from a cold start is
measured by ``servo_lock`` (section 6.2).

The two-step runs send their event messages in batches of eight from one
source per port and hold one of four source tokens until the batch's last
Follow_Up or Delay_Resp has left, which keeps the table within the load of no
refusal of the interface specification, section 9.3. ``ts_accuracy`` takes
1.35 million cycles (about 17 wall minutes in the simulator) and
``ts_accuracy_full`` 2.9 million (about 31). Before the batches their bursts
had filled the shared pool on revision 69bf9a8, and PTP copies of a class
without a reserve were refused, so the bursts toward the grandmaster port were
halved and each phase checks that no copy is refused for want of cells.
``tc_rollover`` ran 3.93 million cycles in 12 wall minutes.

6.2 Servo
---------

The whole switch, locked by its own servo to an ideal grandmaster from a cold
start at 128 Syncs per second (``servo_lock``, one case per run, 40 Syncs
each), gives the figures in the following table. Each loop update matched the
double-precision model within 4.3 ns. Each case ran alone on revision 69bf9a8
and passed with its capture check, which needs at least one captured frame of
the switch's own: 10 Delay_Req in each E2E case and 41 Pdelay_Req in each P2P
case. A case is 19.5 million cycles (E2E) or 19.8 million (P2P), and the four
runs, side by side on a machine loaded by other work, took 56, 43, 62 and 44
wall minutes. The P2P cases measure their link with the switch's own initiator,
one exchange a Sync interval. The exchanges run half an interval from the
Syncs, because a Pdelay_Resp and its Follow_Up on the grandmaster's line can
hold back a Sync's Follow_Up and with it the loop update. With the exchanges
near the Syncs, ``servo_lock_short`` missed its tracking check by 12.7 ns
against the model at its second P2P Sync. That cause is reasoned from the
testbench and was not traced in a waveform.

A run of all four cases in one run (``make sim-run-servo_lock``, revision
52d99fb, in the simulator) passed with its capture check (102 frames of the
switch's own), in 78.6 million cycles, 2,368 CPU seconds and 116 wall minutes.
It gives the figures in the following table. The measured offset stayed
within 4.41 ns of the clock offset in every case.

=================================  ==========  ===============================
Case in the four-case run          Target      Measured
=================================  ==========  ===============================
E2E, +100 ppm, +10 us              Sync 40,    lock from Sync 9, 0.843 ns at
                                   ±50 ns      Sync 40, at most 38.8 ns after
                                               lock
E2E, -100 ppm, -10 us              Sync 40,    lock from Sync 9, -2.611 ns at
                                   ±50 ns      Sync 40, at most 43.6 ns after
                                               lock
P2P, +100 ppm, -10 us              Sync 40,    lock from Sync 8, -4.280 ns at
                                   ±50 ns      Sync 40, at most 48.5 ns after
                                               lock
P2P, -100 ppm, +10 us              Sync 40,    lock from Sync 8, 3.181 ns at
                                   ±50 ns      Sync 40, at most 41.6 ns after
                                               lock
=================================  ==========  ===============================

6.3 Memories, synthesis and layout
----------------------------------

The RAM wrapper tiles every array over 4,096 bits with the kit's 1P macros by a
plan of least area (``rtl/sram/gen_plan.py``, which writes
``rtl/common/zt_ram_plan_pkg.sv``). Against the earlier rule of 64-bit macros
only, it gives the figures in the following table, from the typical-corner
Liberty areas (``python3 rtl/sram/gen_plan.py --report``).

===============================  ==================  ==================
Arrays                           64-bit macros only  Least-area plan
===============================  ==================  ==================
Arrays of the earlier design     35, 14.70 mm2       51, 10.30 mm2
Every array of this design       62, 17.56 mm2       87, 12.76 mm2
===============================  ==================  ==================

Synthesis of the whole design at the slow corner (1.08 V, 125 C) with ``make
synth`` took 335 s of process time and 4.5 GB on revision e8335fb, with four
threads. On revision 3868abb it took 488 s of wall time with three threads
on a machine shared with other runs, and its estimate of the layout, with
sized cells, wires and the clock tree, meets the core clock with 0.046 ns to
spare (section 6.5, item 40) and every receive clock, whose crossings are
bounded as below. The counter bank words of zt_csr are the one register array
without a reset, and they are read only once their written flag is set.
``make gls`` ran ``tc_modes`` on the netlist of revision 3868abb from unknown
state in 54,220 cycles and 422 s of wall time, with every control output known
after reset.

The units are laid out alone with the settings of ``syn/config.mk`` and the
constraints of ``syn/zt_unit.sdc``. The port delays of the constraints count
from the clock pin of one register of the unit in layout, so that every port
path starts with the unit's own clock tree at both corners, and from a virtual
clock without latency in synthesis. Before that change the hold repair of
zt_qm buffered 23,569 port paths at the fast corner. Every row of the
following table comes from one run of ``make synth`` and then ``make pnr`` on
a clean checkout of revision 3868abb, with two units at a time and three
threads each. Its layout and proof times are wall times on a machine shared
with other runs. The run left 20 GB in ``build`` once the databases of the
earlier layout steps were removed, and the layout of zt_qm takes 23 GB before
that removal.

The following table gives the further figures of each layout of the README.

=========  ===========  ===========  ==========  ===========  ===========
Unit       Utilization  Routed nets  Router DRC  Layout time  Proof time
=========  ===========  ===========  ==========  ===========  ===========
zt_tod     52.7%        18,430       0           61 s         150 s
zt_servo   53.6%        41,175       0           85 s         27 s
zt_mac     51.3%        15,977       0           68 s         8 s
zt_parse   56.6%        126,814      0           185 s        28 s
zt_fdb     43.6%        39,266       0           209 s        10 s
zt_psf     45.4%        172,607      0           496 s        3,028 s
zt_pdly    51.2%        202,897      0           346 s        72 s
zt_csr     51.7%        201,745      0           331 s        64 s
zt_gcl     46.0%        361,611      0           1,053 s      536 s
zt_corr    50.6%        296,511      0           833 s        84 s
zt_qm      33.5%        533,303      0           2,181 s      6,685 s
=========  ===========  ===========  ==========  ===========  ===========

zt_fdb keeps its pins off the edges that its macros line, because 146 pins
of ``i_dec`` placed between its macros on the left edge left 327 router DRC
violations on revision 986e502. zt_qm is laid out at 30% utilization, a
placement density of 0.45 and macro halos of 50 um, with hold repaired to a
margin of 0.4 ns and setup to a margin of 2.0 ns (``syn/config.mk``). The
inputs of its frame status RAM are registered, because hold buffers at the
macro pins had lengthened the path from a queue's count through the status
read arbiter into the RAM address by 1.27 ns. The layouts of the buffer are
listed in section 6.5, item 16.

Every path between a receive clock and the core clock is bounded in both
constraint files to one receive period (15.998 ns) of data delay without
clock latency, in both directions, and has no hold check. The bound covers
the Gray pointers, the FIFO words, the SFD toggle, the restart handshake and
the reset and configuration levels that cross. The signoff script finds
the crossing endpoints both from the netlist and by timing, and the layout
check fails when a design with a receive clock has no endpoint under the
bound, an endpoint outside it, negative slack against it or a bound above the
receive period. ``make layout-unit UNIT=zt_mac`` on revision 857339c put 318
crossing endpoints under the bound at both corners, with a worst slack of
9.740 ns at the slow corner and 11.067 ns at the fast one, and the zt_mac row
above comes from that run. Timed on the layout of revision 5c37487, the Gray pointer bits
arrived within 0.55 ns of their launching edge and the FIFO words within
5.19 ns at the slow corner. ``make synth`` on revision e8335fb applied the
top-level constraints without a warning and met every receive clock, and the
whole design has not been laid out under them.

``make boundary`` times every unit netlist of ``make synth-unit`` at the slow
corner without wires and gives the logic delay at each port, from a register
or an input to an output or from an input to a register. A connection passes
when the driver's delay and the 1.0 ns wire fit the 4.0 ns input delay that
the load was laid out with, or the load's delay and the wire fit the driver's
output delay, and a path that crosses a unit without a register is added up
over the three units. On the unit netlists of the ``make pnr`` run of
revision 3868abb it checks 114 connections and 11 paths through a unit, and
none fails. The closest is zt_qm.o_qhead to zt_gcl.i_qhead, 2.95 ns after the
driver's register through admission's head bypass and 4.86 ns to the load's
register, which with the 1.0 ns wire fits the input delay of zt_gcl's layout
with 0.05 ns to spare (section 6.5, item 18).

6.4 Coverage, mutants and CI runs
---------------------------------

Line and branch coverage comes from ``make coverage``, which ``make test``
runs with the long tests at their CI span. The unit testbenches' coverage is
not merged into it. The mutant table (``dv/mutants/mutants.tsv``, deliberate
test faults applied to copies of the tree) holds 73 one-line faults over every
unit, and ``.ci/run`` runs every row. Each row runs the one case and seed of
its unit testbench that kills it, or one top-level test for the time base.
Rows M76 (the open condition of a rate-ratio window) and M77 (the kill of the
second stage of the servo's difference pipeline) run ``rr_windows`` and
``servo_flush`` at their CI span.
Rows M01, M65 and M66 left the table because their lines are gone with
the register bank and the writer's stage, and rows M71 to M75 were drawn
from the changed files. Row M72 moved the wrap of the
stage's head by one, which the slot arithmetic absorbs, and it survived every
buffer case until the head's range was asserted.

A run of ``.ci/run`` on a clean clone of revision e8335fb with an empty HOME,
held to two cores with ``taskset -c 0,1`` while layouts, synthesis and proofs
ran on the other six, passed in 2,543 s (42 minutes) of wall time. Its steps
took the times of the following table. All 72 top-level tests passed under
Verilator, 40 formal tasks passed with their covers and witnesses reached and
the pool harness was listed as not run, and of the 71 mutant rows 67 were
killed, M04 and M54 were proved equivalent, and M22 and M38 are waived with
the reasons given in the table.

A run on a clean clone of revision 4e85f19, with an empty HOME and held to six
cores with ``taskset -c 0-5`` while synthesis, a layout and simulations ran on
the other two, passed in 1,507 s of wall time and 108.8 CPU minutes: 74
top-level tests, 41 formal tasks (the new ``gcl_sel.cover_defer`` among
them, the pool harness again not run) and the same mutant results. Its steps
took 484 s and 19.2 CPU minutes (coverage build), 913 s and 14.4 (checks),
1,499 s and 14.4 (mutant rows, one job) and 817 s and 60.8 (tests). It was
not repeated on two cores, and the CPU minutes include the contention of the
other runs.

A run on a clean clone of revision b655364, with an empty HOME and held to two
cores with ``taskset -c 0,1`` while the other six were idle, passed in 6,216 s
of wall time and 203.7 CPU minutes: 76 top-level tests, 41 formal tasks and 73
mutant rows with 69 killed, M04 and M54 proved equivalent and M22 and M38
waived. Its steps took 1,858 s and 32.2 CPU minutes (coverage build), 1,563 s
and 25.6 (checks), 3,876 s and 118.6 (tests, after the build) and 6,207 s
and 27.3 (mutant rows, one job at a lower priority). The tests ended 5,734 s
after the start, so the run is over the 90 minutes allowed on two cores even
without the mutant rows (section 6.5, item 53).

A run on a clean clone of revision ab0d162, whose RTL is that of revision
3868abb, with an empty HOME and held to cores 6 and 7 with ``taskset -c 6,7``
while layouts and proofs ran on all eight cores, passed in 5,111 s of wall
time and 163.0 CPU minutes, with the same counts of tests, formal tasks and
mutant results. Its steps took 1,673 s and 28.5 CPU minutes (coverage build),
1,420 s and 22.7 (checks), 3,036 s and 91.4 (tests) and 5,104 s and 20.3
(mutant rows). The layouts took time on its two cores, so these are no
two-core figures.

======================================  ===========  ==========  ===========================
Step                                    CPU minutes  Wall         Run
======================================  ===========  ==========  ===========================
Coverage build of the suite             16.7         781 s       make coverage-build
Lint, elaboration and formal proofs     12.6         511 s       make lint elab formal
Mutant rows                             10.7         1,063 s     make mutants
Unit testbenches, suite, chain          50.9         1,756 s     make test
Total                                   91.0
======================================  ===========  ==========  ===========================

6.5 Findings and limits of the checks
-------------------------------------

The following items give the causes of faults found in the tests, the limits
of the checks and the weaknesses found by reasoning. The known issues of the
README point to them by number.

1. A parser lane queues at most four decisions, a stream filter lane keeps at
   most four frames that ended before their decisions, and a buffer writer at
   most four. The depths follow from the waits of the interface specification,
   section 4.9: the arbiter takes a decision at most 83 cycles after its
   decision point while admission takes one decision every three cycles, and
   the parser's queue absorbs a further 44 cycles. The parser testbench with
   ``+long_holds`` (not run by ``make sim-unit-parse``) holds admission for 32
   to 96 cycles at random, with no spacing between holds, and fails on
   ``a_slot_free`` of the host lane with seeds 1, 4, 5 and 6 in the simulator.
   Seeds 2 and 3 pass, and so do seeds 1 to 6 without the plusarg. This is not
   a fault of the parser or the arbiter, because each failure needs holds
   beyond the bound. In seed 1 the oldest decision of the host lane, whose
   frames of 64 bytes come 32 cycles apart, was still untaken 128 cycles after
   its decision point (cycle 130404), so the fifth frame found all four places
   full. Admission had held for 113 of those 128 cycles, in holds of 73 and 68
   cycles with 15 cycles between them, and the arbiter had taken only six
   decisions of other lanes ahead of the lane, against the 16 it allows. In
   seeds 4, 5 and 6 two holds of 58 to 97 cycles each fall within about 230
   cycles. The decisions that back up behind the first hold are cleared slowly,
   because a busy lane gains only 5 cycles in each round (27 cycles of nine
   decisions against 32 cycles between its own), so the second hold finds the
   queue still partly full, and again 128 cycles pass from the oldest decision
   point with 3 to 7 decisions of other lanes taken ahead. Every first hold
   alone exceeds the 44 cycles that the queue absorbs. The case is kept as a
   check beyond the bound.

2. The stream filters hold a decision at most 3 cycles while the slot of its
   stream loads (interface specification, section 4.9). The bound rests on
   three figures that are now closed in the RTL. The least gap from a frame's
   last beat to the next first beat at the MAC's output is 2 cycles, not the 4
   taken before, because the receive FIFO can give back one of the three
   receive cycles between them when the receive clock runs 200 ppm fast, and
   the MAC asserts it (``a_frame_gap``). With that gap the old RTL held a
   decision 5 cycles in the unit case ``runt_least``. A meter fetch now takes
   the row of a charge of its meter still in flight instead of waiting for it,
   no write is issued in the cycle of a lookup answer that loads a slot nor in
   the cycle after another write, and fetches go ahead of every charge, so a
   slot loads within 6 cycles and the hold stays at 3. The slot load bound is
   proved by bounded model check to 14 steps with the filter and meter units at
   full size and their RAM data cut (``psf_load``), past its last cover at step
   11. It covers loads answered in the first 6 steps after reset, and its
   induction fails from an unreachable state, because the harness has no
   invariants. The charge queue's room and the 40-cycle charge bound rest on
   simulation assertions only. No unit case fails when the meter's stage 1
   forwarding is removed, so that path rests on reading.

3. The top-level tests ``host_lookup_mix`` and ``dresp_runt_wait`` check the
   stream filter's lookups through frames and counters alone, because the
   testbench sees no slot, pin or hold. ``host_lookup_mix`` sends host frames
   with and without a lookup, mixed, while every MAC lane sends runts of other
   identified streams at the least gap. The host lane carries no runt.
   ``dresp_runt_wait`` sends each two-step Delay_Resp of an identified stream
   right behind five runts of five other identified streams, on every MAC port
   in turn under a full shared pool, and checks that every Delay_Resp leaves
   corrected and no PTP copy is refused. A lookup waiting behind a runt's is
   aimed at, not shown.

4. ``psf_churn`` failed on seeds 2 to 6 on the admission assertion
   ``a_dec_stable``, because the stream filters offered a decision while
   admission was busy and its ``drop`` field followed the gate and meter as
   they changed. The stream filters now raise ``o_dec.valid`` only in the cycle
   in which admission takes the decision (interface specification, section
   12.2), which the unit case ``dec_hold`` checks.

5. Every random stream of the testbench now takes its seed from ``+SEED``.
   Under Verilator the main process had owned a generator seeded from a fixed
   value, because the tests use ``disable fork``, so ``+SEED`` changed none of
   its stimulus. In the simulator the stimulus of the main process is unchanged
   for every seed, while the receive clock drift of each PHY now follows its
   own seed. After that change ``fwd_order``, ``line_rate_64``,
   ``line_rate_65``, ``errors``, ``random_init``, ``psf_churn``,
   ``runt_storm``, ``runt_sweep``, ``mixed_line_rate``, ``dresp_pool_full``,
   ``qcfg_reserve_full``, ``sg_short_run`` and the two new tests were run on
   seeds 1 to 6 in the simulator, and all pass but ``psf_churn`` on seeds 2 to
   6, on the stream filter fault above, now fixed. The rest of the suite was
   not run again.

6. The four slots of each stream filter lane and the 37 meter copies behind
   them, each brought up to date every cycle, make the unit far larger than its
   first form. Synthesis of zt_psf alone (``make synth-unit UNIT=zt_psf``)
   gives 138,864 cells, 14,525 of them registers, and 2.58 mm2 with its RAM
   macros on revision 4615e44, and meets 16 ns by 0.19 ns on the final stream
   filter RTL, against 0.02 ns before.

7. ``psf_dec.deep_cover`` of ``make formal-full`` passes on this revision when
   run alone with its make target. Its four covers were reached at steps 34,
   130, 134 and 161 in 857 s (502 s of process time), against a time-out of 30
   minutes, on a machine shared with other runs. Its witness of the drained
   queue runs in ``make formal`` (``psf_dec.witness`` and
   ``psf_dec.witness_lane8``, step 134). The other tasks of ``make formal-
   full`` were not run on this revision.

8. Each staged word of a buffer writer requests its own bank in the cycle it is
   staged, each bank serves the writer's words oldest first, only the unbroken
   run of words from a frame's start is reported as written, and the stage
   holds six words (interface specification, section 4.6.1). Any 25 cycles hold
   at most four staged words of one frame, so the per-access bound of 23 cycles
   sizes the stage within a frame. Word 4 of a frame of 65 to 80 bytes and word
   0 of the next frame share a bank as little as 10 cycles apart, so at the
   least gap two words meet in one bank every 36 cycles while two accesses near
   the bound take up to 48, and the wait grows from frame to frame. The stage
   witness (``qm_stage.deep_witness``) fills the stage at step 109 with every
   grant at the bound. The stage is therefore still not bounded by construction
   over a run of frames. A fix needs a start bank per frame that continues the
   writer's rotation, or a bank that guarantees each requester a rate. The
   egress reader still requests one word at a time, so its prefetch is not
   sized from the bank bound. The unit case ``bank_lag`` hides
   each request of one writer from its bank for 20 cycles while the other lanes
   run one cycle ahead on its banks: the earlier stage fails it
   (``a_stage_room`` and 60 frames with wrong bytes), the new one passes, and
   holds of 21 or 23 cycles, which push some waits past 23 cycles, fail it on
   the new stage as well.

9. Each buffer writer owns a store of 14 cells, a partition of its own
   (interface specification, sections 4.6 and 4.6.1), which takes 126 cells
   from the shared pool. The size rests on the 93-cycle decision bound, 96
   cycles with the stream filters' holds, and on a refill wait of 32 cycles
   that is reasoned from the free list's round robin and checked only by
   ``a_store_ready`` in simulation. The invariant that the free list holds
   every unused reserve and every cell owed to a store (``a_spare_cover``) and
   the pool bound (``a_pool_bound``) are asserted and checked by the buffer
   unit cases ``reserve_all`` and ``sof_storm``, and are in no proof (test
   plan, section 4.8). The pool harness found that a reserve lowered under a
   decision in admission overdrew the pool, which the RTL now prevents (section
   3, ``tb_qm_adm``).

10. The near-full pool burst of the two-step tests (``runt_after_dresp``,
    ``runt_storm``) is sized from the shared pool of section 4.6, now 77 frames
    of 1,518 bytes from each of two ports against 82 before, so a cell that is
    never returned still shows as a refused copy only when some 50 cells are
    lost. The idle checks of BUF_FREE in the release tests catch a single cell.

11. ``ts_accuracy_full`` lost one Follow_Up of 48,000 on revision c87bbf7,
    because the insert of its Sync found all four ways of its set valid with 15
    entries in the table. The set was a fold of the whole key. It now takes the
    low three bits of sequenceId and of the egress port, with the fold of the
    source fields on top (interface specification, sections 9.2 and 9.3), so a
    source within eight consecutive sequenceIds holds at most one entry per set
    and four such sources never see a refusal. The stimulus of ``ts_accuracy``
    and ``ts_accuracy_full`` had up to 15 sources live at once and is now sent
    in batches that keep it within that load, which makes the runs longer, and
    both count every copy, TS_SET_FULL and TS_MISS strictly.

12. Admission sees a reduced queue charge 6 cycles late (interface
    specification, section 4.6). For those cycles a copy can be refused that the
    pool could take, though never a copy that fits its queue's reserve, whose
    charge is taken in the cycle of the decision.

13. The enqueue (3 to 4 cycles against 1 planned) and the first read (3 against
    2) exceed the latency plan. Three enqueue cycles are the stages of
    admission, because admission takes at most one decision in three cycles, and
    the first read passes the bank request, the RAM and the output FIFO
    registers. Closer figures need admission at one decision in two cycles, or a
    first word passed from the RAM to the egress lane without its FIFO register.
    Both latency targets hold.

14. After both domains of a port were in reset together, each side of the
    receive FIFO waits 9 cycles of its own clock before it requests a restart,
    so that the answer to a dropped request clears. That holds only while
    neither clock runs more than twice as fast as the other, which the proof
    assumes and the interface specification does not state. The 72-step proof
    reaches the first words after power-up but no second reset after traffic,
    and the busy bound of section 3.2 is checked only in simulation.
    Metastability is not modelled.

15. The netlist from unknown state is simulated for ``tc_modes`` only.

16. zt_qm meets setup at the slow corner with 1.642 ns to spare only because
    its setup is repaired to a margin of 2.0 ns. The final status record of
    each writer (``u_end.fin_r``) reaches the head state of all 65 queues
    (``u_adm/hlen_r``, ``hst_r``) in the cycle after it is registered, across
    a core about 7 mm wide, and on the RTL of revision 3868abb a layout
    repaired to zero slack missed on that path by 0.104 ns, 9.9 ns of it in
    the buffers of the record's wires. With a margin of 1.0 ns the layout met
    with 0.604 ns. The path was not shortened in the RTL, because a register
    on the record would make the length of a head known a cycle later.

17. The whole design has not been laid out. One run of ``make layout-top`` on
    the netlist of ``make synth`` for revision 447c525 (1,312,931 cells and 89
    SRAM macros, a core of 80.4 mm2 at 40% utilization, two threads) passed the
    floorplan, macro placement, taps, supply grid and the first placement, and
    ended in global placement 22 minutes after its start. That step was ended by
    signal 9 at a peak of 7.5 GB, when the memory left on the machine, which
    other runs shared, had fallen to about 1 GB. No stop of the run's own fired,
    so the kernel's out-of-memory kill is the likely cause. It was not started
    again, because the later steps need more memory still. Timing between units
    is therefore checked only by ``make boundary``, without wires, and the
    glue of zt_top (the OR gates of the event vectors and the reset
    synchronizers) is synthesized by ``make synth`` and in no layout.

18. The decision ready from zt_fdb to the parser lanes was registered on neither
    side and was timed by stated shares that left 0.7 ns of the period. The
    arbiter now sends each lane a registered taken pulse in the cycle after the
    take and leaves that lane out of the next pick, so no connection between
    units is timed by stated shares. ``make boundary`` now also follows paths
    that cross a unit without a register into a third unit. On the netlists of
    the earlier RTL it fails the path from parse.o_dec through zt_fdb to
    parse.i_dec_ready (8.46 ns with wires), which the new RTL does not have.
    zt_qm.o_qhead to zt_gcl.i_qhead passes with 0.05 ns to spare, because its
    driver takes 2.95 ns after its register through admission's head bypass
    against the 3.0 ns that the 1.0 ns wire leaves of zt_gcl's 4.0 ns input
    delay. The bypass is unchanged since it missed by 0.08 ns at 3.08 ns, and
    only the netlist of the buffer around it changed. The check has no
    wires, and it leaves out the glue gates of zt_top.

19. Synthesis trades spare time for area, so the margins of ``make synth`` and
    ``make synth-unit`` are small and move by some tenths of a nanosecond
    between nearly equal netlists. On revision 908fdf5 the synthesis estimate of
    the register block alone missed the clock by 1.92 ns on a counter path,
    while its layout met it with 2.782 ns to spare. On revision 447c525 the
    estimate of zt_gcl alone missed it by 1.84 ns on a path from the time bus
    input (``make synth-unit UNIT=zt_gcl``), and its layout met it with 0.284 ns
    to spare. The estimate of zt_csr alone misses it by 0.97 ns on a counter
    path of the same revision and of revision 69bf9a8, and its layout on 69bf9a8
    meets it with 3.346 ns to spare.

20. The buffer unit case ``host_long`` failed on seeds 2 and 3 with one host
    frame refused for want of cells that its model admitted. The fault was in
    the model. A host frame redrawn as one longer than the longest was still
    marked for a decision at its end when its first draw was under 128 bytes, so
    the model waited for its end, while the buffer ended it with an error when
    it needed a sixth cell undecided. The interface specification, section 4.6,
    requires exactly that, because a frame of 2,000 bytes reaches its decision
    point at byte 64 and never ends before it. Such a frame now takes its
    decision at its decision point in the model, and the case passes on seeds 1
    to 6 in the simulator.

21. ``chain_short`` failed under Verilator through its testbench. The link
    between the switches delayed every change by an intra-assignment delay of 95
    ns, longer than a clock period, and Verilator keeps one value per such
    statement, so each pending beat took the newest value and the preamble of
    every frame was lost. The link now replays its changes from a queue
    (``dv/tb/zt_tb_link.sv``), and the simulator gives the same figures as
    before. ``make dv-run-chain_short`` passes under Verilator. Its worst slave
    offset is 7.318 ns E2E and 9.310 ns P2P, and its mean shift 1.293 ns E2E and
    0.190 ns P2P, against 7.319 ns, 9.310 ns, 1.294 ns and 0.190 ns in the
    simulator. Verilator took 1,297 CPU seconds for 604,959 cycles (about 470
    cycles per CPU second, build not included), against 375 CPU seconds in the
    simulator with its build, so the simulator stays the faster for the long
    chain runs.

22. The time base's mutant row M38 (reset value of ``busy_r``) stays waived,
    without a kill or an equivalence proof. ``make mutant-miter-m38`` runs the
    rate unit against the mutated copy by bounded model check and finds RR_ACC
    apart 13 cycles after reset, and the difference still moving after cycle 40
    while RR_EPS or the addend changes within 9 cycles of the last change, so
    the earlier argument that RR_ACC is only off by a constant does not hold. No
    test of the specification's figures can separate the two, because the
    specification does not state when a change of RR_EPS or the addend enters
    RR_ACC, and once both hold for 18 cycles the copies differ by a constant of
    the full-precision accumulator, which moves a difference of RR_ACC by at
    most one unit of 2^-16 ns. This is reasoned from the source and the two
    traces, not proved. With M22 the table holds two waivers, its limit. The
    mutant rows run their unit testbenches from unknown values in the simulator,
    not from a random start state.

23. The rate unit multiplies the addend by RR_EPS over 8 cycles and takes new
    operands only between products, so a value of RR_EPS or the addend held for
    fewer than 9 cycles may never enter RR_ACC, and a change enters it up to 19
    cycles late. Section 5.3 of the interface specification applies a change
    during residence to the time after it, which a correction then misses by up
    to 19 cycles of the change, 0.03 ns for a change of 100 ppm. The PHY
    terms take RR_EPS within 3 cycles of the SFD and at the commit, so after a
    change the body of a residence follows RR_EPS up to 19 cycles later than
    its two PHY terms. This is reasoned from the source and no test measures
    it.

24. ``random_init`` and ``dresp_pool_full`` failed under Verilator through the
    testbench (reset copies random before the first edge, and a forked loop that
    kept its own copy of a stop flag). Both causes are fixed and both tests pass
    under Verilator. ``apb_tables`` had a flag of the same kind, which stopped
    its watch of ``o_pready`` over a core reset, and it is now kept outside its
    task as well. ``apb_tables`` passes with it under Verilator and in the
    simulator.

25. The buffer proofs of ``make formal`` are k-inductions where the test plan,
    section 4.2, says so. The free list is proved at 16 cells and three ports,
    and the walker and the whole buffer at 8 cells, three ports, chains of one
    or two cells and a job FIFO of two entries, with covers of a multicast
    cell's whole round. The per-access wait bound of a bank is proved by
    k-induction at the full 18 requesters (``qm_bank``, 230 s), and the longest
    wait reached is 22 cycles. The order of frames within an egress queue is
    proved by k-induction on admission at 8 cells (``qm_order``), for the queues
    of ports 0 and 1 and classes 0 and 1; the host queue and the other queues
    are in the model but not driven. Chains of three or four cells and the
    deeper job FIFO are checked only in simulation. ``a_spare_cover`` and
    ``a_pool_bound`` are in no proof (item 9). The RTL's own assertions are not
    part of the proofs, because the formal front end drops concurrent
    assertions, so each harness states its own.

26. The guard band point is sampled by the window monitor of the gate tests when
    a frame waits on an idle port, without a shaper, through a whole open window
    of its class that began at least 1 us after its decision. The rule is taken
    from the pins and the lists written, and a frame held for another reason
    that the monitor does not know of would also hit it.

27. The runts of ``runt_sweep`` and ``runt_storm`` follow their frames after one
    idle beat and two preamble bytes, the least that the MAC accepts (sections
    2.2 and 3.3 of the interface specification). They end closer together than
    the 35 cycles between frames of 64 bytes, but no gap shorter than one idle
    beat is sent, because GMII forbids it.

28. ``dresp_pool_full`` answers IPv6 Delay_Req with a tag by padded Delay_Resp
    under a full pool while flooded pairs, started with the requests in one
    cycle, keep the table's inserts and lookups busy. The testbench can neither
    see nor set the cycle, of the 31 allowed (section 9.6 of the interface
    specification), at which each two-step answer comes, so an answer at the
    last allowed cycle is aimed at, not shown.

29. The cover points of the event messages are sampled with the TC_MODE last
    written before the frame reaches its driver, not the mode at its decision.
    The buffer points come from DROP_NO_CELL reads and QCFG writes, and the
    counter-based points fire only when a test reads a non-zero count.

30. The rules that PASSING_SDU counts every frame that passes the maximum SDU
    check, that a frame ended for its maximum SDU is still learned, and that
    TX_BYTES and TX_CLASS count truncated and bad-FCS frames follow IEEE 802.1Q
    and IEEE 802.3 as recalled, without their text at hand. The top-level tests
    check MLD and DELAY within ±2.5 ns, not the bound of the interface
    specification, section 10.5.

31. The two-step table model decides every insert and lookup whose live entries
    meet the load rule of the interface specification, section 9.3, and counts
    the rest as undecided, which ``ts_accuracy`` requires to be zero. A
    Follow_Up copy can start up to 31 cycles late when ingress Delay_Resp
    lookups compete for the table, within the specified bound. The model
    brackets the stream filter's decision with a window of 48 cycles after the
    decision byte, shorter than the 92-cycle decision wait that section 4.9
    allows, and the existing tests were not checked one by one against it.

32. After a swap the port gate control lists keep the former oper list as their
    admin list (section 8.3), while the stream gate list keeps what software
    wrote (section 12.4).

33. The stream filter unit case ``sg_phase`` failed on seeds 4 and 6 because its
    gate model let an entry that starts late after a stretched one last only to
    its scheduled end. The interface specification, section 12.4, shows every
    entry for at least 48 ns, so such an entry lasts 48 ns from its late start,
    as the stream gate does. The model now follows that rule, and the case
    passes on seeds 1 to 12 in the simulator. Its lists hold short entries that
    stand alone between longer ones, so a run of late entries arises only behind
    a short entry followed by one of less than 96 ns. No test checks a run of
    short entries, whose delay adds up.

34. The stream filter unit testbench's model was written with its RTL, so only
    its cases ``idle``, ``ended``, ``sg_admin``, ``sg_short``, ``sg_ro``,
    ``sg_phase``, ``sdu_count``, the read-backs of ``sched`` and the hold and
    pin checks of ``runt_late`` and ``host_lookup`` are an independent check.
    Its lookup requests follow the parser's timing as read from the parser's
    source, not from the parser itself.

35. The octet counters' carry into the high word is checked only in the register
    block's unit testbench, which presets the counters through internal signals.

36. The egress stamp that a lane predicts at the commit is off by at most 7
    times an addend change that falls between the commit and the SFD (0.012 ns
    for a step of 100 ppm).

37. The servo takes the ToD less the RC at its Delay_Req egress when the stamp
    returns, not at the SFD, and does not correct the frequency error between t2
    and t3. Both are below 0.1 ns once the frequency is within 10 ppm. After a
    ToD set or step the servo ignores records for 2,048 cycles. Frequency wander
    of the grandmaster is not tested.

38. The rate-ratio estimator meets its error budget (below 10^-8) only with a
    window of at least 0.8 s, shown by calculation.

39. ``psf_meter`` failed on seed 2 in the simulator, on revision 69bf9a8 as
    well, and on seed 1 under Verilator once every PHY drifted by its own seed:
    frames of a metered stream that the model let pass were dropped by their
    meter (DROP_METER). The fault was the model's. A replay of the rule of the
    interface specification, section 12.5, with the charges that the design
    wrote gave the design's buckets at all 436 decisions of seed 2. Where the
    model's two bounds of a decision disagreed on the colour, its low bound
    charged one bucket only, although a decision between them can take yellow
    and charge the excess bucket. The model now charges an uncertain frame to
    every bucket it can hit in its low bound and counts yellow between green and
    red under planned writes, and ``psf_meter`` passes on seeds 1 to 6 in the
    simulator. The check of each metered frame is looser for it, and the byte
    allowance and counter ranges of the test remain the tighter checks.

40. The synthesis estimate of the whole design (``make synth``) meets the core
    clock with 0.046 ns to spare on revision 3868abb, on the path from the
    cycle end of a port's schedule to its slot table
    (``u_sched/cycle_end_r`` to ``u_sched/slot_r``) in zt_gcl. On revision
    4e85f19 it met with 0.010 ns inside zt_corr. Synthesis gives two
    index warnings (SV-276 in ``tools/logs``) for reads of ``finished`` and
    ``own_r`` in zt_qm_stage at slots past the six of the stage, which a head
    at or past slot 6 would make. The assertion ``a_head_range`` holds the
    head below 6 in every simulation, and no proof covers it. The estimate of
    revision 6006ce3 had missed by 0.63 ns inside zt_qm.

41. The stream filters raised the decision valid from admission's ready in the
    same cycle. The decision is now offered from a register whatever the ready,
    with its gate, meter, maximum SDU and counter outcome taken at the first
    offer and held until admission takes it (interface specification, section
    12.2). The meter is charged at the first offer, not at the take, so that a
    frame that ends between them is still checked against the filter its
    decision used. The unit case ``dec_offer`` fails on the earlier RTL. The
    gate engine's swap-time steps and the exclusive swap and advance conditions
    were rewritten, which removes the unknown constant that the equivalence
    check of zt_psf had named in its reference.

42. ``rr_track`` failed under Verilator once every PHY drifted by its own seed.
    At the short window of ``+SPAN=ci`` the rate-ratio estimate is within its
    bound of about 30 ppm, and 6.8 ppm off in that run, while the counter model
    of the corrections was given the exact ratio, so a residence of 140 us
    differed by 0.9 ns more than the stamp limit allows. The model is now given
    the measured ratio once ``rr_check`` has held it to its bound, and the test
    passes in the simulator at both spans.

44. The receive core samples RR_ACC in the cycle in which the stamp
    synchronizer sees the SFD, while its RC and ToD stamps are taken back by
    the synchronizer latency of 36 ns. The ingress RR_ACC is therefore 36 ns
    late, which changes a correction by 36 ns times RR_EPS × 2^-41, at most
    0.04 ns. This was found by reading the RTL and is not measured.

45. The receive clock crossings are bounded, not cut, in the constraints.
    Synthesis promises that a change in a register of another clock is kept
    out of a selected path only for cut paths, so the glitch freedom of the
    FIFO read multiplexer rests on its AND-OR form in the netlist, which was
    read on the worst path of zt_mac only.

46. RX_PHY_LAT is scaled by the RR_EPS of the core cycle in which the SFD
    reached the MAC pins, taken three cycles before the cycle in which the
    stamp synchronizer sees it. The MAC unit test puts every SFD of its
    moving RR_EPS runs in that cycle. A synchronizer sample that resolves a
    cycle late in silicon would take the RR_EPS one cycle later.
    ``tc_phy_rr_change`` keeps its writes at least 600 cycles from an ingress
    SFD and out of the 7 cycles between a commit and its SFD, where the model
    accepts either value for a one-step message but takes one for the
    two-step table, so a write in those windows is checked only by the unit
    tests.

47. A shaped class that defers the classes below it (interface
    specification, section 8.7) leaves the grant of the next frame to the
    cycle after the last beat, so a lower frame chosen there can start later
    than the minimum gap behind the frame before it. In the gate engine unit
    test, whose lane model starts a frame 4 to 12 cycles after it sees the
    grant, such a decision cost at most 3 cycles (48 ns), and the wire use of
    64-byte shaped frames over 1,518-byte lower frames was 0.9964. The gap in
    the whole switch depends on the egress lane and was not measured. A
    deferred lower class whose gate closes before the boundary counts no
    GB_HOLD. The credit replay of ``cbs_lower`` cannot see grants, so it
    times a lower frame 1,056 ns before its first byte and misses a single
    lower choice made with less credit than IDLE_SLOPE over that time (36 to
    69 bytes in the test). The backlog of the shaped queue is read every
    2 us, not proved cycle by cycle.

48. The neighbor rate ratio of the peer delay initiator is measured on RC
    stamps over a second or more and applied to a fresh round trip, so in
    peer-to-peer mode with the servo moving the addend it lags the rate of
    the RC. A change of 10 ppm moves the link delay by 0.1 ns for a round
    trip of 20 us. This is reasoned from the source and not measured.

49. The Verilator build of the suite depends on its file lists, not on the
    RTL files or the model library, so a local run after an edit of either
    can use the old binary. CI builds from a clean clone and is not
    affected.

50. zt_mac, zt_corr and zt_gcl were laid out once on the RTL of the PHY term
    and selection changes (revisions 857339c, 2922293 and 56426e7), with
    the settings of the earlier layouts. Each meets both corners and its
    proof, but some figures fall below the earlier layouts of the README.
    zt_mac's worst setup path at the slow corner (2.835 ns, against 3.289)
    runs from the captured RR_ACC through the 48-bit subtraction of the
    receive term, which synthesis built as a ripple carry. Its fast hold
    (0.158 ns, against 0.196) and crossing slack (9.740 ns, against 10.116,
    on the reset input into the receive reset synchronizer) moved with
    placement. The worst setup paths of zt_corr (2.291 ns, from a lane's slot
    select into its new correctionField, against 2.725) and zt_gcl (0.794
    ns, inside the scheduler, against 1.060) and the fast hold of both (0.025
    and 0.109 ns, against 0.066 and 0.127) lie on logic that the changes did
    not alter. Two earlier zt_mac layouts, with the subtraction at the time
    bus input, gave 3.299 and 3.260 ns. No further layout of these units was
    run.

51. ``rr_windows`` does not run a window left open for 2^27 cycles. At about
    60 wall seconds per million idle cycles in the simulator (measured over
    4.2 million), 2^27 cycles would take about 2.2 hours. The interface
    specification, section 10.7, does not say whether a change of GM_PORT
    ends the open window with RR_REJECT, whether RR_VALID stays set after a
    change of GM_PORT or a window without an estimate, or whether RR_UPDATE
    counts a ratio of 2^-10 or more. The test reports these values but does
    not check them. On the current design RR_REJECT stays clear at a change
    of GM_PORT, RR_VALID stays set and RR_UPDATE does not count a rejected
    ratio. Nor does the section say when a write of RR_WINDOW applies to an
    open window, so the test changes GM_PORT after each write before the
    next Sync.

52. ``servo_flush`` does not check four outcomes that the interface
    specification, section 11, leaves open. These are what SLEW reads while
    CTRL.EN is low, whether a loop update whose difference was complete
    before CTRL.EN fell is still sent, whether Syncs are paired while
    CTRL.EN is low, and whether a Sync whose pairing record has arrived but
    whose difference is not complete counts in SYNC_COUNT. On the current
    design SLEW reads 0, such an update is dropped (sweep A, cycles 85 to
    105), no Sync is paired, and a Sync counts once its difference is
    complete. The test accepts an update either made or dropped there.

53. ``.ci/run`` on two cores took 6,216 s (104 minutes) on revision b655364,
    over the 90 minutes allowed there and under the 120 of the hard limit.
    Every step took 1.7 to 2.0 times the CPU time of the six-core run of
    revision 4e85f19, and ``rr_windows`` and ``servo_flush`` add about
    216,000 cycles to the suite. No run of an earlier revision on two cores
    of this machine was made to separate the machine from the suite's
    growth, and no test was moved out of CI.

43. Later work of the requirements (frame preemption, replication and
    elimination, several gPTP domains, 2.5 Gb/s ports, cyclic queuing and
    forwarding) is not built.

.. =============================================================================
.. design_review.rst : review findings and the runs that cover them
.. =============================================================================

######################
Design review findings
######################

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was later found by reading
the plan against the requirements. The following table gives each finding that
held for the plan, its severity, the change made and the test or run that covers
it. Every test named runs in ``make test`` and passes, the top-level tests
under Verilator and the unit tests in the simulator.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Minimum frames in lock step on all nine ports opened in one bank, and nine
       decisions shared one table, so latency reached 72 to 88 cycles against 62.
     - High
     - Early lookups, urgent requests first at every arbiter, bank rotation by
       ingress port, first-read priority, no start delay.
     - ``latency_ct``, ``latency_gated``, ``line_rate_64``, ``line_rate_65``
   * - R2
     - A flooded two-step Delay_Resp was consumed by the first egress lane, so the
       slave's copy missed and was dropped.
     - High
     - Delay_Req leaves an entry only on the master-facing port. Delay_Resp is
       looked up once at ingress and the result travels in the descriptor.
     - ``ts_flood_dresp``, ``runt_storm``
   * - R3
     - One-step mode dropped every Follow_Up, two-step mode counted a Delay_Req
       twice, and a mode switch lost a recorded correction.
     - High
     - Mode table per event, lookups in both modes, drop on miss only in
       two-step mode, mode sampled per frame at the decision.
     - ``tc_modes`` for the in-line rules, ``tc_msg_cross`` for every message
       in every encapsulation and mode, ``ts_mode_switch``
   * - R4
     - An IPv4 Delay_Resp or Follow_Up could start leaving before its two-step
       key had arrived.
     - High
     - Decision point at PTP byte 32 for Follow_Up and 54 for Delay_Resp.
     - ``ts_cut_key``
   * - R5
     - An IPv6 Sync with a VLAN tag needed a second cell before its queues were
       known and was dropped under best-effort congestion.
     - Medium
     - A store of 14 cells per ingress writer, a partition of its own, from
       which a frame fills up to five cells before its decision: the latest
       decision of a Delay_Resp over IPv6 with a VLAN tag comes at most 93
       cycles after byte 120, in the fifth cell (interface specification,
       sections 4.6 and 4.6.1).
     - ``reserved_class``, ``dresp_pool_full``, ``dresp_pool_late``, and the
       buffer unit test
       ``reserve``, whose scheduled frames decide at byte 64, at byte 182 and
       at byte 300, the latest that the buffer can be given, with the shared
       pool at zero free cells
   * - R6
     - A list of short entries kept a class open, but the guard band saw only
       10 us ahead and a 1,522-byte frame never started.
     - High
     - Close time seen through a horizon of at least one longest frame.
     - ``gcl_short_entries``, ``gb_hold``, and the gate unit test ``short``
   * - R7
     - With 65-byte frames on nine lanes the link, descriptor and statistics RAMs
       needed more than one access per cycle.
     - High
     - Free list in its own RAM, unicast cells freed as read, separate egress
       count RAM, statistics banked per port behind pre-counters.
     - ``line_rate_65``
   * - R8
     - The correction of an untagged L2 Sync had no cycles left between its SFD
       and its correctionField.
     - Medium
     - Egress stamp computed at the transmit commit, checked against the MAC's
       SFD stamp by an assertion.
     - ``tc_b2b_l2``
   * - R9
     - With locked receive and core clocks a 16 ns capture gave a fixed bias of
       up to 8 ns.
     - High
     - Dual-edge stamp synchronizer, 8 ns capture, unbiased arithmetic.
     - ``tc_lock_phase``
   * - R10
     - The acceptance runs at 128 Sync/s needed billions of cycles.
     - Medium
     - Dense messages with residences made by queuing, long runs as release
       tests.
     - ``tc_accuracy`` and ``ts_accuracy`` state their cycle counts, and
       ``chain_short`` runs the chain at 4,096 cycles per Sync
   * - P1
     - A cut-through unicast frame returned its head cell early, so its id was
       reused and its descriptor overwritten while it was still in flight.
     - High
     - The head cell is returned last, after the egress and the writer's final
       status.
     - ``id_reuse``
   * - P2
     - A multicast copy to a best-effort queue ran out of cells and ended the
       scheduled copy with a bad FCS.
     - High
     - Each copy is charged for a frame of the ingress port's maximum length at
       the decision, and a refused copy leaves the others untouched.
     - ``mcast_reserve``
   * - P3
     - A pause of the host transmit stream underran a host frame that had been
       cut through.
     - Medium
     - Host frames become eligible only when complete.
     - ``host_pause``
   * - P4
     - A software ToD set froze the gates for a second, or left 10^12 edges to
       catch up.
     - High
     - The time bus signals each software set. Gate engines recompute their
       cycle start from the base time and start no frame until done.
     - ``gcl_tod_set``, and the gate unit tests ``tod`` and ``tod_pending``
   * - P5
     - A servo frequency update while a Sync was resident applied the new rate
       ratio to the whole residence, 20 ns short.
     - High
     - RR_ACC accumulates addend times RR_EPS every cycle and is stamped at
       ingress and egress, so a change applies only after it.
     - ``tc_freq_step``
   * - P6
     - A gate-list change requested shortly before its base time let a started
       frame overrun the new window.
     - High
     - The swap waits for the first new-list cycle start at least one horizon
       after the change is seen.
     - ``gcl_late_change``, and the gate unit test ``late``
   * - R11
     - Urgent requests went first at every arbiter of the decision path, so a
       best-effort lane waited on the urgent traffic of every other lane, and
       the stream filter's loads and the writer's RAM requests added waits that
       no queue size counted. ``runt_storm`` lost a start record under
       Verilator.
     - High
     - Each lane is served at least once per round on every arbiter of the
       path, urgency orders requests only within a round, and each queue is
       sized from the worst case with every stall counted (interface
       specification, sections 4.6.1 and 4.9).
     - ``runt_storm`` in both simulators, ``ingress_waits`` (urgent,
       identified and metered traffic on seven lanes beside minimum
       best-effort frames on the eighth), the depth assertions of each queue,
       and the proofs ``arb`` and ``parse_dec``
   * - R12
     - The spares that stand in for undecided frames were refilled from free
       cells that stood for unused reserves, so a scheduled queue that filled
       its reserve under a full pool found the free list short.
     - High
     - Each writer's spares are a partition of their own. A frame's cells
       are charged to its queues at its decision, a dropped frame's cells go
       back to the store, and the free list always holds the unused reserves
       and the cells owed to the stores (assertion ``a_spare_cover``).
     - The buffer unit test ``reserve_all``, in which every class 7 queue
       fills its reserve under a full pool while undecided frames hold cells
       on every lane, ``reserve``, and the admission test ``tb_qm_adm``, which
       lowers a reserve under a decision. The invariant is in no proof (test
       plan, section 4.8)
   * - R13
     - A writer's stage of three words asked for its head word only, so the
       bank waits of a run of words added up, and only the simulation
       assertion ``a_stage_room`` guarded the stage. A reader that asked for
       one word at a time could fall behind its port the same way.
     - High
     - Every staged word asks for its own bank when it is staged, words are
       reported in order, and the stage holds six words. A word that meets a
       word of the frame before at its bank still waits for it, and a chain
       of such waits is not bounded by the per-access bound. The reader still
       asks for one word at a time. Both are open (test plan, section 4.8).
     - The buffer unit test ``bank_lag``, and the proof ``qm_stage`` for the
       case without a shared bank
   * - R14
     - In the 48,000-message two-step run a Sync's insert found a full set with
       15 entries in the table, because the set was a fold of the whole key and
       port, and its Follow_Up was dropped.
     - High
     - The set takes SEQ_ID[2:0] and PORT[2:0] with the fold of the source
       fields on top, so the copies of one event and the next seven events of
       its source never share a set. The interface specification, section
       9.3, gives the load under which no insert is refused.
     - The two-step table unit cases ``load rule``, with no refusal at four
       sources of eight events each, and ``past the load rule``, with each
       refusal counted, and ``ts_accuracy``. The release run
       ``ts_accuracy_full`` (``make sim-run-ts_accuracy_full``) corrects all
       48,000 messages with no refused insert
   * - R15
     - A Sync from a port with RX_PHY_LAT 0xFFFF to a port with TX_PHY_LAT
       0xFFFF at RR_EPS 0x7FFFFFFF got 127.1 ns less than its residence
       between the stamps times RR, because RR_ACC covered only the time
       between the pins. The two-step value and the one-step Pdelay_Resp
       turnaround came from the same sum.
     - High
     - Each receive core takes RX_PHY_LAT times RR_EPS off the ingress
       RR_ACC with the other stamps, and the correction pipeline adds
       TX_PHY_LAT times the RR_EPS of the commit to the egress RR_ACC, so
       both are referred to the pins (interface specification, section
       5.3).
     - ``tc_phy_rr`` (one-step Sync, Follow_Up of a two-step Sync and the
       responder's Pdelay_Resp on both ports, at either sign of RR_EPS), and
       the PHY latency cases of the editor unit tests, all of which fail on
       the earlier RTL
   * - R16
     - The receive clock crossings were cut by asynchronous clock groups, so
       neither layout nor sign-off bounded the skew of a Gray pointer or the
       delay of a FIFO word against the pointer that announces it.
     - High
     - Every path between a receive clock and the core clock is bounded to
       one receive period of data delay, without clock latency and without
       a hold check, in the unit and the whole-design constraints. Sign-off
       counts the crossing endpoints and fails on one outside the bound.
     - ``make layout-unit UNIT=zt_mac`` (318 crossing endpoints under the
       bound at both corners) and ``make eq-unit UNIT=zt_mac``
   * - R17
     - ``make pnr`` passed without laying out zt_qm, the buffer, which is
       about 40% of the cell area.
     - High
     - zt_qm is in ``PNR_UNITS``, and ``make pnr`` lays it out, signs it off
       and proves it with the other units.
     - ``make pnr``, which passes with zt_qm laid out (README, section 4.3)
   * - R18
     - A Sync from a port with RX_PHY_LAT 0xFFFF waited at a closed gate
       while RR_EPS was written from +71 ppm to -71 ppm, and got 9.3 ns less
       than its residence at the rate in force over each part of it, because
       the receive latency was scaled by the RR_EPS of the egress. With
       TX_PHY_LAT 0xFFFF and the write 8 to 15 cycles before the egress SFD
       it got 10.2 ns more, because the transmit term followed RR_EPS up to
       18 cycles late.
     - High
     - The receive term is fixed with the ingress stamps at the RR_EPS in
       force when the SFD reached the MAC, and the transmit term is formed
       in the correction pipeline from the RR_EPS of the commit (interface
       specification, section 5.3).
     - ``tc_phy_rr_change`` (one-step Syncs, Follow_Up of two-step Syncs and
       the responder's Pdelay_Resp, both sides, eight port pairs, 68 to
       100 ppm at both signs), which fails on the earlier RTL, and the
       moving RR_EPS cases of the editor and MAC unit tests
   * - R19
     - A shaped class of 64-byte frames at IDLE_SLOPE 0.2693 against a
       backlogged lower class of 1,518-byte frames got 0.052 of the wire,
       because the next grant was decided while the shaped class's own frame
       was on the wire, with that class out of the running.
     - High
     - While a frame is on the wire, a shaped class kept from a grant only by
       its credit or by its own frame holds back the classes below it, and
       the choice is made at the frame boundary with the credit of that
       cycle. The local frame does not wait (interface specification,
       section 8.7).
     - ``cbs_lower``, which fails on the earlier RTL, the ``cbs_short``,
       ``cbs_equal``, ``cbs_late`` and ``local_defer`` cases of the gate
       engine unit test and the ``gcl_sel`` proof with its deferral covers

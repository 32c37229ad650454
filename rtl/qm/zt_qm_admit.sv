// =============================================================================
// zt_qm_admit.sv : admission of decisions against reserves and pool
// =============================================================================

module zt_qm_admit
  import zt_pkg::*;
  import zt_qm_pkg::*;
(
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_ready,
    input qcfg_t       [  NUM_QUEUES:0]                i_qcfg,
    input port_cfg_t   [NUM_BPORTS-1:0]                i_port_cfg,
    input logic        [  NUM_QUEUES:0][ CHARGE_W-1:0] i_charge,
    input logic signed [    POOL_W-1:0]                i_avail,
    input logic        [  NUM_QUEUES:0][RESERVE_W-1:0] i_reserve,

    // Raise steps of the reserves
    output logic              o_step_hold,
    output logic [POOL_W-1:0] o_step_room,
    input  logic [DRAW_W-1:0] i_step_cells,

    // Decisions
    input  dec_t                       i_dec,
    output logic                       o_dec_ready,
    output dec_note_t [NUM_BPORTS-1:0] o_note,
    output logic                       o_dec_we,
    output logic      [    CELL_W-1:0] o_dec_id,
    output desc_dec_t                  o_dec_data,
    output logic      [NUM_BPORTS-1:0] o_drop_no_cell,
    output logic      [      TC_W-1:0] o_drop_tc,

    // Decision in stage 2, committed in the next cycle
    output logic              o_next_valid,
    output logic [CELL_W-1:0] o_next_id,
    output logic [PORT_W-1:0] o_next_port,

    // Admitted copies
    output logic                  o_commit,
    output logic [NUM_BPORTS-1:0] o_copy,
    output logic [    CELL_W-1:0] o_commit_id,
    output logic [    PORT_W-1:0] o_commit_port,
    output logic [      TC_W-1:0] o_commit_tc,
    output logic [   NCELL_W-1:0] o_commit_cells
);

  localparam int HIST = 4;

  logic [HIST-1:0][DRAW_W-1:0] hist_r;

  // ===========================================================================
  // Per-port admission constants
  // ===========================================================================

  logic [NUM_BPORTS-1:0][NCELL_W-1:0] nmax_r;
  logic [PORT_SLOTS-1:0][NCELL_W-1:0] nmax_of;

  always_comb begin
    nmax_of = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      nmax_of[p] = nmax_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nmax_r <= '0;
    end else begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        nmax_r[p] <= cells_of(i_port_cfg[p].max_len);
      end
    end
  end

  // ===========================================================================
  // Admission pipeline
  // ===========================================================================

  logic                               s1_v_r;
  dec_t                               s1_r;
  logic                               s2_v_r;
  dec_t                               s2_r;
  logic [   NCELL_W-1:0]              s2_nmax_r;
  logic [NUM_BPORTS-1:0]              s2_lim_r;
  logic [NUM_BPORTS-1:0]              s2_need_r;
  logic [NUM_BPORTS-1:0][NCELL_W-1:0] s2_draw_r;
  logic [  NUM_BPORTS:0][ DRAW_W-1:0] s2_mult_r;
  logic [    POOL_W-1:0]              s2_avail_r;
  logic                               s3_v_r;
  // Drop, dest and stream fields of the decision are used by stage 2 only
  /* verilator lint_off UNUSEDSIGNAL */
  dec_t                               s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   NCELL_W-1:0]              s3_nmax_r;
  logic [NUM_BPORTS-1:0]              s3_admit_r;
  logic [    DRAW_W-1:0]              s3_draw_r;
  logic [NUM_BPORTS-1:0]              drop_r;
  logic [    DRAW_W+2:0]              fresh_r;

  assign o_dec_ready = i_ready && !s1_v_r && !s2_v_r;

  // Stage 1: per-copy charge after a max_len frame
  logic [   NCELL_W-1:0]              s1_nmax;
  logic [NUM_BPORTS-1:0]              s1_lim;
  logic [NUM_BPORTS-1:0]              s1_need;
  logic [NUM_BPORTS-1:0][NCELL_W-1:0] s1_draw;

  always_comb begin
    s1_nmax = nmax_of[s1_r.in_port];
    for (int p = 0; p < NUM_BPORTS; p++) begin
      logic [  QIDX_W-1:0] q;
      logic [CHARGE_W-1:0] now;
      logic [CHARGE_W-1:0] after;
      logic [CHARGE_W-1:0] rsv;
      logic [CHARGE_W-1:0] over_now;
      logic [CHARGE_W-1:0] over_after;
      q = qidx(p, s1_r.tc);
      now = i_charge[q];
      after = now + CHARGE_W'(s1_nmax);
      rsv = CHARGE_W'(i_reserve[q]);
      over_now = (now > rsv) ? now - rsv : '0;
      over_after = (after > rsv) ? after - rsv : '0;
      s1_lim[p] = (s1_r.drop == DROP_NONE) && s1_r.dest[p] && (after <= CHARGE_W'(i_qcfg[q].limit));
      s1_draw[p] = NCELL_W'(over_after - over_now);
      s1_need[p] = (over_after != over_now);
    end
  end

  // Stage 2: a copy that fits its reserve with this cycle's charge is taken
  // at once, because a release in the cycle before may not be in stage 1's
  // draw. The other copies go in port order, each against the pool left
  // after a full max_len draw by every earlier copy that needs the pool.
  logic [NUM_BPORTS-1:0] s2_fit;
  logic [NUM_BPORTS-1:0] s2_lim;
  logic [NUM_BPORTS-1:0] s2_need;
  logic [NUM_BPORTS-1:0] s2_admit;
  logic [    DRAW_W-1:0] s2_draw_sum;

  always_comb begin
    for (int p = 0; p < NUM_BPORTS; p++) begin
      logic [  QIDX_W-1:0] q;
      logic [CHARGE_W-1:0] after;
      q = qidx(p, s2_r.tc);
      after = i_charge[q] + CHARGE_W'(s2_nmax_r);
      s2_fit[p] = (s2_r.drop == DROP_NONE) && s2_r.dest[p] &&
                  (after <= CHARGE_W'(i_reserve[q])) && (after <= CHARGE_W'(i_qcfg[q].limit));
    end
    s2_lim  = s2_lim_r | s2_fit;
    s2_need = s2_need_r & ~s2_fit;
  end

  always_comb begin
    s2_draw_sum = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      int k;
      k = 0;
      for (int j = 0; j < p; j++) begin
        k = k + int'(s2_lim[j] && s2_need[j]);
      end
      s2_admit[p] = s2_lim[p] &&
                    (!s2_need[p] ||
                     (POOL_W'(s2_mult_r[k]) + POOL_W'(s2_draw_r[p]) <= s2_avail_r));
      if (s2_admit[p] && s2_need[p]) begin
        s2_draw_sum = s2_draw_sum + DRAW_W'(s2_draw_r[p]);
      end
    end
  end

  // Draws of this cycle and the five before, not yet in the free count
  logic [POOL_W-1:0] unseen;
  logic [DRAW_W-1:0] draw_now;

  assign unseen = POOL_W'(fresh_r) + POOL_W'(s3_v_r ? s3_draw_r : DRAW_W'(0));
  assign draw_now = (s3_v_r ? s3_draw_r : DRAW_W'(0)) + i_step_cells;

  // A raise step waits while a decision is in stages 1 and 2, because the
  // free count of stage 2 is taken in stage 1 and would miss the step. A step
  // taken beside a commit in stage 3 is counted with its draw.
  assign o_step_hold = s1_v_r || s2_v_r;
  assign o_step_room = (POOL_W'(i_avail) < unseen) ? '0 : POOL_W'(i_avail) - unseen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_v_r     <= 1'b0;
      s1_r       <= '0;
      s2_v_r     <= 1'b0;
      s2_r       <= '0;
      s2_nmax_r  <= '0;
      s2_lim_r   <= '0;
      s2_need_r  <= '0;
      s2_draw_r  <= '0;
      s2_mult_r  <= '0;
      s2_avail_r <= '0;
      s3_v_r     <= 1'b0;
      s3_r       <= '0;
      s3_nmax_r  <= '0;
      s3_admit_r <= '0;
      s3_draw_r  <= '0;
      drop_r     <= '0;
      hist_r     <= '0;
      fresh_r    <= '0;
    end else begin
      s1_v_r <= i_dec.valid && o_dec_ready;
      if (i_dec.valid && o_dec_ready) begin
        s1_r <= i_dec;
      end

      s2_v_r <= s1_v_r;
      if (s1_v_r) begin
        s2_r      <= s1_r;
        s2_nmax_r <= s1_nmax;
        s2_lim_r  <= s1_lim;
        s2_need_r <= s1_need;
        s2_draw_r <= s1_draw;
        for (int k = 0; k <= NUM_BPORTS; k++) begin
          s2_mult_r[k] <= DRAW_W'(k * int'(s1_nmax));
        end
        s2_avail_r <= (POOL_W'(i_avail) < unseen) ? '0 : POOL_W'(i_avail) - unseen;
      end

      s3_v_r <= s2_v_r;
      drop_r <= '0;
      if (s2_v_r) begin
        s3_r       <= s2_r;
        s3_nmax_r  <= s2_nmax_r;
        s3_admit_r <= s2_admit;
        s3_draw_r  <= s2_draw_sum;
        drop_r     <= (s2_r.drop == DROP_NONE) ? (s2_r.dest & ~s2_admit) : '0;
      end

      hist_r <= {hist_r[HIST-2:0], draw_now};
      fresh_r <= (DRAW_W + 3)'(draw_now) +
                 ((DRAW_W + 3)'(hist_r[0]) + (DRAW_W + 3)'(hist_r[1])) +
                 ((DRAW_W + 3)'(hist_r[2]) + (DRAW_W + 3)'(hist_r[3]));
    end
  end

  assign o_drop_no_cell = drop_r;
  assign o_drop_tc      = s3_r.tc;

  // Stage 3: commit
  always_comb begin
    o_dec_we = s3_v_r;
    o_dec_id = s3_r.id;
    o_dec_data = '{
        mcast: ($countones(s3_admit_r) > 1),
        tc: s3_r.tc,
        reason: s3_r.reason,
        ts_req: s3_r.ts_req,
        tag: s3_r.tag,
        ptp: s3_r.ptp,
        key: s3_r.key,
        ts_hit: s3_r.ts_hit,
        ts_corr: s3_r.ts_corr
    };
    o_note = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (s3_v_r && (s3_r.in_port == PORT_W'(p))) begin
        o_note[p] = '{
            valid: 1'b1,
            id: s3_r.id,
            keep: (s3_admit_r != '0),
            mask: s3_admit_r,
            tc: s3_r.tc,
            nmax: s3_nmax_r
        };
      end
    end
  end

  assign o_next_valid   = s2_v_r;
  assign o_next_id      = s2_r.id;
  assign o_next_port    = s2_r.in_port;

  assign o_commit       = s3_v_r;
  assign o_copy         = s3_v_r ? s3_admit_r : '0;
  assign o_commit_id    = s3_r.id;
  assign o_commit_port  = s3_r.in_port;
  assign o_commit_tc    = s3_r.tc;
  assign o_commit_cells = s3_nmax_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec.valid && !o_dec_ready) |=> (i_dec.valid && $stable(
      i_dec
  )));

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({s1_v_r, s2_v_r, s3_v_r}));
`endif

endmodule

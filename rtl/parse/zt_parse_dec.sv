// =============================================================================
// zt_parse_dec.sv : decision buffer and destination of one lane
// =============================================================================

module zt_parse_dec
  import zt_pkg::*;
  import zt_parse_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,
    input  logic                       i_pre_valid,
    input  pre_dec_t                   i_pre,
    input  lkp_rsp_t                   i_lkp_rsp,
    input  ts_lkp_rsp_t                i_ts_lkp_rsp,
    output logic                       o_pend_wait,
    output dec_t                       o_dec,
    input  logic                       i_dec_taken,
    output port_evt_t                  o_evt
);

  localparam logic [PORT_W-1:0] IN_PORT = PORT_W'(LANE);
  localparam logic [NUM_BPORTS-1:0] IN_BIT = NUM_BPORTS'(1) << LANE;
  localparam logic [NUM_BPORTS-1:0] HOST_BIT = NUM_BPORTS'(1) << HOST_PORT;

  // Shared configuration record, partly read here
  /* verilator lint_off UNUSEDSIGNAL */
  port_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = i_port_cfg[LANE];

  // ===========================================================================
  // Pending queue
  // ===========================================================================

  // Decisions that wait for a lookup answer or for the arbiter are kept in
  // arrival order, and only the oldest may form. Entries are packed from slot
  // 0, and each answer goes to the one entry that waits for it. The output
  // register is freed by the arbiter's registered taken pulse, a cycle after
  // the take, so no path runs from the arbiter's pick into this queue.
  pre_dec_t [PEND_SLOTS-1:0] pend_r;
  logic     [PEND_SLOTS-1:0] pend_valid_r;
  pre_dec_t [PEND_SLOTS-1:0] pend_upd;
  pre_dec_t [PEND_SLOTS-1:0] pend_nxt;
  logic     [PEND_SLOTS-1:0] pend_valid_nxt;
  logic     [PEND_SLOTS-1:0] lk_waiting;
  logic     [PEND_SLOTS-1:0] ts_waiting;
  logic     [    PEND_W-1:0] pend_count;
  logic     [    PEND_W-1:0] push_at;
  logic                      dec_valid_r;
  dec_t                      dec_data_r;

  pre_dec_t                  src;
  logic                      src_ready;
  logic                      out_free;
  logic                      form;
  logic                      pop;
  logic                      push;

  assign src         = pend_valid_r[0] ? pend_r[0] : i_pre;
  assign src_ready   = (pend_valid_r[0] || i_pre_valid) && !src.lk_wait && !src.ts_wait;
  assign out_free    = !dec_valid_r || i_dec_taken;
  assign form        = src_ready && out_free;
  assign pop         = form && pend_valid_r[0];
  assign push        = i_pre_valid && !(form && !pend_valid_r[0]);

  always_comb begin
    pend_count = '0;
    for (int k = 0; k < PEND_SLOTS; k++) begin
      lk_waiting[k] = pend_valid_r[k] && pend_r[k].lk_wait;
      ts_waiting[k] = pend_valid_r[k] && pend_r[k].ts_wait;
      pend_count    = pend_count + PEND_W'(pend_valid_r[k]);
    end
  end

  assign o_pend_wait = |lk_waiting;

  // Answers first, then the shift on a pop, then the new entry
  always_comb begin
    for (int k = 0; k < PEND_SLOTS; k++) begin
      pend_upd[k] = pend_r[k];
      if (lk_waiting[k] && i_lkp_rsp.valid) begin
        pend_upd[k].lk      = i_lkp_rsp;
        pend_upd[k].lk_wait = 1'b0;
      end
      if (ts_waiting[k] && i_ts_lkp_rsp.valid) begin
        pend_upd[k].ts_wait = 1'b0;
        pend_upd[k].ts_hit  = i_ts_lkp_rsp.hit;
        pend_upd[k].ts_corr = i_ts_lkp_rsp.corr;
      end
    end

    push_at = pend_count - PEND_W'(pop);
    for (int k = 0; k < PEND_SLOTS; k++) begin
      if (pop && k < PEND_SLOTS - 1) begin
        pend_nxt[k]       = pend_upd[k+1];
        pend_valid_nxt[k] = pend_valid_r[k+1];
      end else begin
        pend_nxt[k]       = pend_upd[k];
        pend_valid_nxt[k] = pend_valid_r[k] && !(pop && k == PEND_SLOTS - 1);
      end
      if (push && push_at == PEND_W'(k)) begin
        pend_nxt[k]       = i_pre;
        pend_valid_nxt[k] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Destination, drop and reason
  // ===========================================================================

  logic    [NUM_BPORTS-1:0] tx_mask;
  logic    [NUM_BPORTS-1:0] base;
  logic    [NUM_BPORTS-1:0] reach;
  logic    [NUM_BPORTS-1:0] dest;
  logic                     flooded;
  drop_e                    drop;
  reason_e                  reason;
  dec_t                     dec_nxt;

  always_comb begin
    for (int p = 0; p < NUM_BPORTS; p++) begin
      tx_mask[p] = i_port_cfg[p].tx_en;
    end
  end

  always_comb begin
    if (src.direct) begin
      base = {1'b0, src.host_mask};
    end else if (!src.lk_need) begin
      base = '0;
    end else if (src.lk.hit) begin
      base = src.lk.port_mask;
    end else begin
      base = cfg.flood_mask;
    end
    flooded = !src.direct && src.lk_need && !src.lk.hit;

    if (src.trap) begin
      reach = HOST_BIT;
    end else if (src.copy) begin
      reach = base | HOST_BIT;
    end else begin
      reach = base;
    end
    dest = reach & ~IN_BIT & tx_mask;

    if (src.rx_err) begin
      drop = DROP_RX_ERR;
    end else if (!cfg.rx_en) begin
      drop = DROP_PORT_OFF;
    end else if (src.discard) begin
      drop = DROP_PTP_DISC;
    end else if (dest == '0) begin
      drop = DROP_NO_DEST;
    end else begin
      drop = DROP_NONE;
    end

    if (!dest[HOST_PORT]) begin
      reason = RSN_NONE;
    end else if (src.trap) begin
      reason = RSN_PTP_TRAP;
    end else if (src.copy) begin
      reason = RSN_PTP_COPY;
    end else if (flooded) begin
      reason = RSN_FLOOD;
    end else begin
      reason = RSN_FDB;
    end
  end

  always_comb begin
    dec_nxt          = '0;
    dec_nxt.valid    = 1'b1;
    dec_nxt.id       = src.id;
    dec_nxt.in_port  = IN_PORT;
    dec_nxt.dest     = dest;
    dec_nxt.tc       = src.tc;
    dec_nxt.urgent   = src.urgent;
    dec_nxt.drop     = drop;
    dec_nxt.reason   = reason;
    dec_nxt.sh_valid = !src.direct && src.lk_need && src.lk.hit && src.lk.sh_valid;
    dec_nxt.sh       = dec_nxt.sh_valid ? src.lk.sh : '0;
    dec_nxt.ts_req   = src.ts_req;
    dec_nxt.tag      = src.tag;
    dec_nxt.ptp      = src.ptp;
    dec_nxt.key      = src.key;
    dec_nxt.ts_hit   = src.ts_hit;
    dec_nxt.ts_corr  = src.ts_corr;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  port_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
      dec_valid_r  <= 1'b0;
      evt_r        <= '0;
    end else begin
      pend_valid_r <= pend_valid_nxt;

      if (form) begin
        dec_valid_r <= 1'b1;
      end else if (i_dec_taken) begin
        dec_valid_r <= 1'b0;
      end

      evt_r               <= '0;
      evt_r.ptp_discarded <= form && drop == DROP_PTP_DISC && src.discard_count;
      evt_r.drop_dest     <= form && drop == DROP_NO_DEST;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_r <= pend_nxt;

    if (form) begin
      dec_data_r <= dec_nxt;
    end
  end

  always_comb begin
    o_dec       = dec_data_r;
    o_dec.valid = dec_valid_r;
  end

  assign o_evt = evt_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // A new trigger always finds a free slot
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pre_valid |-> !pend_valid_r[PEND_SLOTS-1] || form);

  // Never more pending than slots, entries packed from slot 0
  a_pend_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(pend_count) + 32'(push) - 32'(pop) <= PEND_SLOTS);

  for (genvar k = 1; k < PEND_SLOTS; k++) begin : g_pend_checks
    a_pend_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid_r[k] |-> pend_valid_r[k-1]);
  end

  // Decision held until its taken pulse, which comes only for a decision
  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec.valid && !i_dec_taken |=> o_dec.valid && $stable(
      o_dec
  ));

  a_taken_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_taken |-> o_dec.valid);

  // A two-step answer always finds its decision waiting in the queue
  a_ts_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ts_lkp_rsp.valid |-> |ts_waiting);

  // At most one entry waits for each kind of answer
  a_ts_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(ts_waiting) <= 1);

  a_lk_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(lk_waiting) <= 1);

  // A waiting decision never meets a second answer
  a_wait_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pre_valid && i_pre.lk_wait |-> !o_pend_wait);

  // Decisions form in trigger order. Each trigger is numbered here, and the
  // number travels beside its entry.
  int unsigned trig_seq_r;
  int unsigned form_seq_r;
  int unsigned seq_r      [PEND_SLOTS];
  int unsigned src_seq;

  assign src_seq = pend_valid_r[0] ? seq_r[0] : trig_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_seq_r <= 0;
      form_seq_r <= 0;
    end else begin
      trig_seq_r <= trig_seq_r + 32'(i_pre_valid);
      form_seq_r <= form_seq_r + 32'(form);
      for (int k = 0; k < PEND_SLOTS; k++) begin
        if (pop && k < PEND_SLOTS - 1) begin
          seq_r[k] <= seq_r[k+1];
        end
        if (push && push_at == PEND_W'(k)) begin
          seq_r[k] <= trig_seq_r;
        end
      end
    end
  end

  a_form_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) form |-> src_seq == form_seq_r);

  // Empty destination is always reported as a drop
  a_no_dest_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec.valid && o_dec.dest == '0 |-> o_dec.drop != DROP_NONE);

  // The ingress port never appears in its own destination
  a_no_hairpin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec.valid |-> !o_dec.dest[LANE]);

`endif

endmodule

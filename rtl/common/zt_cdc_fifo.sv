// =============================================================================
// zt_cdc_fifo.sv : asynchronous FIFO with two-sided reset
// =============================================================================

module zt_cdc_fifo #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 8,
    parameter int STAGES = 2,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    // Write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_en,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_full,
    output logic             o_wr_busy,

    // Read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    input  logic             i_rd_en,
    output logic [WIDTH-1:0] o_rd_data,
    output logic             o_rd_valid,
    output logic             o_rd_busy
);

  localparam int PTR_W = ADDR_W + 1;
  localparam int DRAIN = 3 * (STAGES + 1);
  localparam int DRAIN_W = $clog2(DRAIN + 1);

  // ===========================================================================
  // Reset handshake
  // ===========================================================================

  // A side in reset raises req and holds until it sees ack. The other side
  // holds while it sees req, clears its pointer and returns req as ack, also
  // while it is in reset itself, so ack low always means req was seen low. A
  // side reset again soon after an exchange may still see the old ack, so req
  // rises only once ack has been seen low. A pointer is cleared only while the
  // other side is known to hold, so a running side never sees it fall to zero.
  //
  // Nothing in this loop has a known value at power-up, where both sides are
  // in reset. A side in reset that also sees the other side in reset
  // therefore drops req and clears its own synchronizers of req and ack.
  // Dropping req can leave the answer to it on its way back, so req rises
  // again only after DRAIN more cycles, one round trip with the other clock
  // up to twice as slow. Both sides in reset only happens with the core in
  // reset, so the longer restart is never seen by a frame.
  logic wr_pend_r;
  logic wr_req_r;
  logic wr_ack_r;
  logic wr_hold;
  logic wr_clear;
  logic wr_both_down;
  logic wr_rst_n_seen;
  logic [DRAIN_W-1:0] wr_drain_r;
  logic wr_req_seen;
  logic wr_ack_seen;

  logic rd_pend_r;
  logic rd_req_r;
  logic rd_ack_r;
  logic rd_hold;
  logic rd_clear;
  logic rd_both_down;
  logic rd_rst_n_seen;
  logic [DRAIN_W-1:0] rd_drain_r;
  logic rd_req_seen;
  logic rd_ack_seen;

  zt_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_rst_to_wr (
      .i_clk  (i_wr_clk),
      .i_rst_n(1'b1),
      .i_d    (i_rd_rst_n),
      .o_q    (wr_rst_n_seen)
  );

  zt_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_rst_to_rd (
      .i_clk  (i_rd_clk),
      .i_rst_n(1'b1),
      .i_d    (i_wr_rst_n),
      .o_q    (rd_rst_n_seen)
  );

  assign wr_both_down = !i_wr_rst_n && !wr_rst_n_seen;
  assign rd_both_down = !i_rd_rst_n && !rd_rst_n_seen;

  zt_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_sync_to_wr (
      .i_clk  (i_wr_clk),
      .i_rst_n(!wr_both_down),
      .i_d    ({rd_req_r, rd_ack_r}),
      .o_q    ({wr_req_seen, wr_ack_seen})
  );

  zt_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_sync_to_rd (
      .i_clk  (i_rd_clk),
      .i_rst_n(!rd_both_down),
      .i_d    ({wr_req_r, wr_ack_r}),
      .o_q    ({rd_req_seen, rd_ack_seen})
  );

  // Write side exchange
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_pend_r <= 1'b1;
      if (wr_both_down) begin
        wr_req_r <= 1'b0;
      end else if (wr_drain_r == '0 && !wr_ack_seen) begin
        wr_req_r <= 1'b1;
      end
    end else if (wr_pend_r && !wr_req_r && wr_drain_r == '0 && !wr_ack_seen) begin
      wr_req_r <= 1'b1;
    end else if (wr_req_r && wr_ack_seen) begin
      wr_req_r  <= 1'b0;
      wr_pend_r <= 1'b0;
    end
    wr_ack_r <= wr_req_seen;
    if (wr_both_down) begin
      wr_drain_r <= DRAIN_W'(DRAIN);
    end else if (wr_drain_r != '0) begin
      wr_drain_r <= wr_drain_r - DRAIN_W'(1);
    end
  end

  // Read side exchange
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_pend_r <= 1'b1;
      if (rd_both_down) begin
        rd_req_r <= 1'b0;
      end else if (rd_drain_r == '0 && !rd_ack_seen) begin
        rd_req_r <= 1'b1;
      end
    end else if (rd_pend_r && !rd_req_r && rd_drain_r == '0 && !rd_ack_seen) begin
      rd_req_r <= 1'b1;
    end else if (rd_req_r && rd_ack_seen) begin
      rd_req_r  <= 1'b0;
      rd_pend_r <= 1'b0;
    end
    rd_ack_r <= rd_req_seen;
    if (rd_both_down) begin
      rd_drain_r <= DRAIN_W'(DRAIN);
    end else if (rd_drain_r != '0) begin
      rd_drain_r <= rd_drain_r - DRAIN_W'(1);
    end
  end

  assign wr_hold   = !i_wr_rst_n || wr_pend_r || wr_req_seen;
  assign rd_hold   = !i_rd_rst_n || rd_pend_r || rd_req_seen;
  assign wr_clear  = wr_req_seen || (wr_req_r && wr_ack_seen);
  assign rd_clear  = rd_req_seen || (rd_req_r && rd_ack_seen);
  assign o_wr_busy = wr_hold;
  assign o_rd_busy = rd_hold;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [WIDTH-1:0] mem_r        [DEPTH];

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic [PTR_W-1:0] wr_bin_r;
  logic [PTR_W-1:0] wr_bin_nxt;
  logic [PTR_W-1:0] wr_gray_r;
  logic [PTR_W-1:0] wr_rd_gray;
  logic [PTR_W-1:0] wr_full_gray;
  logic             wr_push;

  logic [PTR_W-1:0] rd_bin_r;
  logic [PTR_W-1:0] rd_bin_nxt;
  logic [PTR_W-1:0] rd_gray_r;
  logic [PTR_W-1:0] rd_wr_gray;
  logic             rd_pop;

  assign wr_push      = i_wr_en && !wr_hold && !o_wr_full;
  assign wr_bin_nxt   = wr_bin_r + PTR_W'(1);
  assign wr_full_gray = {~wr_rd_gray[PTR_W-1:PTR_W-2], wr_rd_gray[PTR_W-3:0]};
  assign o_wr_full    = (wr_gray_r == wr_full_gray);

  always_ff @(posedge i_wr_clk) begin
    if (wr_clear) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else if (wr_push) begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= wr_bin_nxt ^ (wr_bin_nxt >> 1);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[wr_bin_r[ADDR_W-1:0]] <= i_wr_data;
    end
  end

  zt_sync #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_rd_ptr (
      .i_clk  (i_wr_clk),
      .i_rst_n(!wr_hold),
      .i_d    (rd_gray_r),
      .o_q    (wr_rd_gray)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  assign o_rd_valid = !rd_hold && (rd_gray_r != rd_wr_gray);
  assign rd_pop     = i_rd_en && o_rd_valid;
  assign rd_bin_nxt = rd_bin_r + PTR_W'(1);
  assign o_rd_data  = mem_r[rd_bin_r[ADDR_W-1:0]];

  always_ff @(posedge i_rd_clk) begin
    if (rd_clear) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else if (rd_pop) begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= rd_bin_nxt ^ (rd_bin_nxt >> 1);
    end
  end

  zt_sync #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_wr_ptr (
      .i_clk  (i_rd_clk),
      .i_rst_n(!rd_hold),
      .i_d    (wr_gray_r),
      .o_q    (rd_wr_gray)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << ADDR_W) && ADDR_W >= 2)
    else $error("zt_cdc_fifo depth must be a power of two, at least 4");
  end

  a_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    (i_wr_en && !wr_hold) |-> !o_wr_full);

  a_no_underflow :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) i_rd_en |-> o_rd_valid);

  // The pointer may drop to zero in the last cycle of a hold
  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (wr_hold) $past(
      wr_hold
  ) || $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1);

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (rd_hold) $past(
      rd_hold
  ) || $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1);

  a_wr_clear_in_hold :
  assert property (@(posedge i_wr_clk) wr_clear |-> wr_hold);

  a_rd_clear_in_hold :
  assert property (@(posedge i_rd_clk) rd_clear |-> rd_hold);

  a_wr_req_pending :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_req_r |-> wr_pend_r);

  a_rd_req_pending :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_req_r |-> rd_pend_r);

  a_wr_req_after_drain :
  assert property (@(posedge i_wr_clk) !$rose(wr_req_r) || $past(wr_drain_r) == '0);

  a_rd_req_after_drain :
  assert property (@(posedge i_rd_clk) !$rose(rd_req_r) || $past(rd_drain_r) == '0);
`endif

endmodule

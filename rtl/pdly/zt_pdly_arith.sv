// =============================================================================
// zt_pdly_arith.sv : shared sequential multiplier and divider
// =============================================================================

module zt_pdly_arith
  import zt_pkg::*;
  import zt_pdly_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,

  input  arith_req_t [NUM_CLIENTS-1:0] i_req,
  output logic       [NUM_CLIENTS-1:0] o_done,
  output arith_rsp_t                   o_rsp
);

  localparam int CLIENT_W = $clog2(NUM_CLIENTS);

  typedef enum logic [1:0] {
    S_IDLE = 2'd0,
    S_STEP = 2'd1,
    S_DONE = 2'd2
  } state_e;

  // ===========================================================================
  // Round-robin pick
  // ===========================================================================

  localparam int PAD_CLIENTS = 1 << CLIENT_W;

  logic       [   CLIENT_W-1:0] last_r;
  logic       [   CLIENT_W-1:0] pick;
  logic                         pick_valid;
  arith_req_t [PAD_CLIENTS-1:0] req_pad;

  // Requests padded to the index range, so no pick reads past the clients
  assign req_pad = $bits(req_pad)'(i_req);

  always_comb begin
    pick       = last_r;
    pick_valid = 1'b0;
    for (int k = NUM_CLIENTS; k >= 1; k--) begin
      int unsigned idx;
      idx = int'(last_r) + k;
      if (idx >= NUM_CLIENTS) begin
        idx = idx - NUM_CLIENTS;
      end
      if (req_pad[CLIENT_W'(idx)].valid) begin
        pick       = CLIENT_W'(idx);
        pick_valid = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Operation
  // ===========================================================================

  state_e              state_r;
  logic [CLIENT_W-1:0] owner_r;
  arith_op_e           op_r;
  logic                neg_r;
  logic                ovf_r;
  logic [ARG_B_W-1:0]  b_r;
  logic [ACC_W-1:0]    acc_r;
  logic [STEPS-1:0]    bits_r;
  logic [STEP_W-1:0]   step_r;

  // The valid bit was used by the pick
  /* verilator lint_off UNUSEDSIGNAL */
  arith_req_t          start_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ARG_A_W-1:0]  a_mag;
  logic [ACC_W-1:0]    div_start;
  logic [ACC_W-1:0]    acc_shift;
  logic [ACC_W:0]      rem_try;
  logic [ACC_W-1:0]    mul_round;
  logic [STEPS:0]      div_round;
  logic [VALUE_W-1:0]  mag_value;

  assign start_req = req_pad[pick];
  assign a_mag     = start_req.a[ARG_A_W-1] ? ARG_A_W'(-start_req.a) : ARG_A_W'(start_req.a);
  assign div_start = ACC_W'(a_mag) << DIV_HEAD;
  assign acc_shift = acc_r << 1;
  assign rem_try   = {1'b0, acc_shift} - {{(ACC_W - ARG_B_W + 1) {1'b0}}, b_r};
  assign mul_round = acc_r + (ACC_W'(1) << (RATIO_SHIFT - 1));
  assign div_round = {1'b0, bits_r} + 1'b1;

  always_comb begin
    if (op_r == OP_MUL) begin
      mag_value = VALUE_W'(mul_round >> RATIO_SHIFT);
    end else if (div_round[STEPS]) begin
      // Exactly 2^31 after rounding
      mag_value = VALUE_W'({1'b0, {(RATIO_W - 1) {1'b1}}});
    end else begin
      mag_value = VALUE_W'(div_round[STEPS:1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      last_r  <= '0;
      owner_r <= '0;
      op_r    <= OP_MUL;
      neg_r   <= 1'b0;
      ovf_r   <= 1'b0;
      b_r     <= '0;
      acc_r   <= '0;
      bits_r  <= '0;
      step_r  <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (pick_valid) begin
            state_r <= S_STEP;
            owner_r <= pick;
            last_r  <= pick;
            op_r    <= start_req.op;
            b_r     <= start_req.b;
            step_r  <= '0;
            if (start_req.op == OP_MUL) begin
              neg_r  <= start_req.a[RATIO_W-1];
              ovf_r  <= 1'b0;
              acc_r  <= '0;
              bits_r <= start_req.a[RATIO_W-1] ? RATIO_W'(-start_req.a[RATIO_W-1:0]) :
                                                 start_req.a[RATIO_W-1:0];
            end else begin
              neg_r  <= start_req.a[ARG_A_W-1];
              ovf_r  <= (start_req.b == '0) || (div_start >= ACC_W'(start_req.b));
              acc_r  <= div_start;
              bits_r <= '0;
            end
          end
        end

        S_STEP: begin
          if (op_r == OP_MUL) begin
            acc_r  <= acc_shift + (bits_r[STEPS-1] ? ACC_W'(b_r) : '0);
            bits_r <= bits_r << 1;
          end else if (!rem_try[ACC_W]) begin
            acc_r  <= rem_try[ACC_W-1:0];
            bits_r <= {bits_r[STEPS-2:0], 1'b1};
          end else begin
            acc_r  <= acc_shift;
            bits_r <= {bits_r[STEPS-2:0], 1'b0};
          end
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(STEPS - 1)) begin
            state_r <= S_DONE;
          end
        end

        default: begin
          state_r <= S_IDLE;
        end
      endcase
    end
  end

  // The answer lasts the one cycle in which the client still requests
  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      o_done[c] = (state_r == S_DONE) && (owner_r == CLIENT_W'(c));
    end
    o_rsp.ovf   = ovf_r;
    o_rsp.value = neg_r ? -signed'(mag_value) : signed'(mag_value);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Requests are held until served
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_check
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[c].valid && !o_done[c] |=> i_req[c].valid)
    else $error("arithmetic request of client %0d withdrawn", c);

    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != S_IDLE && owner_r == CLIENT_W'(c) |-> $stable(
        i_req[c].a
    ) && $stable(
        i_req[c].b
    ))
    else $error("arithmetic operands of client %0d changed", c);
  end

  a_done_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_done))
  else $error("more than one arithmetic answer");
`endif

endmodule

// =============================================================================
// zt_servo_regs.sv : servo register window and interrupt
// =============================================================================

module zt_servo_regs
  import zt_pkg::*;
  import zt_servo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,

  input  reg_req_t                        i_reg_req,
  output reg_rsp_t                        o_reg_rsp,

  output servo_cfg_t                      o_cfg,
  output logic                            o_rearm,
  output logic                            o_adj_write,
  output logic signed [ADJ_W-1:0]         o_adj_wdata,

  input  servo_status_t                   i_status,
  input  servo_irq_t                      i_irq_set,
  input  logic signed [ADJ_W-1:0]         i_adj,
  input  logic signed [31:0]              i_slew,
  input  logic [63:0]                     i_offset,
  input  logic [63:0]                     i_delay,
  input  logic [31:0]                     i_sync_count,

  output logic                            o_irq
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [31:0]        ctrl_r;
  logic [31:0]        kp_r;
  logic [31:0]        ki_r;
  logic [31:0]        slew_max_r;
  logic [31:0]        adj_range_r;
  logic [31:0]        lock_bound_r;
  logic [31:0]        lock_count_r;
  logic [31:0]        offset_limit_r;
  logic [31:0]        sync_timeout_r;
  servo_irq_t         irq_status_r;
  servo_irq_t         irq_enable_r;
  logic [31:0]        offset_hi_r;
  logic [31:0]        delay_hi_r;
  reg_rsp_t           rsp_r;
  logic               rearm_r;
  logic               adj_write_r;
  logic [31:0]        adj_wdata_r;

  logic               write;
  logic               read;
  logic [31:0]        byte_mask;
  logic               known;
  logic [31:0]        rdata;

  assign write = i_reg_req.valid && i_reg_req.write;
  assign read  = i_reg_req.valid && !i_reg_req.write;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{i_reg_req.strb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [31:0] mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  // ===========================================================================
  // Read decode
  // ===========================================================================

  always_comb begin
    known = 1'b1;
    rdata = '0;
    case (i_reg_req.addr)
      R_CTRL:         rdata = ctrl_r;
      R_CMD:          rdata = '0;
      R_STATUS:       rdata = 32'(i_status);
      R_IRQ_STATUS:   rdata = 32'(irq_status_r);
      R_IRQ_ENABLE:   rdata = 32'(irq_enable_r);
      R_KP:           rdata = kp_r;
      R_KI:           rdata = ki_r;
      R_SLEW_MAX:     rdata = slew_max_r;
      R_ADDEND_RANGE: rdata = adj_range_r;
      R_LOCK_BOUND:   rdata = lock_bound_r;
      R_LOCK_COUNT:   rdata = lock_count_r;
      R_OFFSET_LIMIT: rdata = offset_limit_r;
      R_SYNC_TIMEOUT: rdata = sync_timeout_r;
      R_ADJUST:       rdata = i_adj;
      R_OFFSET_LO:    rdata = i_offset[31:0];
      R_OFFSET_HI:    rdata = offset_hi_r;
      R_DELAY_LO:     rdata = i_delay[31:0];
      R_DELAY_HI:     rdata = delay_hi_r;
      R_SLEW:         rdata = i_slew;
      R_SYNC_COUNT:   rdata = i_sync_count;
      default:        known = 1'b0;
    endcase
  end

  // ===========================================================================
  // Write and response
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r         <= CTRL_RESET;
      kp_r           <= KP_RESET;
      ki_r           <= KI_RESET;
      slew_max_r     <= SLEW_MAX_RESET;
      adj_range_r    <= ADDEND_RANGE_RESET;
      lock_bound_r   <= LOCK_BOUND_RESET;
      lock_count_r   <= LOCK_COUNT_RESET;
      offset_limit_r <= OFFSET_LIMIT_RESET;
      sync_timeout_r <= SYNC_TIMEOUT_RESET;
      irq_enable_r   <= '0;
      offset_hi_r    <= '0;
      delay_hi_r     <= '0;
      rsp_r          <= '0;
      rearm_r        <= 1'b0;
      adj_write_r    <= 1'b0;
      adj_wdata_r    <= '0;
    end else begin
      rsp_r.ready <= i_reg_req.valid;
      rsp_r.err   <= i_reg_req.valid && !known;
      rsp_r.rdata <= read && known ? rdata : '0;
      rearm_r     <= 1'b0;
      adj_write_r <= 1'b0;

      if (read && i_reg_req.addr == R_OFFSET_LO) begin
        offset_hi_r <= i_offset[63:32];
      end
      if (read && i_reg_req.addr == R_DELAY_LO) begin
        delay_hi_r <= i_delay[63:32];
      end

      if (write) begin
        case (i_reg_req.addr)
          R_CTRL:         ctrl_r <= merge(ctrl_r, i_reg_req.wdata, byte_mask & 32'h00FF_FF1F);
          R_CMD:          rearm_r <= i_reg_req.strb[0] && i_reg_req.wdata[0];
          R_IRQ_ENABLE: begin
            irq_enable_r <= servo_irq_t'(merge(32'(irq_enable_r), i_reg_req.wdata,
                                               byte_mask & 32'h0000_000F));
          end
          R_KP:           kp_r <= merge(kp_r, i_reg_req.wdata, byte_mask);
          R_KI:           ki_r <= merge(ki_r, i_reg_req.wdata, byte_mask);
          R_SLEW_MAX:     slew_max_r <= merge(slew_max_r, i_reg_req.wdata, byte_mask & 32'h7FFF_FFFF);
          R_ADDEND_RANGE: adj_range_r <= merge(adj_range_r, i_reg_req.wdata, byte_mask & 32'h7FFF_FFFF);
          R_LOCK_BOUND:   lock_bound_r <= merge(lock_bound_r, i_reg_req.wdata, byte_mask);
          R_LOCK_COUNT:   lock_count_r <= merge(lock_count_r, i_reg_req.wdata, byte_mask & 32'h0000_FFFF);
          R_OFFSET_LIMIT: offset_limit_r <= merge(offset_limit_r, i_reg_req.wdata, byte_mask);
          R_SYNC_TIMEOUT: sync_timeout_r <= merge(sync_timeout_r, i_reg_req.wdata, byte_mask);
          R_ADJUST: begin
            adj_write_r <= 1'b1;
            adj_wdata_r <= merge(i_adj, i_reg_req.wdata, byte_mask);
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  // A new event wins over a clear of the same bit in one cycle.
  logic [3:0] irq_clear;

  assign irq_clear = (write && i_reg_req.addr == R_IRQ_STATUS && i_reg_req.strb[0])
                   ? i_reg_req.wdata[3:0] : 4'd0;

  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= servo_irq_t'((32'(irq_status_r) & ~32'(irq_clear)) | 32'(i_irq_set));
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    o_cfg.en           = ctrl_r[0];
    o_cfg.p2p          = ctrl_r[1];
    o_cfg.filt         = ctrl_r[4:2];
    o_cfg.dreq_n       = ctrl_r[15:8];
    o_cfg.domain       = ctrl_r[23:16];
    o_cfg.kp           = kp_r;
    o_cfg.ki           = ki_r;
    o_cfg.slew_max     = slew_max_r[CLAMP_W-1:0];
    o_cfg.adj_range    = adj_range_r[CLAMP_W-1:0];
    o_cfg.lock_bound   = lock_bound_r;
    o_cfg.lock_count   = lock_count_r[15:0];
    o_cfg.offset_limit = offset_limit_r;
    o_cfg.sync_timeout = sync_timeout_r;
  end

  assign o_reg_rsp   = rsp_r;
  assign o_rearm     = rearm_r;
  assign o_adj_write = adj_write_r;
  assign o_adj_wdata = adj_wdata_r;
  assign o_irq       = irq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rsp_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid |=> o_reg_rsp.ready)
  else $error("register access not answered in the next cycle");

  a_rsp_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.ready |-> $past(
      i_reg_req.valid
  ))
  else $error("register response without an access");
`endif

endmodule

// =============================================================================
// zt_pdly_regs.sv : peer-delay register window
// =============================================================================

module zt_pdly_regs
  import zt_pkg::*;
  import zt_pdly_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  input  reg_req_t                         i_reg_req,
  output reg_rsp_t                         o_reg_rsp,

  output pdly_cfg_t    [NUM_PORTS-1:0]     o_cfg,
  output logic         [MAC_W-1:0]         o_src_mac,
  output logic         [7:0]               o_domain,
  output logic         [7:0]               o_rr_domain,
  output logic         [15:0]              o_rr_window,

  input  pdly_status_t [NUM_PORTS-1:0]     i_status,
  input  logic [NUM_PORTS-1:0]             i_discard,
  input  logic signed  [RATIO_W-1:0]       i_eps_meas,
  input  logic                             i_rr_valid,
  input  logic                             i_rr_update,
  input  logic                             i_rr_reject,

  output logic                             o_irq
);

  localparam int IRQ_W = NUM_PORTS + 1;

  // Offsets
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_SRC_MAC_LO = 12'h004;
  localparam logic [11:0] A_SRC_MAC_HI = 12'h008;
  localparam logic [11:0] A_RR_WINDOW = 12'h00C;
  localparam logic [11:0] A_EPS_MEAS = 12'h010;
  localparam logic [11:0] A_RR_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h01C;

  localparam logic [4:0] P_CTRL = 5'h00;
  localparam logic [4:0] P_INTERVAL = 5'h04;
  localparam logic [4:0] P_TIMEOUT = 5'h08;
  localparam logic [4:0] P_MLD = 5'h0C;
  localparam logic [4:0] P_NRR = 5'h10;
  localparam logic [4:0] P_STATUS = 5'h14;
  localparam logic [4:0] P_DELAY = 5'h18;

  localparam logic [31:0] CTRL_RESET = 32'h0008_0401;
  localparam logic [31:0] CTRL_MASK = 32'hFFFF_0F03;
  localparam logic [31:0] INTERVAL_RESET = 32'd62_500_000;
  localparam logic [31:0] TIMEOUT_RESET = 32'd625_000;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [15:0]                    ctrl_r;
  logic [31:0]                    mac_lo_r;
  logic [15:0]                    mac_hi_r;
  logic [15:0]                    window_r;
  logic [IRQ_W-1:0]               irq_status_r;
  logic [IRQ_W-1:0]               irq_enable_r;
  logic [15:0]                    rr_count_r;
  logic [NUM_PORTS-1:0][31:0]     port_ctrl_r;
  logic [NUM_PORTS-1:0][31:0]     interval_r;
  logic [NUM_PORTS-1:0][31:0]     timeout_r;

  logic                           access;
  logic                           is_write;
  logic                           in_port_area;
  logic [2:0]                     port_sel;
  logic [4:0]                     port_off;
  logic [31:0]                    wdata;
  logic [31:0]                    rdata;
  logic                           hit;

  assign access       = i_reg_req.valid;
  assign is_write     = i_reg_req.valid && i_reg_req.write;
  assign in_port_area = (i_reg_req.addr[11:8] == 4'h1);
  assign port_sel     = i_reg_req.addr[7:5];
  assign port_off     = i_reg_req.addr[4:0];

  // Read data and address check
  always_comb begin
    rdata = '0;
    hit   = 1'b1;
    wdata = i_reg_req.wdata;
    if (in_port_area) begin
      case (port_off)
        P_CTRL:     rdata = port_ctrl_r[port_sel];
        P_INTERVAL: rdata = interval_r[port_sel];
        P_TIMEOUT:  rdata = timeout_r[port_sel];
        P_MLD:      rdata = i_status[port_sel].mld;
        P_NRR:      rdata = i_status[port_sel].nrr;
        P_STATUS: begin
          rdata[0]     = i_status[port_sel].mld_valid;
          rdata[1]     = i_status[port_sel].nrr_valid;
          rdata[2]     = i_status[port_sel].open;
          rdata[31:16] = i_status[port_sel].seq;
        end
        P_DELAY:    rdata = i_status[port_sel].delay;
        default:    hit = 1'b0;
      endcase
    end else begin
      case (i_reg_req.addr)
        A_CTRL:       rdata = {16'd0, ctrl_r};
        A_SRC_MAC_LO: rdata = mac_lo_r;
        A_SRC_MAC_HI: rdata = {16'd0, mac_hi_r};
        A_RR_WINDOW:  rdata = {16'd0, window_r};
        A_EPS_MEAS:   rdata = i_eps_meas;
        A_RR_STATUS:  rdata = {rr_count_r, 15'd0, i_rr_valid};
        A_IRQ_STATUS: rdata = 32'(irq_status_r);
        A_IRQ_ENABLE: rdata = 32'(irq_enable_r);
        default:      hit = 1'b0;
      endcase
    end
    if (i_reg_req.addr[1:0] != 2'd0) begin
      hit = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= '0;
      mac_lo_r     <= '0;
      mac_hi_r     <= '0;
      window_r     <= 16'd128;
      irq_enable_r <= '0;
      port_ctrl_r  <= {NUM_PORTS{CTRL_RESET}};
      interval_r   <= {NUM_PORTS{INTERVAL_RESET}};
      timeout_r    <= {NUM_PORTS{TIMEOUT_RESET}};
    end else if (is_write && hit) begin
      if (in_port_area) begin
        case (port_off)
          P_CTRL:     port_ctrl_r[port_sel] <= merge(port_ctrl_r[port_sel], wdata, i_reg_req.strb) &
                                               CTRL_MASK;
          P_INTERVAL: interval_r[port_sel] <= merge(interval_r[port_sel], wdata, i_reg_req.strb);
          P_TIMEOUT:  timeout_r[port_sel] <= merge(timeout_r[port_sel], wdata, i_reg_req.strb);
          default: ;
        endcase
      end else begin
        case (i_reg_req.addr)
          A_CTRL:       ctrl_r <= 16'(merge({16'd0, ctrl_r}, wdata, i_reg_req.strb));
          A_SRC_MAC_LO: mac_lo_r <= merge(mac_lo_r, wdata, i_reg_req.strb);
          A_SRC_MAC_HI: mac_hi_r <= 16'(merge({16'd0, mac_hi_r}, wdata, i_reg_req.strb));
          A_RR_WINDOW:  window_r <= 16'(merge({16'd0, window_r}, wdata, i_reg_req.strb));
          A_IRQ_ENABLE: irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), wdata, i_reg_req.strb));
          default: ;
        endcase
      end
    end
  end

  // Status bits, a new event wins over a clear in the same cycle
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_set   = {i_rr_reject, i_discard};
  assign irq_clear = (is_write && hit && !in_port_area && i_reg_req.addr == A_IRQ_STATUS) ?
                     IRQ_W'(merge('0, wdata, i_reg_req.strb)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      rr_count_r   <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (i_rr_update) begin
        rr_count_r <= rr_count_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Answer
  // ===========================================================================

  reg_rsp_t rsp_r;
  logic     irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
      irq_r <= 1'b0;
    end else begin
      rsp_r.ready <= access;
      rsp_r.err   <= access && !hit;
      rsp_r.rdata <= (access && !i_reg_req.write && hit) ? rdata : '0;
      irq_r       <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_reg_rsp = rsp_r;
  assign o_irq     = irq_r;

  // ===========================================================================
  // Settings
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_cfg[p].resp_en      = port_ctrl_r[p][0];
      o_cfg[p].init_en      = port_ctrl_r[p][1];
      o_cfg[p].shift        = port_ctrl_r[p][11:8];
      o_cfg[p].nrr_n        = port_ctrl_r[p][23:16];
      o_cfg[p].log_interval = port_ctrl_r[p][31:24];
      o_cfg[p].interval     = interval_r[p];
      o_cfg[p].timeout      = timeout_r[p];
    end
  end

  assign o_src_mac   = {mac_hi_r, mac_lo_r};
  assign o_domain    = ctrl_r[7:0];
  assign o_rr_domain = ctrl_r[15:8];
  assign o_rr_window = window_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ready |=> !rsp_r.ready)
  else $error("register answer longer than one cycle");
`endif

endmodule

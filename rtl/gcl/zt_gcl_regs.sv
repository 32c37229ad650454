// =============================================================================
// zt_gcl_regs.sv : gate control register window
// =============================================================================

module zt_gcl_regs
  import zt_pkg::*;
  import zt_gcl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  reg_req_t i_reg_req,
  output reg_rsp_t o_reg_rsp,
  output logic     o_irq,

  // Port engines
  input  sched_status_t [NUM_PORTS-1:0] i_status,
  input  logic          [NUM_PORTS-1:0] i_swap,
  output sched_t        [NUM_PORTS-1:0] o_admin,
  output logic          [NUM_PORTS-1:0] o_change,
  output sel_cfg_t      [NUM_PORTS-1:0] o_sel_cfg,

  // List access
  output list_req_t                 o_list_req,
  input  logic      [NUM_PORTS-1:0] i_list_ack,
  input  entry_t    [NUM_PORTS-1:0] i_list_rdata
);

  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam logic [7:0] REG_CTRL = 8'h00;
  localparam logic [7:0] REG_STATUS = 8'h04;
  localparam logic [7:0] REG_BASE_NS = 8'h08;
  localparam logic [7:0] REG_BASE_LO = 8'h0C;
  localparam logic [7:0] REG_BASE_HI = 8'h10;
  localparam logic [7:0] REG_CYCLE = 8'h14;
  localparam logic [7:0] REG_CYCLE_EXT = 8'h18;
  localparam logic [7:0] REG_LEN = 8'h1C;
  localparam logic [7:0] REG_OPER_NS = 8'h20;
  localparam logic [7:0] REG_OPER_LO = 8'h24;
  localparam logic [7:0] REG_OPER_HI = 8'h28;
  localparam logic [7:0] REG_OPER_CYCLE = 8'h2C;
  localparam logic [7:0] REG_OPER_EXT = 8'h30;
  localparam logic [7:0] REG_OPER_LEN = 8'h34;
  localparam logic [7:0] REG_CHANGE_NS = 8'h38;
  localparam logic [7:0] REG_CHANGE_LO = 8'h3C;
  localparam logic [7:0] REG_CHANGE_HI = 8'h40;
  localparam logic [7:0] REG_INDEX = 8'h44;
  localparam logic [7:0] REG_GATES = 8'h48;
  localparam logic [7:0] REG_INTERVAL = 8'h4C;
  localparam logic [7:0] REG_CBS_EN = 8'h50;
  localparam logic [7:0] REG_GATE_NOW = 8'h54;
  localparam logic [7:0] REG_MAX_SDU = 8'h60;
  localparam logic [7:0] REG_SLOPE = 8'h80;

  localparam logic [11:0] REG_IRQ_STATUS = 12'h800;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h804;

  // ===========================================================================
  // Registers
  // ===========================================================================

  sched_t    [NUM_PORTS-1:0]      admin_r;
  sel_cfg_t  [NUM_PORTS-1:0]      cfg_r;
  logic      [NUM_PORTS-1:0][7:0] index_r;
  logic      [NUM_PORTS-1:0]      index_oper_r;
  entry_t    [NUM_PORTS-1:0]      entry_r;
  logic      [NUM_PORTS-1:0]      irq_status_r;
  logic      [NUM_PORTS-1:0]      irq_enable_r;
  logic      [NUM_PORTS-1:0]      change_r;
  list_req_t                      list_req_r;
  logic                           wait_r;
  logic      [          2:0]      wait_port_r;
  reg_rsp_t                       rsp_r;

  logic      [          2:0]      port;
  logic      [          7:0]      offset;
  logic                           common;
  logic                           pending;
  logic                           write;
  logic                           read;
  logic      [         31:0]      wmask;

  assign port    = i_reg_req.addr[10:8];
  assign offset  = i_reg_req.addr[7:0];
  assign common  = i_reg_req.addr[11];
  assign pending = i_status[port].pending;
  assign write   = i_reg_req.valid && i_reg_req.write;
  assign read    = i_reg_req.valid && !i_reg_req.write;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{i_reg_req.strb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Decode
  logic        known;
  logic        refused;
  logic        list_read;
  logic [31:0] rdata;

  always_comb begin
    known     = 1'b1;
    refused   = 1'b0;
    list_read = 1'b0;
    rdata     = '0;
    if (common) begin
      case (i_reg_req.addr)
        REG_IRQ_STATUS: rdata = 32'(irq_status_r);
        REG_IRQ_ENABLE: rdata = 32'(irq_enable_r);
        default:        known = 1'b0;
      endcase
    end else if (offset >= REG_MAX_SDU && offset < REG_MAX_SDU + 8'h20) begin
      rdata = 32'(cfg_r[port].max_sdu[offset[4:2]]);
    end else if (offset >= REG_SLOPE && offset < REG_SLOPE + 8'h20) begin
      rdata = 32'(cfg_r[port].idle_slope[offset[4:2]]);
    end else begin
      case (offset)
        REG_CTRL: rdata = '0;
        REG_STATUS:
        rdata = {
          28'd0,
          i_status[port].change_known,
          i_status[port].busy,
          i_status[port].oper_valid,
          i_status[port].pending
        };
        REG_BASE_NS: rdata = 32'(admin_r[port].base.ns);
        REG_BASE_LO: rdata = admin_r[port].base.sec[31:0];
        REG_BASE_HI: rdata = 32'(admin_r[port].base.sec[SEC_W-1:32]);
        REG_CYCLE: rdata = admin_r[port].cycle;
        REG_CYCLE_EXT: rdata = admin_r[port].ext;
        REG_LEN: rdata = 32'(admin_r[port].len);
        REG_OPER_NS: rdata = 32'(i_status[port].oper.base.ns);
        REG_OPER_LO: rdata = i_status[port].oper.base.sec[31:0];
        REG_OPER_HI: rdata = 32'(i_status[port].oper.base.sec[SEC_W-1:32]);
        REG_OPER_CYCLE: rdata = i_status[port].oper.cycle;
        REG_OPER_EXT: rdata = i_status[port].oper.ext;
        REG_OPER_LEN: rdata = 32'(i_status[port].oper.len);
        REG_CHANGE_NS: rdata = 32'(i_status[port].change.ns);
        REG_CHANGE_LO: rdata = i_status[port].change.sec[31:0];
        REG_CHANGE_HI: rdata = 32'(i_status[port].change.sec[SEC_W-1:32]);
        REG_INDEX: rdata = {23'd0, index_oper_r[port], index_r[port]};
        REG_GATES: rdata = 32'(entry_r[port].gates);
        REG_INTERVAL: rdata = entry_r[port].interval;
        REG_CBS_EN: rdata = 32'(cfg_r[port].cbs_en);
        REG_GATE_NOW: rdata = 32'(i_status[port].gates);
        default: known = 1'b0;
      endcase
    end

    if (write && !common) begin
      case (offset)
        REG_CTRL: begin
          refused = i_reg_req.strb[0] && i_reg_req.wdata[0] &&
                    (pending || admin_r[port].cycle == '0 || admin_r[port].len == '0 ||
                     admin_r[port].len > LIST_W'(GCL_DEPTH));
        end
        REG_BASE_NS, REG_BASE_LO, REG_BASE_HI, REG_CYCLE, REG_CYCLE_EXT, REG_LEN,
        REG_INTERVAL: begin
          refused = pending;
        end
        REG_STATUS, REG_OPER_NS, REG_OPER_LO, REG_OPER_HI, REG_OPER_CYCLE, REG_OPER_EXT,
        REG_OPER_LEN, REG_CHANGE_NS, REG_CHANGE_LO, REG_CHANGE_HI, REG_GATE_NOW: begin
          refused = 1'b1;
        end
        REG_INDEX: begin
          list_read = known;
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Access
  // ===========================================================================

  logic accept;

  assign accept = i_reg_req.valid && known && !refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admin_r      <= '0;
      cfg_r        <= '0;
      index_r      <= '0;
      index_oper_r <= '0;
      entry_r      <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      change_r     <= '0;
      list_req_r   <= '0;
      wait_r       <= 1'b0;
      wait_port_r  <= '0;
      rsp_r        <= '0;
    end else begin
      change_r     <= '0;
      list_req_r   <= '0;
      rsp_r        <= '0;
      irq_status_r <= irq_status_r | i_swap;

      if (wait_r && i_list_ack[wait_port_r]) begin
        entry_r[wait_port_r] <= i_list_rdata[wait_port_r];
        wait_r               <= 1'b0;
        rsp_r.ready          <= 1'b1;
      end

      if (i_reg_req.valid && !accept) begin
        rsp_r.ready <= 1'b1;
        rsp_r.err   <= 1'b1;
      end else if (read) begin
        rsp_r.ready <= 1'b1;
        rsp_r.rdata <= rdata;
      end else if (write && common) begin
        rsp_r.ready <= 1'b1;
        if (i_reg_req.addr == REG_IRQ_STATUS) begin
          irq_status_r <= (irq_status_r & ~(i_reg_req.wdata[NUM_PORTS-1:0] &
                                            wmask[NUM_PORTS-1:0])) | i_swap;
        end else begin
          irq_enable_r <= NUM_PORTS'(merge(32'(irq_enable_r), i_reg_req.wdata, wmask));
        end
      end else if (write) begin
        rsp_r.ready <= !list_read;
        if (offset >= REG_MAX_SDU && offset < REG_MAX_SDU + 8'h20) begin
          cfg_r[port].max_sdu[offset[4:2]] <=
              LEN_W'(merge(32'(cfg_r[port].max_sdu[offset[4:2]]), i_reg_req.wdata, wmask));
        end else if (offset >= REG_SLOPE && offset < REG_SLOPE + 8'h20) begin
          cfg_r[port].idle_slope[offset[4:2]] <=
              SLOPE_W'(merge(32'(cfg_r[port].idle_slope[offset[4:2]]), i_reg_req.wdata, wmask));
        end else begin
          case (offset)
            REG_CTRL: begin
              change_r[port] <= i_reg_req.strb[0] && i_reg_req.wdata[0];
            end
            REG_BASE_NS: begin
              admin_r[port].base.ns <=
                  NS_W'(merge(32'(admin_r[port].base.ns), i_reg_req.wdata, wmask));
            end
            REG_BASE_LO: begin
              admin_r[port].base.sec[31:0] <=
                  merge(admin_r[port].base.sec[31:0], i_reg_req.wdata, wmask);
            end
            REG_BASE_HI: begin
              admin_r[port].base.sec[SEC_W-1:32] <=
                  16'(merge(32'(admin_r[port].base.sec[SEC_W-1:32]), i_reg_req.wdata, wmask));
            end
            REG_CYCLE: begin
              admin_r[port].cycle <= merge(admin_r[port].cycle, i_reg_req.wdata, wmask);
            end
            REG_CYCLE_EXT: begin
              admin_r[port].ext <= merge(admin_r[port].ext, i_reg_req.wdata, wmask);
            end
            REG_LEN: begin
              admin_r[port].len <= LIST_W'(merge(32'(admin_r[port].len), i_reg_req.wdata, wmask));
            end
            REG_INDEX: begin
              // Only INDEX and OPER are kept
              /* verilator lint_off UNUSEDSIGNAL */
              logic [31:0] value;
              /* verilator lint_on UNUSEDSIGNAL */
              value = merge({23'd0, index_oper_r[port], index_r[port]}, i_reg_req.wdata, wmask);
              index_r[port]      <= value[7:0];
              index_oper_r[port] <= value[8];
              list_req_r.valid   <= 1'b1;
              list_req_r.write   <= 1'b0;
              list_req_r.port    <= port;
              list_req_r.oper    <= value[8];
              list_req_r.index   <= value[7:0];
              wait_r             <= 1'b1;
              wait_port_r        <= port;
            end
            REG_GATES: begin
              entry_r[port].gates <=
                  NUM_TC'(merge(32'(entry_r[port].gates), i_reg_req.wdata, wmask));
            end
            REG_INTERVAL: begin
              logic [31:0] value;
              value = merge(entry_r[port].interval, i_reg_req.wdata, wmask);
              entry_r[port].interval <= value;
              index_r[port]          <= index_r[port] + 1'b1;
              list_req_r.valid       <= 1'b1;
              list_req_r.write       <= 1'b1;
              list_req_r.port        <= port;
              list_req_r.oper        <= 1'b0;
              list_req_r.index       <= index_r[port];
              list_req_r.data        <= {entry_r[port].gates, value};
            end
            REG_CBS_EN: begin
              cfg_r[port].cbs_en <= NUM_TC'(merge(32'(cfg_r[port].cbs_en), i_reg_req.wdata, wmask));
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign o_reg_rsp  = rsp_r;
  assign o_irq      = |(irq_status_r & irq_enable_r);
  assign o_list_req = list_req_r;
  assign o_change   = change_r;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_admin[p]   = admin_r[p];
      o_sel_cfg[p] = cfg_r[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // One access at a time, answered once
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid |-> !wait_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_r.ready |=> !rsp_r.ready || $past(
      i_reg_req.valid
  ) || $past(
      wait_r
  ));

  // A list read is answered within two cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(wait_r) |-> ##[1:2] !wait_r);
`endif

endmodule

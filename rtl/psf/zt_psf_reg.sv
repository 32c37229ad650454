// =============================================================================
// zt_psf_reg.sv : PSF register window and table commands
// =============================================================================

module zt_psf_reg
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,
    output logic     o_irq,

    // Per-stream and per-meter state bits
    input  logic [NUM_STREAMS-1:0] i_blocked_set,
    output logic [NUM_STREAMS-1:0] o_blocked,
    input  logic [ NUM_METERS-1:0] i_mark_red_set,
    output logic [ NUM_METERS-1:0] o_mark_red,

    output logic [NUM_SGATES-1:0][3:0] o_ipv,

    // Stream gate control and status
    output logic                  o_sg_enable,
    output logic                  o_sg_change,
    output logic [NUM_SGATES-1:0] o_sg_admin_states,
    output logic [  SGCL_IDX_W:0] o_sg_admin_len,
    output logic [INTERVAL_W-1:0] o_sg_admin_cycle,
    output logic [     SEC_W-1:0] o_sg_admin_base_sec,
    output logic [      NS_W-1:0] o_sg_admin_base_ns,
    input  logic [NUM_SGATES-1:0] i_sg_gates,
    input  logic                  i_sg_pending,
    input  logic                  i_sg_change_pending,
    input  logic                  i_sg_running,
    input  logic                  i_sg_swap,
    input  logic [  SGCL_IDX_W:0] i_sg_oper_len,
    input  logic [INTERVAL_W-1:0] i_sg_oper_cycle,

    // Table commands
    output tbl_cmd_t  o_flt_cmd,
    input  tbl_done_t i_flt_done,
    output tbl_cmd_t  o_meter_cmd,
    input  tbl_done_t i_meter_done,
    output tbl_cmd_t  o_sgate_cmd,
    output logic      o_sgate_oper,
    input  tbl_done_t i_sgate_done,
    output tbl_cmd_t  o_cnt_cmd,
    input  tbl_done_t i_cnt_done
);

  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam logic [11:0] A_STATUS = 12'h000;
  localparam logic [11:0] A_IRQ_STATUS = 12'h004;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h008;
  localparam logic [11:0] A_TBL_CMD = 12'h010;
  localparam logic [11:0] A_TBL_DATA = 12'h020;
  localparam logic [11:0] A_BLOCKED = 12'h040;
  localparam logic [11:0] A_MARK_RED = 12'h060;
  localparam logic [11:0] A_SG_IPV = 12'h080;
  localparam logic [11:0] A_SG_CTRL = 12'h100;
  localparam logic [11:0] A_SG_STATES = 12'h104;
  localparam logic [11:0] A_SG_LEN = 12'h108;
  localparam logic [11:0] A_SG_CYCLE = 12'h10C;
  localparam logic [11:0] A_SG_BASE_NS = 12'h110;
  localparam logic [11:0] A_SG_SEC_LO = 12'h114;
  localparam logic [11:0] A_SG_SEC_HI = 12'h118;
  localparam logic [11:0] A_SG_OPER = 12'h120;
  localparam logic [11:0] A_SG_OLEN = 12'h124;
  localparam logic [11:0] A_SG_OCYCLE = 12'h128;

  localparam int IRQ_W = 2;
  localparam int WORDS = 6;
  localparam int DEFAULT_CYCLE = 1_000_000;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = {8{strb[b]}};
    end
    return result;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic     [      IRQ_W-1:0]       irq_status_r;
  logic     [      IRQ_W-1:0]       irq_enable_r;
  logic     [           31:0]       tbl_cmd_r;
  logic     [      WORDS-1:0][31:0] data_r;
  logic     [NUM_STREAMS-1:0]       blocked_r;
  logic     [ NUM_METERS-1:0]       mark_red_r;
  logic     [ NUM_SGATES-1:0][ 3:0] ipv_r;
  logic                             sg_enable_r;
  logic     [ NUM_SGATES-1:0]       sg_states_r;
  logic     [   SGCL_IDX_W:0]       sg_len_r;
  logic     [ INTERVAL_W-1:0]       sg_cycle_r;
  logic     [       NS_W-1:0]       sg_base_ns_r;
  logic     [      SEC_W-1:0]       sg_base_sec_r;
  logic                             sg_change_r;

  logic                             busy_r;
  reg_rsp_t                         rsp_r;
  logic                             sg_locked;

  logic                             wr;
  logic                             wr_refused;
  logic     [           31:0]       wmask;
  logic     [           31:0]       w1c;
  logic     [NUM_STREAMS-1:0]       blocked_clear;
  logic     [ NUM_METERS-1:0]       mark_red_clear;

  assign wr    = i_reg_req.valid && i_reg_req.write;

  // Admin values are frozen from the CHANGE write until the swap. The request
  // reaches the gates a cycle after the write, so it counts as pending then.
  assign sg_locked = i_sg_change_pending || sg_change_r;
  assign wmask = strb_mask(i_reg_req.strb);
  assign w1c   = i_reg_req.wdata & wmask;

  assign wr_refused = !readable(i_reg_req.addr) || read_only(i_reg_req.addr) ||
                      (sg_admin(i_reg_req.addr) && sg_locked);

  always_comb begin
    blocked_clear  = '0;
    mark_red_clear = '0;
    for (int k = 0; k < NUM_STREAMS / 32; k++) begin
      if (wr && (i_reg_req.addr == A_BLOCKED + 12'(4 * k))) begin
        blocked_clear[k*32+:32] = w1c;
      end
    end
    for (int k = 0; k < NUM_METERS / 32; k++) begin
      if (wr && (i_reg_req.addr == A_MARK_RED + 12'(4 * k))) begin
        mark_red_clear[k*32+:32] = w1c;
      end
    end
  end

  // Hardware sets win over software clears in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r  <= '0;
      mark_red_r <= '0;
    end else begin
      blocked_r  <= (blocked_r & ~blocked_clear) | i_blocked_set;
      mark_red_r <= (mark_red_r & ~mark_red_clear) | i_mark_red_set;
    end
  end

  assign o_blocked  = blocked_r;
  assign o_mark_red = mark_red_r;

  // ===========================================================================
  // Table command
  // ===========================================================================

  logic      [2:0] cmd_table;
  logic            cmd_write;
  logic            cmd_bad;
  tbl_cmd_t        cmd;
  tbl_done_t       done;

  assign cmd_table = i_reg_req.wdata[10:8];
  assign cmd_write = i_reg_req.wdata[12];
  assign cmd_bad   = !i_init_done || (cmd_table > 3'(TBL_COUNTERS)) ||
                     (cmd_write && ((cmd_table == 3'(TBL_SGCL_OPER)) ||
                                    (cmd_table == 3'(TBL_COUNTERS)) ||
                                    ((cmd_table == 3'(TBL_SGCL_ADMIN)) && sg_locked)));

  always_comb begin
    cmd.valid = 1'b0;
    cmd.write = cmd_write;
    cmd.clear = i_reg_req.wdata[13];
    cmd.index = i_reg_req.wdata[7:0];
    cmd.data  = data_r;
    if (wr && (i_reg_req.addr == A_TBL_CMD) && (i_reg_req.strb == 4'hF) && !cmd_bad) begin
      cmd.valid = 1'b1;
    end

    o_flt_cmd = cmd;
    o_flt_cmd.valid = cmd.valid && (cmd_table == 3'(TBL_FILTER));
    o_meter_cmd = cmd;
    o_meter_cmd.valid = cmd.valid && (cmd_table == 3'(TBL_METER));
    o_sgate_cmd = cmd;
    o_sgate_cmd.valid  = cmd.valid && ((cmd_table == 3'(TBL_SGCL_ADMIN)) ||
                                       (cmd_table == 3'(TBL_SGCL_OPER)));
    o_sgate_oper = (cmd_table == 3'(TBL_SGCL_OPER));
    o_cnt_cmd = cmd;
    o_cnt_cmd.valid = cmd.valid && (cmd_table == 3'(TBL_COUNTERS));

    done = '0;
    if (i_flt_done.done) begin
      done = i_flt_done;
    end else if (i_meter_done.done) begin
      done = i_meter_done;
    end else if (i_sgate_done.done) begin
      done = i_sgate_done;
    end else if (i_cnt_done.done) begin
      done = i_cnt_done;
    end
  end

  // ===========================================================================
  // Access
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r  <= '0;
      irq_enable_r  <= '0;
      tbl_cmd_r     <= '0;
      data_r        <= '0;
      ipv_r         <= '0;
      sg_enable_r   <= 1'b0;
      sg_states_r   <= '1;
      sg_len_r      <= (SGCL_IDX_W + 1)'(1);
      sg_cycle_r    <= INTERVAL_W'(DEFAULT_CYCLE);
      sg_base_ns_r  <= '0;
      sg_base_sec_r <= '0;
      sg_change_r   <= 1'b0;
      busy_r        <= 1'b0;
      rsp_r         <= '0;
    end else begin
      logic [IRQ_W-1:0] irq_set;

      rsp_r       <= '0;
      sg_change_r <= 1'b0;

      irq_set = {i_sg_swap, |i_blocked_set};
      irq_status_r <= irq_status_r | irq_set;

      // Table command in flight
      if (busy_r && done.done) begin
        busy_r      <= 1'b0;
        data_r      <= done.data;
        rsp_r.ready <= 1'b1;
      end

      if (i_reg_req.valid) begin
        rsp_r.ready <= 1'b1;
        if (wr && wr_refused) begin
          rsp_r.err <= 1'b1;
        end else if (wr) begin
          case (i_reg_req.addr)
            A_IRQ_STATUS: irq_status_r <= (irq_status_r & ~w1c[IRQ_W-1:0]) | irq_set;
            A_IRQ_ENABLE:
            irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), i_reg_req.wdata, i_reg_req.strb));
            A_TBL_CMD: begin
              tbl_cmd_r <= merge(tbl_cmd_r, i_reg_req.wdata, i_reg_req.strb);
              if (cmd.valid) begin
                busy_r      <= 1'b1;
                rsp_r.ready <= 1'b0;
              end else begin
                rsp_r.err <= 1'b1;
              end
            end
            A_SG_CTRL: begin
              sg_enable_r <= strb_mask(i_reg_req.strb) [0] ? i_reg_req.wdata[0] : sg_enable_r;
              sg_change_r <= w1c[1];
            end
            A_SG_STATES: sg_states_r <= merge(sg_states_r, i_reg_req.wdata, i_reg_req.strb);
            A_SG_LEN:
            sg_len_r <= (SGCL_IDX_W + 1)'(merge(32'(sg_len_r), i_reg_req.wdata, i_reg_req.strb));
            A_SG_CYCLE:
            sg_cycle_r <= INTERVAL_W'(merge(32'(sg_cycle_r), i_reg_req.wdata, i_reg_req.strb));
            A_SG_BASE_NS:
            sg_base_ns_r <= NS_W'(merge(32'(sg_base_ns_r), i_reg_req.wdata, i_reg_req.strb));
            A_SG_SEC_LO:
            sg_base_sec_r[31:0] <= merge(sg_base_sec_r[31:0], i_reg_req.wdata, i_reg_req.strb);
            A_SG_SEC_HI:
            sg_base_sec_r[SEC_W-1:32] <= (SEC_W - 32)'(merge(
                32'(sg_base_sec_r[SEC_W-1:32]), i_reg_req.wdata, i_reg_req.strb
            ));
            default: begin
              // Words are picked by compare, so that no index passes the end
              if ((i_reg_req.addr >= A_TBL_DATA) &&
                  (i_reg_req.addr < A_TBL_DATA + 12'(4 * WORDS))) begin
                for (int w = 0; w < WORDS; w++) begin
                  if (i_reg_req.addr[4:2] == 3'(w)) begin
                    data_r[w] <= merge(data_r[w], i_reg_req.wdata, i_reg_req.strb);
                  end
                end
              end else if ((i_reg_req.addr >= A_SG_IPV) && (i_reg_req.addr < A_SG_IPV + 12'h10)) begin
                for (int k = 0; k < NUM_SGATES / 8; k++) begin
                  if (i_reg_req.addr[3:2] == 2'(k)) begin
                    ipv_r[k*8+:8] <= merge(ipv_r[k*8+:8], i_reg_req.wdata, i_reg_req.strb);
                  end
                end
              end
            end
          endcase
        end else begin
          rsp_r.rdata <= read_word(i_reg_req.addr);
          rsp_r.err   <= !readable(i_reg_req.addr);
        end
      end
    end
  end

  function automatic logic readable(input logic [11:0] addr);
    logic ok;
    ok = (addr[1:0] == 2'd0) &&
         ((addr == A_STATUS) || (addr == A_IRQ_STATUS) || (addr == A_IRQ_ENABLE) ||
          (addr == A_TBL_CMD) ||
          ((addr >= A_TBL_DATA) && (addr < A_TBL_DATA + 12'(4 * WORDS))) ||
          ((addr >= A_BLOCKED) && (addr < A_SG_IPV + 12'h10)) ||
          ((addr >= A_SG_CTRL) && (addr <= A_SG_SEC_HI)) ||
          ((addr >= A_SG_OPER) && (addr <= A_SG_OCYCLE)));
    return ok;
  endfunction

  function automatic logic read_only(input logic [11:0] addr);
    return (addr == A_STATUS) || (addr == A_SG_OPER) || (addr == A_SG_OLEN) ||
           (addr == A_SG_OCYCLE);
  endfunction

  function automatic logic sg_admin(input logic [11:0] addr);
    return (addr >= A_SG_STATES) && (addr <= A_SG_SEC_HI) && (addr[1:0] == 2'd0);
  endfunction

  function automatic logic [31:0] read_word(input logic [11:0] addr);
    logic [31:0] value;
    value = '0;
    case (addr)
      A_STATUS:     value = {29'd0, i_sg_running, i_sg_pending, i_init_done};
      A_IRQ_STATUS: value = 32'(irq_status_r);
      A_IRQ_ENABLE: value = 32'(irq_enable_r);
      A_TBL_CMD:    value = tbl_cmd_r;
      A_SG_CTRL:    value = {30'd0, sg_locked, sg_enable_r};
      A_SG_STATES:  value = sg_states_r;
      A_SG_LEN:     value = 32'(sg_len_r);
      A_SG_CYCLE:   value = 32'(sg_cycle_r);
      A_SG_BASE_NS: value = 32'(sg_base_ns_r);
      A_SG_SEC_LO:  value = sg_base_sec_r[31:0];
      A_SG_SEC_HI:  value = 32'(sg_base_sec_r[SEC_W-1:32]);
      A_SG_OPER:    value = i_sg_gates;
      A_SG_OLEN:    value = 32'(i_sg_oper_len);
      A_SG_OCYCLE:  value = 32'(i_sg_oper_cycle);
      default: begin
        for (int w = 0; w < WORDS; w++) begin
          if (addr == A_TBL_DATA + 12'(4 * w)) value = data_r[w];
        end
        for (int k = 0; k < NUM_STREAMS / 32; k++) begin
          if (addr == A_BLOCKED + 12'(4 * k)) value = blocked_r[k*32+:32];
        end
        for (int k = 0; k < NUM_METERS / 32; k++) begin
          if (addr == A_MARK_RED + 12'(4 * k)) value = mark_red_r[k*32+:32];
        end
        for (int k = 0; k < NUM_SGATES / 8; k++) begin
          if (addr == A_SG_IPV + 12'(4 * k)) value = ipv_r[k*8+:8];
        end
      end
    endcase
    return value;
  endfunction

  assign o_reg_rsp           = rsp_r;
  assign o_irq               = |(irq_status_r & irq_enable_r);
  assign o_ipv               = ipv_r;
  assign o_sg_enable         = sg_enable_r;
  assign o_sg_change         = sg_change_r;
  assign o_sg_admin_states   = sg_states_r;
  assign o_sg_admin_len      = sg_len_r;
  assign o_sg_admin_cycle    = sg_cycle_r;
  assign o_sg_admin_base_sec = sg_base_sec_r;
  assign o_sg_admin_base_ns  = sg_base_ns_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req.valid |-> !busy_r);

  a_cmd_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> ##[0:31] done.done);
`endif

endmodule

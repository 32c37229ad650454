// =============================================================================
// zt_csr_fdb.sv : forwarding table command registers
// =============================================================================

module zt_csr_fdb
  import zt_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_core_ready,
    input  logic     [15:0] i_addr,
    input  logic            i_write,
    input  logic     [ 2:0] i_op,
    input  logic            i_op_strb,
    input  logic            i_decode,
    input  logic            i_cmd_sel,
    input  logic            i_done,
    input  logic            i_wr_done,
    input  logic     [31:0] i_wmask,
    input  logic     [31:0] i_wbits,
    output logic            o_hit,
    output logic     [31:0] o_rdata,
    output logic            o_cmd_hit,
    output logic            o_cmd_done,
    output tbl_req_t        o_tbl_req,
    input  tbl_rsp_t        i_tbl_rsp
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] A_FDB_CMD = 16'h0200;
  localparam logic [15:0] A_FDB_MAC_LO = 16'h0204;
  localparam logic [15:0] A_FDB_MAC_HI = 16'h0208;
  localparam logic [15:0] A_FDB_DATA = 16'h020C;
  localparam logic [15:0] A_FDB_INDEX = 16'h0210;

  // Commands
  localparam logic [2:0] OP_INSERT = 3'd1;
  localparam logic [2:0] OP_LOOKUP = 3'd2;
  localparam logic [2:0] OP_DELETE = 3'd3;
  localparam logic [2:0] OP_READ = 3'd4;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic     [           2:0] fdb_op_r;
  logic                      fdb_fail_r;
  logic                      fdb_found_r;
  logic     [     MAC_W-1:0] fdb_mac_r;
  logic     [     VID_W-1:0] fdb_vid_r;
  logic     [NUM_BPORTS-1:0] fdb_mask_r;
  logic                      fdb_static_r;
  logic                      fdb_valid_r;
  logic                      fdb_sh_valid_r;
  logic     [      SH_W-1:0] fdb_sh_r;
  logic     [           1:0] fdb_age_r;
  logic     [          11:0] fdb_index_r;
  tbl_req_t                  tbl_req_r;

  // ===========================================================================
  // Command start and end
  // ===========================================================================

  logic                      cmd_start;
  logic                      cmd_done;
  logic                      op_valid;

  // Only a write that carries a valid OP in its low byte starts a command
  assign op_valid = i_op inside {OP_INSERT, OP_LOOKUP, OP_DELETE, OP_READ};
  assign o_cmd_hit = i_write && i_addr == A_FDB_CMD && i_op_strb && op_valid;
  assign cmd_start  = i_core_ready && !tbl_req_r.valid && !i_done &&
                      (i_decode ? o_cmd_hit : i_cmd_sel);
  assign cmd_done = tbl_req_r.valid && i_tbl_rsp.done;
  assign o_cmd_done = cmd_done;

  // ===========================================================================
  // Read image
  // ===========================================================================

  logic [31:0] wr_image;

  always_comb begin
    o_hit   = 1'b1;
    o_rdata = '0;
    case (i_addr)
      A_FDB_CMD: o_rdata = {fdb_fail_r, fdb_found_r, 27'b0, fdb_op_r};
      A_FDB_MAC_LO: o_rdata = fdb_mac_r[31:0];
      A_FDB_MAC_HI: o_rdata = {4'b0, fdb_vid_r, fdb_mac_r[MAC_W-1:32]};
      A_FDB_DATA:
      o_rdata = {
        fdb_sh_r, 2'b0, fdb_age_r, 1'b0, fdb_sh_valid_r, fdb_valid_r, fdb_static_r, 7'b0, fdb_mask_r
      };
      A_FDB_INDEX: o_rdata = 32'(fdb_index_r);
      default: o_hit = 1'b0;
    endcase
  end

  assign wr_image = (o_rdata & ~i_wmask) | i_wbits;

  // ===========================================================================
  // Register updates
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fdb_op_r       <= '0;
      fdb_fail_r     <= 1'b0;
      fdb_found_r    <= 1'b0;
      fdb_mac_r      <= '0;
      fdb_vid_r      <= '0;
      fdb_mask_r     <= '0;
      fdb_static_r   <= 1'b0;
      fdb_valid_r    <= 1'b0;
      fdb_sh_valid_r <= 1'b0;
      fdb_sh_r       <= '0;
      fdb_age_r      <= '0;
      fdb_index_r    <= '0;
      tbl_req_r      <= '0;
    end else begin

      // Register writes
      if (i_wr_done) begin
        case (i_addr)
          A_FDB_CMD:    fdb_op_r <= wr_image[2:0];
          A_FDB_MAC_LO: fdb_mac_r[31:0] <= wr_image;
          A_FDB_MAC_HI: begin
            fdb_mac_r[MAC_W-1:32] <= wr_image[15:0];
            fdb_vid_r             <= wr_image[27:16];
          end
          A_FDB_DATA: begin
            fdb_mask_r     <= wr_image[8:0];
            fdb_static_r   <= wr_image[16];
            fdb_valid_r    <= wr_image[17];
            fdb_sh_valid_r <= wr_image[18];
            fdb_sh_r       <= wr_image[31:24];
          end
          A_FDB_INDEX:  fdb_index_r <= wr_image[11:0];
          default:      ;
        endcase
      end

      // Table commands
      if (cmd_start) begin
        tbl_req_r.valid        <= 1'b1;
        tbl_req_r.write        <= i_op inside {OP_INSERT, OP_DELETE};
        tbl_req_r.sel          <= TBL_FDB;
        tbl_req_r.addr         <= {fdb_index_r, 1'b0, i_op};
        tbl_req_r.wdata        <= '0;
        tbl_req_r.wdata[47:0]  <= fdb_mac_r;
        tbl_req_r.wdata[59:48] <= fdb_vid_r;
        tbl_req_r.wdata[68:60] <= fdb_mask_r;
        tbl_req_r.wdata[69]    <= fdb_static_r;
        tbl_req_r.wdata[70]    <= fdb_valid_r;
        tbl_req_r.wdata[71]    <= fdb_sh_valid_r;
        tbl_req_r.wdata[79:72] <= fdb_sh_r;
        fdb_fail_r             <= 1'b0;
        fdb_found_r            <= 1'b0;
      end else if (i_wr_done && i_addr == A_FDB_CMD && i_op_strb && !op_valid) begin
        fdb_fail_r  <= 1'b1;
        fdb_found_r <= 1'b0;
      end else if (cmd_done) begin
        tbl_req_r.valid <= 1'b0;
        fdb_fail_r      <= i_tbl_rsp.err;
        fdb_found_r     <= i_tbl_rsp.rdata[127];
        if (tbl_req_r.addr[2:0] == OP_READ ||
            (tbl_req_r.addr[2:0] == OP_LOOKUP && i_tbl_rsp.rdata[127])) begin
          fdb_mac_r      <= i_tbl_rsp.rdata[47:0];
          fdb_vid_r      <= i_tbl_rsp.rdata[59:48];
          fdb_mask_r     <= i_tbl_rsp.rdata[68:60];
          fdb_static_r   <= i_tbl_rsp.rdata[69];
          fdb_valid_r    <= i_tbl_rsp.rdata[70];
          fdb_sh_valid_r <= i_tbl_rsp.rdata[71];
          fdb_sh_r       <= i_tbl_rsp.rdata[79:72];
          fdb_age_r      <= i_tbl_rsp.rdata[81:80];
        end
      end
    end
  end

  assign o_tbl_req = tbl_req_r;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_tbl_rsp.rdata[126:82]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  logic [6:0] cmd_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !tbl_req_r.valid) begin
      cmd_wait_r <= '0;
    end else if (cmd_wait_r != '1) begin
      cmd_wait_r <= cmd_wait_r + 7'd1;
    end
  end

  // Table request held until done, answered within 64 cycles
  a_tbl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tbl_req_r.valid && !i_tbl_rsp.done) |=> (tbl_req_r.valid && $stable(
      tbl_req_r
  )));
  a_tbl_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_wait_r <= 7'd64);
  a_tbl_done_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_rsp.done |-> (tbl_req_r.valid && tbl_req_r.sel == TBL_FDB));

`endif

endmodule

// =============================================================================
// zt_tb_apb.sv : APB4 master for the testbench
// =============================================================================

module zt_tb_apb
  import zt_tb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [15:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic        i_pready,
  input  logic [31:0] i_prdata,
  input  logic        i_pslverr
);

  timeunit 1ps;
  timeprecision 1fs;


  localparam int TIMEOUT_CYCLES = 1000;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
    wait (apb_mbx != null);
    forever begin
      zt_apb_req req;
      apb_mbx.get(req);
      @(posedge i_clk);

      // setup phase
      o_psel    <= 1'b1;
      o_penable <= 1'b0;
      o_pwrite  <= req.write;
      o_paddr   <= 16'(req.addr);
      o_pwdata  <= req.wdata;
      o_pstrb   <= req.write ? 4'(req.strb) : 4'h0;
      @(posedge i_clk);

      // access phase
      o_penable <= 1'b1;
      req.waits = 0;
      forever begin
        @(posedge i_clk);
        if (i_pready)
          break;
        req.waits++;
        if (req.waits > TIMEOUT_CYCLES) begin
          tb_error($sformatf("APB access to 0x%04x never completed", req.addr));
          break;
        end
      end
      req.rdata  = i_prdata;
      req.slverr = i_pslverr;
      o_psel    <= 1'b0;
      o_penable <= 1'b0;

      if (req.addr == REG_FDB_CMD) begin
        if (req.waits > 64)
          tb_error($sformatf("FDB command took %0d wait states", req.waits));
      end else if (req.addr >= 'h2000 && req.addr < 'h7000) begin
        if ((req.waits < APB_WIN_WAITS_MIN || req.waits > APB_WIN_WAITS_MAX) && !core_pending)
          tb_error($sformatf("window access to 0x%04x took %0d wait states", req.addr, req.waits));
      end else if (req.waits != APB_WAITS && !core_pending) begin
        tb_error($sformatf("APB access to 0x%04x took %0d wait states", req.addr, req.waits));
      end
      void'(req.done.try_put(1));
    end
  end

endmodule

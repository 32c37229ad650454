// =============================================================================
// zt_ram_col.sv : one macro column of a RAM, tiled in depth
// =============================================================================

module zt_ram_col #(
    parameter int DEPTH   = 2048,
    parameter int WIDTH   = 16,
    parameter int MACRO_D = 1024,
    parameter int MACRO_W = 16,
    parameter int ADDR_W  = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int MACRO_A = $clog2(MACRO_D);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ===========================================================================
  // Rows
  // ===========================================================================

  logic [MACRO_W-1:0]              wdata_pad;
  logic [MACRO_W-1:0]              wmask_pad;
  logic [MACRO_A-1:0]              macro_addr;
  logic [   ROWS-1:0]              row_en;
  // Bits above WIDTH are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   ROWS-1:0][MACRO_W-1:0] row_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  ROW_W-1:0]              row;

  assign wdata_pad = MACRO_W'(i_wdata);
  assign wmask_pad = MACRO_W'(i_wmask);

  if (ROWS > 1) begin : g_rows
    assign macro_addr = i_addr[MACRO_A-1:0];
    assign row        = ROW_W'(i_addr[ADDR_W-1:MACRO_A]);
  end else begin : g_row
    assign macro_addr = MACRO_A'(i_addr);
    assign row        = '0;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_macro
    assign row_en[r] = i_en && row == ROW_W'(r);

    zt_sram_macro #(
        .DEPTH(MACRO_D),
        .WIDTH(MACRO_W)
    ) u_macro (
        .i_clk  (i_clk),
        .i_en   (row_en[r]),
        .i_we   (i_we),
        .i_addr (macro_addr),
        .i_wdata(wdata_pad),
        .i_wmask(wmask_pad),
        .o_rdata(row_rdata[r])
    );
  end

  // ===========================================================================
  // Read select
  // ===========================================================================

  // The row of the last read picks the output, as the macros hold their data
  // until the next read
  if (ROWS > 1) begin : g_select
    logic [ROW_W-1:0] read_row_r;

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];
  end else begin : g_single
    assign o_rdata = row_rdata[0][WIDTH-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH <= MACRO_W && ROWS * MACRO_D >= DEPTH)
    else
      $error(
          "zt_ram_col: %0d x %0d does not fit %0d rows of %0d x %0d",
          DEPTH,
          WIDTH,
          ROWS,
          MACRO_D,
          MACRO_W
      );
  end
`endif

endmodule

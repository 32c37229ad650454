// =============================================================================
// zt_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module zt_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 32,
  parameter int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic [WIDTH-1:0]  i_wmask,
  output logic [WIDTH-1:0]  o_rdata
);

  // ===========================================================================
  // Macro selection
  // ===========================================================================

  // Arrays of up to 4,096 bits stay in flops. Larger ones are tiled from the
  // shallowest 1P macro that covers DEPTH, 64 bits wide, or 16 bits at 4,096.
  localparam int BITS      = DEPTH * WIDTH;
  localparam bit USE_FLOPS = (BITS <= 4096);
  localparam int MACRO_D   = (DEPTH <= 64)   ? 64   :
                             (DEPTH <= 256)  ? 256  :
                             (DEPTH <= 512)  ? 512  :
                             (DEPTH <= 1024) ? 1024 :
                             (DEPTH <= 2048) ? 2048 : 4096;
  localparam int MACRO_W   = (MACRO_D == 4096) ? 16 : 64;
  localparam int MACRO_A   = $clog2(MACRO_D);
  localparam int TILES     = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PAD_W     = TILES * MACRO_W;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    logic [PAD_W-1:0]   wdata_pad;
    logic [PAD_W-1:0]   wmask_pad;
    // Tile bits above WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0]   rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MACRO_A-1:0] addr_pad;

    assign wdata_pad = PAD_W'(i_wdata);
    assign wmask_pad = PAD_W'(i_wmask);
    assign addr_pad  = MACRO_A'(i_addr);

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      zt_sram_macro #(
        .DEPTH (MACRO_D),
        .WIDTH (MACRO_W)
      ) u_macro (
        .i_clk   (i_clk),
        .i_en    (i_en),
        .i_we    (i_we),
        .i_addr  (addr_pad),
        .i_wdata (wdata_pad[t*MACRO_W +: MACRO_W]),
        .i_wmask (wmask_pad[t*MACRO_W +: MACRO_W]),
        .o_rdata (rdata_pad[t*MACRO_W +: MACRO_W])
      );
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];

  end

endmodule

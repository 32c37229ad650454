// =============================================================================
// zt_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module zt_ram_sp #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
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
  // Macro selection
  // ===========================================================================

  // Arrays of up to 4,096 bits stay in flops. Larger ones are cut into the
  // macro columns of least area that zt_ram_plan_pkg lists for their shape.
  localparam int BITS = DEPTH * WIDTH;
  localparam bit USE_FLOPS = (BITS <= 4096);
  localparam int COLS = zt_ram_plan_pkg::plan_cols(DEPTH, WIDTH);

  if (USE_FLOPS) begin : g_flops

    // Words past DEPTH, where the address reaches them, are never written
    // and read as 0
    localparam int WORDS = 1 << ADDR_W;

    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] mem_of  [WORDS];
    logic [WIDTH-1:0] rdata_r;

    for (genvar w = 0; w < WORDS; w++) begin : g_word
      if (w < DEPTH) begin : g_used
        assign mem_of[w] = mem[w];
      end else begin : g_past
        assign mem_of[w] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int w = 0; w < DEPTH; w++) begin
        if (i_en && i_we && (i_addr == ADDR_W'(w))) begin
          mem[w] <= (mem[w] & ~i_wmask) | (i_wdata & i_wmask);
        end
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_of[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (COLS == 0) begin : g_no_plan

    $error("zt_ram_sp: no macro plan for %0d x %0d, rerun rtl/sram/gen_plan.py", DEPTH, WIDTH);

  end else begin : g_macro

    for (genvar c = 0; c < COLS; c++) begin : g_col
      localparam zt_ram_plan_pkg::ram_col_t COL = zt_ram_plan_pkg::plan_col(DEPTH, WIDTH, c);
      localparam int LOW = int'(COL.low);
      localparam int COL_W = int'(COL.width);

      zt_ram_col #(
          .DEPTH  (DEPTH),
          .WIDTH  (COL_W),
          .MACRO_D(int'(COL.macro_depth)),
          .MACRO_W(int'(COL.macro_width))
      ) u_col (
          .i_clk  (i_clk),
          .i_en   (i_en),
          .i_we   (i_we),
          .i_addr (i_addr),
          .i_wdata(i_wdata[LOW+:COL_W]),
          .i_wmask(i_wmask[LOW+:COL_W]),
          .o_rdata(o_rdata[LOW+:COL_W])
      );
    end

  end

endmodule

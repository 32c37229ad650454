// =============================================================================
// zt_sram_model.sv : behavioral core of the SG13G2 1P SRAM models
// =============================================================================

module zt_sram_model #(
  parameter int DEPTH = 2048,
  parameter int WIDTH = 64,
  parameter int ADDR_W = $clog2(DEPTH)
) (
  input  logic              A_CLK,
  input  logic              A_MEN,
  input  logic              A_WEN,
  input  logic              A_REN,
  input  logic [ADDR_W-1:0] A_ADDR,
  input  logic [WIDTH-1:0]  A_DIN,
  input  logic [WIDTH-1:0]  A_BM,
  output logic [WIDTH-1:0]  A_DOUT
);

  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] dout_r;

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end
    if (A_MEN && A_REN) begin
      dout_r <= mem[A_ADDR];
    end
  end

  assign A_DOUT = dout_r;

endmodule

// =============================================================================
// zt_corr_crc.sv : Ethernet CRC-32, one byte per step
// =============================================================================

module zt_corr_crc (
  input  logic [31:0] i_crc,
  input  logic [7:0]  i_data,
  output logic [31:0] o_crc
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;

  logic [31:0] state;

  always_comb begin
    state = i_crc ^ {24'd0, i_data};
    for (int b = 0; b < 8; b++) begin
      state = state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
    end
  end

  assign o_crc = state;

endmodule

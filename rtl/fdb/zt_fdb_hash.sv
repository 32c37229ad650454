// =============================================================================
// zt_fdb_hash.sv : set index from CRC-32 of (DA, VID)
// =============================================================================

module zt_fdb_hash
  import zt_pkg::*;
(
  input  logic [MAC_W-1:0]     i_mac,
  input  logic [VID_W-1:0]     i_vid,
  output logic [FDB_SET_W-1:0] o_set
);

  // ===========================================================================
  // Key bytes in wire order
  // ===========================================================================

  localparam int          KEY_BYTES = 8;
  localparam logic [31:0] POLY      = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT  = 32'hFFFF_FFFF;

  logic [KEY_BYTES-1:0][7:0] key_bytes;
  logic [31:0]               crc;

  always_comb begin
    for (int b = 0; b < 6; b++) begin
      key_bytes[b] = i_mac[MAC_W-1-8*b-:8];
    end
    key_bytes[6] = {4'd0, i_vid[VID_W-1:8]};
    key_bytes[7] = i_vid[7:0];
  end

  // ===========================================================================
  // Reflected CRC-32
  // ===========================================================================

  // The loops unroll to a fixed XOR network, at most 64 inputs per bit, so six
  // XOR levels.
  always_comb begin
    crc = CRC_INIT;
    for (int b = 0; b < KEY_BYTES; b++) begin
      for (int i = 0; i < 8; i++) begin
        if (crc[0] ^ key_bytes[b][i]) begin
          crc = (crc >> 1) ^ POLY;
        end else begin
          crc = crc >> 1;
        end
      end
    end
  end

  assign o_set = ~crc[FDB_SET_W-1:0];

endmodule

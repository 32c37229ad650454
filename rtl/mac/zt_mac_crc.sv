// =============================================================================
// zt_mac_crc.sv : Ethernet FCS arithmetic
// =============================================================================

package zt_mac_crc;

  localparam int CRC_W = 32;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Register value after a frame with a good FCS has run through, FCS included
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // ===========================================================================
  // Update by one byte, least significant bit first
  // ===========================================================================

  function automatic logic [CRC_W-1:0] crc_byte(input logic [CRC_W-1:0] crc,
                                                input logic [7:0] data);
    logic [CRC_W-1:0] value;
    value = crc;
    for (int b = 0; b < 8; b++) begin
      value = (value[0] ^ data[b]) ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  // ===========================================================================
  // Update by a beat, low lane first
  // ===========================================================================

  function automatic logic [CRC_W-1:0] crc_beat(input logic [CRC_W-1:0] crc,
                                                input logic [15:0] data, input logic hi_valid);
    logic [CRC_W-1:0] low;
    low = crc_byte(crc, data[7:0]);
    return hi_valid ? crc_byte(low, data[15:8]) : low;
  endfunction

endpackage

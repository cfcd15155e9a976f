// =============================================================================
// vp_crc16.sv : one-bit step of the link CRC-16/CCITT
// =============================================================================

module vp_crc16
  import vp_pkg::*;
(
    input  logic [CRC_W-1:0] crc_i,
    input  logic             bit_i,
    output logic [CRC_W-1:0] crc_o
);

  logic feedback;

  assign feedback = crc_i[CRC_W-1] ^ bit_i;
  assign crc_o    = {crc_i[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);

endmodule

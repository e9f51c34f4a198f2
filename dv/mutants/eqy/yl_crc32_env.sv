// CRC-32 update at every byte count

module yl_crc32_env
  import yl_crc32_pkg::*;
(
  input  crc_t                                 crc_i,
  input  logic [CRC_DATA_W-1:0]                data_i,
  output logic [CRC_MAX_BYTES-1:0][CRC_W-1:0] crc_o
);

  for (genvar n = 1; n <= CRC_MAX_BYTES; n++) begin : g_bytes
    assign crc_o[n-1] = crc32_update(crc_i, data_i, n);
  end

endmodule

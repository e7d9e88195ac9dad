// CRC-32 (zlib polynomial) update over a fixed number of bytes in one combinational step.
module skf_crc32 #(
    parameter int unsigned Bytes = 16
) (
    input  logic [       31:0] crc_i,
    input  logic [Bytes*8-1:0] data_i,
    output logic [       31:0] crc_o
);

  always_comb begin
    crc_o = crc_i;
    for (int byte_index = 0; byte_index < Bytes; byte_index++) begin
      crc_o = skf_pkg::crc32_byte(crc_o, data_i[8*byte_index+:8]);
    end
  end

endmodule

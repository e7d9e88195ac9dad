// CRC-32 (zlib polynomial) update over a fixed number of bytes in one combinational step.
module skf_crc32 #(
    parameter int unsigned Bytes = 16
) (
    input  logic [       31:0] crc_i,
    input  logic [Bytes*8-1:0] data_i,
    output logic [       31:0] crc_o
);

  localparam int unsigned InW = 32 + 8 * Bytes;

  // OUTPUT BIT MASKS
  // The update is linear over GF(2), so each output bit is the parity of a constant set of seed
  // and data bits. Masked reductions synthesize as balanced XOR trees, where the byte-serial form
  // gives chains far longer than a clock period. The masks sit in one flat vector
  // because Icarus Verilog has no packed-array parameters.
  function automatic logic [32*InW-1:0] update_masks();
    logic [32*InW-1:0] masks;
    logic [   InW-1:0] unit;
    logic [      31:0] response;
    for (int in_bit = 0; in_bit < InW; in_bit++) begin
      unit = '0;
      unit[in_bit] = 1'b1;
      response = unit[31:0];
      for (int byte_index = 0; byte_index < Bytes; byte_index++) begin
        response = skf_pkg::crc32_byte(response, unit[32+8*byte_index+:8]);
      end
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        masks[out_bit*InW+in_bit] = response[out_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [32*InW-1:0] Masks = update_masks();

  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      crc_o[out_bit] = ^({data_i, crc_i} & Masks[out_bit*InW+:InW]);
    end
  end

endmodule

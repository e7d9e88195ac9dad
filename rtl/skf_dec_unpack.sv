// Decoder field extraction: width codes, bases and zigzagged residuals per channel lane.
module skf_dec_unpack #(
    parameter int unsigned TagW = 1,
    localparam int unsigned Lanes = 4,
    localparam int unsigned RecordW = 8 * skf_pkg::TILE_BYTES_MAX,
    localparam int unsigned SecondW = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input skf_pkg::skf_code_e code_i,
    input logic [Lanes-1:0] raw_i,
    input logic [TagW-1:0] tag_i,
    input logic [RecordW-1:0] record_i,  // record from byte 0
    input logic [SecondW-1:0] second_i,  // second R8 record
    output logic valid_o,
    output skf_pkg::skf_code_e code_o,
    output logic [Lanes-1:0] raw_o,
    output logic [TagW-1:0] tag_o,
    output logic [Lanes-1:0][skf_pkg::TILE_PIX-1:0][skf_pkg::SAMPLE_W-1:0] sample_o,
    output logic busy_o
);

  import skf_pkg::*;

  localparam int unsigned FieldW = 256;  // residual field of one lane, 15 x 17 bits at most
  localparam int unsigned OffsetW = 11;
  localparam int unsigned MaxWidth = SAMPLE_W;

  // FORMAT TABLES
  // Lane 1 of an R8 pair holds the second tile, which has the width of channel 0.
  function automatic int unsigned channel_bits(skf_code_e code, int unsigned lane);
    return int'(code_channel_bits(code, (code == CODE_R8) ? 0 : lane));
  endfunction

  function automatic int unsigned channel_count(skf_code_e code);
    int unsigned count;
    count = 0;
    for (int unsigned channel = 0; channel < CH_MAX; channel++) begin
      if (code_channel_bits(code, channel) != '0) count++;
    end
    return count;
  endfunction

  function automatic int unsigned width_code_bits(skf_code_e code);
    return (code == CODE_RGBA16F) ? 5 : 4;
  endfunction

  // bit offset of the base of a lane, after the width codes
  function automatic int unsigned base_offset(skf_code_e code, int unsigned lane);
    int unsigned offset;
    offset = channel_count(code) * width_code_bits(code);
    for (int unsigned prior = 0; prior < lane; prior++) offset += channel_bits(code, prior);
    return offset;
  endfunction

  // WIDTH CODES, BASES AND FIELD OFFSETS
  logic [Lanes-1:0][ WCODE_W-1:0] width_code;
  logic [Lanes-1:0][SAMPLE_W-1:0] base;
  logic [Lanes-1:0][ OffsetW-1:0] field_offset;

  always_comb begin
    logic [OffsetW-1:0] header_bits;
    logic [OffsetW-1:0] width_sum;
    header_bits = OffsetW'(base_offset(code_i, channel_count(code_i)));
    width_sum   = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (code_i == CODE_RGBA16F) width_code[lane] = record_i[5*lane+:5];
      else width_code[lane] = {1'b0, record_i[4*lane+:4]};
      base[lane] = SAMPLE_W'(record_i >> base_offset(code_i, lane)) &
          SAMPLE_W'((1 << channel_bits(code_i, lane)) - 1);
      field_offset[lane] = header_bits + (width_sum << 4) - width_sum;
      width_sum += OffsetW'(width_code[lane]);
    end

    // the second R8 tile of the pair sits in lane 1
    if (code_i == CODE_R8) begin
      width_code[1] = {1'b0, second_i[3:0]};
      base[1] = SAMPLE_W'(second_i[11:4]);
    end
  end

  logic locate_valid_q;
  skf_code_e locate_code_q;
  logic [Lanes-1:0] locate_raw_q;
  logic [TagW-1:0] locate_tag_q;
  logic [Lanes-1:0][WCODE_W-1:0] locate_width_code_q;
  logic [Lanes-1:0][SAMPLE_W-1:0] locate_base_q;
  logic [Lanes-1:0][OffsetW-1:0] locate_offset_q;
  logic [RecordW-1:0] locate_record_q;
  logic [SecondW-1:0] locate_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) locate_valid_q <= 1'b0;
    else locate_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      locate_code_q <= code_i;
      locate_raw_q <= raw_i;
      locate_tag_q <= tag_i;
      locate_width_code_q <= width_code;
      locate_base_q <= base;
      locate_offset_q <= field_offset;
      locate_record_q <= record_i;
      locate_second_q <= second_i;
    end
  end

  // FIELD SHIFT
  // The field offsets are registered ahead of this shift, because its selects fan out over the
  // whole record.
  logic [Lanes-1:0][FieldW-1:0] field;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (locate_raw_q[lane]) field[lane] = locate_record_q[FieldW*lane+:FieldW];
      else field[lane] = FieldW'(locate_record_q >> locate_offset_q[lane]);
    end
    if (locate_code_q == CODE_R8) begin
      field[1] = locate_raw_q[1] ? FieldW'(locate_second_q) : FieldW'(locate_second_q >> 12);
    end
  end

  logic shift_valid_q;
  skf_code_e shift_code_q;
  logic [Lanes-1:0] shift_raw_q;
  logic [TagW-1:0] shift_tag_q;
  logic [Lanes-1:0][WCODE_W-1:0] shift_width_code_q;
  logic [Lanes-1:0][SAMPLE_W-1:0] shift_base_q;
  logic [Lanes-1:0][FieldW-1:0] shift_field_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shift_valid_q <= 1'b0;
    else shift_valid_q <= locate_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (locate_valid_q) begin
      shift_code_q <= locate_code_q;
      shift_raw_q <= locate_raw_q;
      shift_tag_q <= locate_tag_q;
      shift_width_code_q <= locate_width_code_q;
      shift_base_q <= locate_base_q;
      shift_field_q <= field;
    end
  end

  // RESIDUAL SELECT AND INVERSE ZIGZAG
  // Residual i of a lane sits at bit (i-1)*w of the field. Every width has its own candidate, so
  // the select is a mux on the width code rather than a shifter.
  logic [Lanes-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] sample;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [SAMPLE_W-1:0] mask;
    assign mask = SAMPLE_W'((1 << channel_bits(shift_code_q, lane)) - 1);
    assign sample[lane][0] = shift_raw_q[lane] ? SAMPLE_W'(shift_field_q[lane][15:0]) :
        shift_base_q[lane];
    for (genvar pixel = 1; pixel < TILE_PIX; pixel++) begin : g_pixel
      logic [MaxWidth:0][SAMPLE_W-1:0] candidate;
      logic [SAMPLE_W-1:0] zigzag;
      assign candidate[0] = '0;
      for (genvar width = 1; width <= MaxWidth; width++) begin : g_width
        assign candidate[width] = SAMPLE_W'(shift_field_q[lane][(pixel-1)*width+:width]);
      end
      assign zigzag = (shift_width_code_q[lane] <= WCODE_W'(MaxWidth)) ?
          candidate[shift_width_code_q[lane]] : '0;
      assign sample[lane][pixel] = shift_raw_q[lane] ?
          SAMPLE_W'(shift_field_q[lane][16*pixel+:16]) :
          (({1'b0, zigzag[SAMPLE_W-1:1]} ^ {SAMPLE_W{zigzag[0]}}) & mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_o <= 1'b0;
    else valid_o <= shift_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (shift_valid_q) begin
      code_o <= shift_code_q;
      raw_o <= shift_raw_q;
      tag_o <= shift_tag_q;
      sample_o <= sample;
    end
  end

  assign busy_o = locate_valid_q || shift_valid_q || valid_o;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_code_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {code_i, raw_i, tag_i}
  ));
`endif

endmodule

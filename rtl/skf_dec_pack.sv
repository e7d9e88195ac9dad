// Decoder inverse colour transform, format pack and beat output.
module skf_dec_pack (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input skf_pkg::skf_code_e code_i,
    input logic [3:0] raw_i,
    input logic to_ab_i,
    input logic [skf_pkg::DEST_IDX_W-1:0] destination_i,
    input logic [skf_pkg::BEAT_W-1:0] beat_i,  // first beat of the group
    input logic last_i,  // last group of the job
    input logic error_i,
    input logic [3:0][skf_pkg::TILE_PIX-1:0][skf_pkg::SAMPLE_W-1:0] value_i,
    output skf_pkg::skf_dec_write_t write_o,
    output logic write_valid_o,
    output logic busy_o
);

  import skf_pkg::*;

  localparam int unsigned Lanes = 4;
  localparam int unsigned WordW = 16;
  localparam int unsigned GroupBeats = 4;
  localparam int unsigned SignedW = SAMPLE_W + 2;

  typedef logic [Lanes-1:0][TILE_PIX-1:0][WordW-1:0] word_grid_t;

  // (N+1)-bit chroma pattern as a signed number
  function automatic logic signed [SignedW-1:0] chroma(logic [SAMPLE_W-1:0] value, skf_code_e code);
    unique case (code)
      CODE_RGB565: return SignedW'($signed(value[6:0]));
      CODE_RGBA8: return SignedW'($signed(value[8:0]));
      CODE_RGB10A2: return SignedW'($signed(value[10:0]));
      default: return SignedW'($signed(value[16:0]));
    endcase
  endfunction

  function automatic logic [WordW-1:0] rgb_mask(skf_code_e code);
    unique case (code)
      CODE_RGB565: return 16'h003f;
      CODE_RGBA8: return 16'h00ff;
      CODE_RGB10A2: return 16'h03ff;
      default: return 16'hffff;
    endcase
  endfunction

  // inverse of the order-preserving half-float map
  function automatic logic [WordW-1:0] half_float(logic [WordW-1:0] mapped);
    return mapped[15] ? {1'b0, mapped[14:0]} : ~mapped;
  endfunction

  // INVERSE YCOCG-R
  // R is rebuilt as t + (Co - (Co >> 1)) so that it does not wait for B, which keeps the stage
  // at two dependent adds.
  word_grid_t word;
  logic transform;
  logic [WordW-1:0] rgb_limit;

  assign transform = !raw_i[0] && (code_i == CODE_RGB565 || code_i == CODE_RGBA8 ||
      code_i == CODE_RGB10A2 || code_i == CODE_RGBA16F);
  assign rgb_limit = rgb_mask(code_i);

  for (genvar pixel = 0; pixel < TILE_PIX; pixel++) begin : g_transform
    logic signed [SignedW-1:0] luma;
    logic signed [SignedW-1:0] co;
    logic signed [SignedW-1:0] cg;
    logic signed [SignedW-1:0] t_value;
    logic signed [SignedW-1:0] co_rest;
    assign luma = SignedW'(value_i[0][pixel]);
    assign co = chroma(value_i[1][pixel], code_i);
    assign cg = chroma(value_i[2][pixel], code_i);
    assign t_value = luma - (cg >>> 1);
    assign co_rest = co - (co >>> 1);
    assign word[0][pixel] = transform ? WordW'(t_value + co_rest) & rgb_limit :
        value_i[0][pixel][WordW-1:0];
    assign word[1][pixel] = transform ? WordW'(cg + t_value) & rgb_limit :
        value_i[1][pixel][WordW-1:0];
    assign word[2][pixel] = transform ? WordW'(t_value - (co >>> 1)) & rgb_limit :
        value_i[2][pixel][WordW-1:0];
    assign word[3][pixel] = value_i[3][pixel][WordW-1:0];
  end

  logic transform_valid_q;
  skf_code_e transform_code_q;
  logic [Lanes-1:0] transform_raw_q;
  logic transform_to_ab_q;
  logic [DEST_IDX_W-1:0] transform_destination_q;
  logic [BEAT_W-1:0] transform_beat_q;
  logic transform_last_q;
  logic transform_error_q;
  word_grid_t transform_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) transform_valid_q <= 1'b0;
    else transform_valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      transform_code_q <= code_i;
      transform_raw_q <= raw_i;
      transform_to_ab_q <= to_ab_i;
      transform_destination_q <= destination_i;
      transform_beat_q <= beat_i;
      transform_last_q <= last_i;
      transform_error_q <= error_i;
      transform_word_q <= word;
    end
  end

  // FORMAT PACK
  logic [GroupBeats-1:0][DATA_W-1:0] packed_group;
  logic [GroupBeats*DATA_W-1:0] raw_bytes;
  logic [GroupBeats*DATA_W-1:0] pixel_bytes;
  logic [DATA_W-1:0] r8_bytes;
  logic [DATA_W-1:0] rg8_bytes;
  logic [DATA_W-1:0] y10_bytes;
  logic [2*DATA_W-1:0] uv10_bytes;
  logic [DATA_W-1:0] rgb565_bytes;
  logic [2*DATA_W-1:0] rgba8_bytes;
  logic [2*DATA_W-1:0] rgb10a2_bytes;
  logic [4*DATA_W-1:0] rgba16f_bytes;

  for (genvar pixel = 0; pixel < TILE_PIX; pixel++) begin : g_pack
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_raw
      assign raw_bytes[DATA_W*lane+WordW*pixel+:WordW] = transform_word_q[lane][pixel];
      assign rgba16f_bytes[64*pixel+16*lane+:16] = half_float(transform_word_q[lane][pixel]);
    end
    for (genvar tile = 0; tile < 2; tile++) begin : g_r8
      assign r8_bytes[128*tile+8*pixel+:8] = transform_raw_q[tile] ?
          transform_word_q[tile][pixel/2][8*(pixel%2)+:8] : transform_word_q[tile][pixel][7:0];
    end
    assign rg8_bytes[16*pixel+:16] = {
      transform_word_q[1][pixel][7:0], transform_word_q[0][pixel][7:0]
    };
    assign y10_bytes[16*pixel+:16] = {transform_word_q[0][pixel][9:0], 6'd0};
    assign uv10_bytes[32*pixel+:32] = {
      transform_word_q[1][pixel][9:0], 6'd0, transform_word_q[0][pixel][9:0], 6'd0
    };
    assign rgb565_bytes[16*pixel+:16] = {
      transform_word_q[0][pixel][5:1],
      transform_word_q[1][pixel][5:0],
      transform_word_q[2][pixel][5:1]
    };
    assign rgba8_bytes[32*pixel+:32] = {
      transform_word_q[3][pixel][7:0],
      transform_word_q[2][pixel][7:0],
      transform_word_q[1][pixel][7:0],
      transform_word_q[0][pixel][7:0]
    };
    assign rgb10a2_bytes[32*pixel+:32] = {
      transform_word_q[3][pixel][1:0],
      transform_word_q[2][pixel][9:0],
      transform_word_q[1][pixel][9:0],
      transform_word_q[0][pixel][9:0]
    };
  end

  always_comb begin
    unique case (transform_code_q)
      CODE_R8: pixel_bytes = (GroupBeats * DATA_W)'(r8_bytes);
      CODE_RG8: pixel_bytes = (GroupBeats * DATA_W)'(rg8_bytes);
      CODE_Y10: pixel_bytes = (GroupBeats * DATA_W)'(y10_bytes);
      CODE_UV10: pixel_bytes = (GroupBeats * DATA_W)'(uv10_bytes);
      CODE_RGB565: pixel_bytes = (GroupBeats * DATA_W)'(rgb565_bytes);
      CODE_RGBA8: pixel_bytes = (GroupBeats * DATA_W)'(rgba8_bytes);
      CODE_RGB10A2: pixel_bytes = (GroupBeats * DATA_W)'(rgb10a2_bytes);
      default: pixel_bytes = rgba16f_bytes;
    endcase
    if (transform_error_q) packed_group = '0;
    else if (transform_raw_q[0] && (transform_code_q != CODE_R8)) packed_group = raw_bytes;
    else packed_group = pixel_bytes;
  end

  // OUTPUT
  // A group of two or four beats is held and sent one beat a cycle. The next group can only
  // arrive once the last of them has gone, because the issue stage spaces groups by their beats.
  logic [GroupBeats-2:0][DATA_W-1:0] hold_q;
  logic [DATA_W-1:0] data_q;
  logic [1:0] remaining_q;
  logic job_last_q;
  logic out_valid_q;
  logic out_to_ab_q;
  logic [DEST_IDX_W-1:0] out_destination_q;
  logic [BEAT_W-1:0] out_beat_q;
  logic out_last_q;
  logic out_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      remaining_q <= '0;
      job_last_q <= 1'b0;
      out_to_ab_q <= 1'b0;
      out_destination_q <= '0;
      out_beat_q <= '0;
      out_last_q <= 1'b0;
      out_error_q <= 1'b0;
    end else if (transform_valid_q) begin
      out_valid_q <= 1'b1;
      remaining_q <= 2'(code_group_beats(transform_code_q) - 3'd1);
      job_last_q <= transform_last_q;
      out_to_ab_q <= transform_to_ab_q;
      out_destination_q <= transform_destination_q;
      out_beat_q <= transform_beat_q;
      out_last_q <= transform_last_q && (code_group_beats(transform_code_q) == 3'd1);
      out_error_q <= transform_error_q;
    end else if (remaining_q != '0) begin
      out_valid_q <= 1'b1;
      remaining_q <= remaining_q - 1'b1;
      out_beat_q  <= out_beat_q + 1'b1;
      out_last_q  <= job_last_q && (remaining_q == 2'd1);
    end else begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transform_valid_q) begin
      data_q <= packed_group[0];
      hold_q <= packed_group[GroupBeats-1:1];
    end else if (remaining_q != '0) begin
      data_q <= hold_q[0];
      hold_q <= {DATA_W'(0), hold_q[GroupBeats-2:1]};
    end
  end

  assign write_valid_o = out_valid_q;
  assign write_o.to_ab = out_to_ab_q;
  assign write_o.dest = out_destination_q;
  assign write_o.beat = out_beat_q;
  assign write_o.last = out_last_q;
  assign write_o.err = out_error_q;
  assign write_o.data = data_q;

  assign busy_o = transform_valid_q || out_valid_q || (remaining_q != '0);

  // BEAT ORDER PER JOB
  logic job_open_q;  // a beat of the job has been written
  logic [BEAT_W-1:0] previous_beat_q;
  skf_code_e job_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      previous_beat_q <= '0;
      job_code_q <= CODE_R8;
    end else begin
      if (write_valid_o) begin
        job_open_q <= !write_o.last;
        previous_beat_q <= write_o.beat;
      end
      if (transform_valid_q) job_code_q <= transform_code_q;
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_raw_whole_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   transform_valid_q && (transform_code_q != CODE_R8) |->
                   transform_raw_q == {Lanes{transform_raw_q[0]}});
  a_group_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) transform_valid_q |-> remaining_q == '0);
  a_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_o && job_open_q |-> write_o.beat > previous_beat_q);
  a_beat_in_sb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_o |-> BEATS_W'(write_o.beat) < code_sb_beats(
      job_code_q
  ));
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_o |-> !$isunknown(write_o));
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {code_i, raw_i, to_ab_i, destination_i, beat_i, last_i, error_i}
  ));
`endif

endmodule

// Encoder front: format unpack, YCoCg-R, RGBA16F map, prediction and zigzag.
module skf_enc_xform #(
    // verilator lint_off UNUSEDPARAM
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT  // no size here depends on it
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  skf_pkg::skf_enc_beat_t beat_i,
    input  logic                   beat_valid_i,
    output logic                   beat_ready_o,
    output skf_pkg::skf_enc_tile_t tile_o,
    output logic                   tile_valid_o,
    output logic                   idle_o
);

  import skf_pkg::*;

  localparam int unsigned LaneCount = 16;  // pixel lanes of the colour transform
  localparam int unsigned AlphaLanes = 8;
  localparam int unsigned GroupTiles = 2;
  localparam int unsigned RawW = TILE_BYTES_MAX * 8;
  localparam int unsigned BeatRawSlots = RawW / DATA_W;

  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic [GroupTiles-1:0][CH_MAX-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] group_samples_t;

  function automatic sample_t low_mask(logic [4:0] bits);
    return sample_t'((32'd1 << bits) - 32'd1);
  endfunction

  // Any 16-bit word of the beat with a nonzero bit below the 10-bit sample
  function automatic logic low_bits_set(logic [DATA_W-1:0] data);
    logic found;
    found = 1'b0;
    for (int word = 0; word < DATA_W / 16; word++) begin
      found |= (data[16*word+:6] != '0);
    end
    return found;
  endfunction

  // Order-preserving integer of a half-float
  function automatic logic [15:0] fp16_order(logic [15:0] half);
    return half[15] ? ~half : (half | 16'h8000);
  endfunction

  // The format flags, the beat's place and pixels and the chroma mask are decoded ahead of the
  // input register, to keep the format decode off the lane selects.
  typedef struct packed {
    logic r8;
    logic rg8;
    logic rgb565;
    logic rgba8;
    logic rgb10a2;
    logic rgba16f;
    logic y10;
    logic uv10;
  } format_flags_t;

  // Place of a beat in its tile group
  typedef struct packed {
    logic       tile_first;
    logic       tile_done;
    logic [1:0] part;
    logic [3:0] tile;
  } beat_place_t;

  function automatic format_flags_t format_flags(skf_code_e code);
    format_flags_t flags;
    flags.r8      = (code == CODE_R8);
    flags.rg8     = (code == CODE_RG8);
    flags.rgb565  = (code == CODE_RGB565);
    flags.rgba8   = (code == CODE_RGBA8);
    flags.rgb10a2 = (code == CODE_RGB10A2);
    flags.rgba16f = (code == CODE_RGBA16F);
    flags.y10     = (code == CODE_Y10);
    flags.uv10    = (code == CODE_UV10);
    return flags;
  endfunction

  function automatic beat_place_t beat_place(skf_code_e code, logic [BEAT_W-1:0] beat);
    beat_place_t place;
    place.tile_first = 1'b1;
    place.tile_done  = 1'b1;
    place.part       = '0;
    place.tile       = beat[3:0];
    unique case (code)
      CODE_R8: place.tile = {beat[2:0], 1'b0};
      CODE_RGBA8, CODE_RGB10A2, CODE_UV10: begin
        place.tile_first = !beat[0];
        place.tile_done  = beat[0];
        place.part       = {1'b0, beat[0]};
        place.tile       = beat[4:1];
      end
      CODE_RGBA16F: begin
        place.tile_first = (beat[1:0] == 2'd0);
        place.tile_done  = (beat[1:0] == 2'd3);
        place.part       = beat[1:0];
        place.tile       = beat[5:2];
      end
      default: ;
    endcase
    return place;
  endfunction

  // Pixels of tile 0 that a beat writes
  function automatic logic [TILE_PIX-1:0] beat_pixels(skf_code_e code, logic [1:0] part);
    unique case (code)
      CODE_RGBA8, CODE_RGB10A2, CODE_UV10: return part[0] ? 16'hff00 : 16'h00ff;
      CODE_RGBA16F: return 16'h000f << {part, 2'd0};
      default: return '1;
    endcase
  endfunction

  // BEAT REGISTER
  // The coding format is registered with the beat, so the SB format decode and the flag and place
  // decode below sit in separate stages. The beat path from the assembly buffers leaves too little
  // time for both in one stage.
  // verilator lint_off UNUSEDSIGNAL
  skf_enc_beat_t beat_q;  // first is implied by beat 0
  // verilator lint_on UNUSEDSIGNAL
  skf_code_e     beat_code_q;
  logic          beat_valid_q;
  logic          ready_q;
  logic          in_sb_q;
  logic          beat_take;

  assign beat_ready_o = ready_q;
  assign beat_take    = beat_valid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      beat_valid_q <= 1'b0;
      in_sb_q      <= 1'b0;
    end else begin
      ready_q      <= 1'b1;
      beat_valid_q <= beat_take;
      if (beat_take) in_sb_q <= !beat_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      beat_q      <= beat_i;
      beat_code_q <= sb_code(beat_i.sb_fmt);
    end
  end

  // INPUT REGISTER
  // verilator lint_off UNUSEDSIGNAL
  skf_enc_beat_t                in_q;  // beat and first are decoded a stage earlier
  // verilator lint_on UNUSEDSIGNAL
  skf_code_e                    in_code_q;
  format_flags_t                in_flags_q;
  beat_place_t                  in_place_q;
  logic          [TILE_PIX-1:0] in_pixels_q;
  sample_t                      in_chroma_mask_q;
  logic                         in_low_bits_q;
  logic                         in_valid_q;
  beat_place_t                  place;
  logic                         beat_ten_bit;
  logic                         beat_low_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= beat_valid_q;
    end
  end

  assign place = beat_place(beat_code_q, beat_q.beat);
  assign beat_ten_bit = (beat_code_q == CODE_Y10) || (beat_code_q == CODE_UV10);
  assign beat_low_bits = beat_ten_bit && low_bits_set(beat_q.data);

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      in_q             <= beat_q;
      in_code_q        <= beat_code_q;
      in_flags_q       <= format_flags(beat_code_q);
      in_place_q       <= place;
      in_pixels_q      <= beat_pixels(beat_code_q, place.part);
      in_chroma_mask_q <= low_mask(code_channel_bits(beat_code_q, 1));
      in_low_bits_q    <= beat_low_bits;
    end
  end

  // COLOUR TRANSFORM LANES
  // Lane widths follow the widest format that uses the lane: four RGBA16F pixels, eight RGBA8 or
  // RGB10A2 pixels, sixteen RGB565 pixels.
  sample_t [ LaneCount-1:0] lane_y;
  sample_t [ LaneCount-1:0] lane_co;
  sample_t [ LaneCount-1:0] lane_cg;
  sample_t [AlphaLanes-1:0] lane_a;

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    localparam int unsigned RgbW = (lane < 4) ? 16 : ((lane < 8) ? 10 : 6);

    logic [RgbW-1:0] red;
    logic [RgbW-1:0] green;
    logic [RgbW-1:0] blue;
    logic [  RgbW:0] red_blue_sum;
    logic [  RgbW:0] green_t_sum;
    logic [RgbW-1:0] t_value;
    logic [RgbW-1:0] y_value;
    logic [  RgbW:0] co_value;
    logic [  RgbW:0] cg_value;

    logic [    15:0] word16;
    // verilator lint_off UNUSEDSIGNAL
    logic [    31:0] word32;  // alpha bits are read only in the eight alpha lanes
    logic [    63:0] word64;
    // verilator lint_on UNUSEDSIGNAL

    // unpack
    assign word16 = in_q.data[16*lane+:16];
    if (lane < 8) begin : g_word32
      assign word32 = in_q.data[32*lane+:32];
    end else begin : g_no_word32
      assign word32 = '0;
    end
    if (lane < 4) begin : g_word64
      assign word64 = in_q.data[64*lane+:64];
    end else begin : g_no_word64
      assign word64 = '0;
    end

    always_comb begin
      red   = '0;
      green = '0;
      blue  = '0;
      if (in_flags_q.rgb565) begin
        red |= RgbW'({word16[15:11], 1'b0});
        green |= RgbW'(word16[10:5]);
        blue |= RgbW'({word16[4:0], 1'b0});
      end
      if (in_flags_q.rgba8) begin
        red |= RgbW'(word32[7:0]);
        green |= RgbW'(word32[15:8]);
        blue |= RgbW'(word32[23:16]);
      end
      if (in_flags_q.rgb10a2) begin
        red |= RgbW'(word32[9:0]);
        green |= RgbW'(word32[19:10]);
        blue |= RgbW'(word32[29:20]);
      end
      if (in_flags_q.rgba16f) begin
        red |= RgbW'(fp16_order(word64[15:0]));
        green |= RgbW'(fp16_order(word64[31:16]));
        blue |= RgbW'(fp16_order(word64[47:32]));
      end
    end

    // YCoCg-R
    // t = B + (Co >> 1) is computed as (R + B) >> 1 and Y = t + (Cg >> 1) as (G + t) >> 1, which
    // keeps the transform at two dependent adds.
    assign red_blue_sum  = {1'b0, red} + {1'b0, blue};
    assign t_value       = RgbW'(red_blue_sum >> 1);
    assign co_value      = {1'b0, red} - {1'b0, blue};
    assign cg_value      = {1'b0, green} - {1'b0, t_value};
    assign green_t_sum   = {1'b0, green} + {1'b0, t_value};

    assign y_value       = RgbW'(green_t_sum >> 1);
    assign lane_y[lane]  = sample_t'(y_value);
    assign lane_co[lane] = sample_t'(co_value) & in_chroma_mask_q;
    assign lane_cg[lane] = sample_t'(cg_value) & in_chroma_mask_q;
    if (lane < AlphaLanes) begin : g_alpha
      always_comb begin
        lane_a[lane] = '0;
        if (in_flags_q.rgba8) lane_a[lane] |= sample_t'(word32[31:24]);
        if (in_flags_q.rgb10a2) lane_a[lane] |= sample_t'(word32[31:30]);
        if (in_flags_q.rgba16f) lane_a[lane] |= sample_t'(fp16_order(word64[63:48]));
      end
    end
  end

  // TILE ACCUMULATION
  group_samples_t            value_q;
  logic           [RawW-1:0] raw_q;
  logic           [RawW-1:0] raw_d;
  logic                      low_bits_q;
  logic                      low_bits_d;
  logic                      tile_first;
  logic                      tile_done;
  logic           [     3:0] tile_index;
  logic           [     1:0] beat_part;

  assign tile_first = in_place_q.tile_first;
  assign tile_done  = in_place_q.tile_done;
  assign beat_part  = in_place_q.part;
  assign tile_index = in_place_q.tile;

  // incoming values by tile pixel
  group_samples_t                incoming;
  group_samples_t                value_d;
  logic           [TILE_PIX-1:0] pixel_write;

  for (genvar pixel = 0; pixel < TILE_PIX; pixel++) begin : g_pixel
    sample_t [CH_MAX-1:0] tile0_value;

    always_comb begin
      tile0_value = '0;
      if (in_flags_q.r8) tile0_value[0] |= sample_t'(in_q.data[8*pixel+:8]);
      if (in_flags_q.rg8) begin
        tile0_value[0] |= sample_t'(in_q.data[16*pixel+:8]);
        tile0_value[1] |= sample_t'(in_q.data[16*pixel+8+:8]);
      end
      if (in_flags_q.rgb565) begin
        tile0_value |= {sample_t'(0), lane_cg[pixel], lane_co[pixel], lane_y[pixel]};
      end
      if (in_flags_q.rgba8 || in_flags_q.rgb10a2) begin
        tile0_value |= {lane_a[pixel&7], lane_cg[pixel&7], lane_co[pixel&7], lane_y[pixel&7]};
      end
      if (in_flags_q.rgba16f) begin
        tile0_value |= {lane_a[pixel&3], lane_cg[pixel&3], lane_co[pixel&3], lane_y[pixel&3]};
      end
      if (in_flags_q.y10) tile0_value[0] |= sample_t'(in_q.data[16*pixel+6+:10]);
      if (in_flags_q.uv10) begin
        tile0_value[0] |= sample_t'(in_q.data[32*(pixel&7)+6+:10]);
        tile0_value[1] |= sample_t'(in_q.data[32*(pixel&7)+22+:10]);
      end
    end

    assign pixel_write[pixel] = in_pixels_q[pixel];
    assign incoming[1][0][pixel] = sample_t'(in_q.data[8*(TILE_PIX+pixel)+:8]);

    for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_channel
      assign incoming[0][channel][pixel] = tile0_value[channel];
      if (channel > 0) begin : g_unused
        assign incoming[1][channel][pixel] = '0;
      end
      for (genvar tile = 0; tile < GroupTiles; tile++) begin : g_tile
        assign value_d[tile][channel][pixel] = (tile == 1 || pixel_write[pixel]) ?
            incoming[tile][channel][pixel] : value_q[tile][channel][pixel];
      end
    end
  end

  // raw bytes above the tile size stay zero
  always_comb begin
    raw_d = raw_q;
    if (tile_first) begin
      raw_d = RawW'(in_q.data);
    end else begin
      for (int slot = 1; slot < BeatRawSlots; slot++) begin
        if (slot == int'(beat_part)) raw_d[DATA_W*slot+:DATA_W] = in_q.data;
      end
    end
  end

  assign low_bits_d = in_low_bits_q || (!tile_first && low_bits_q);

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      value_q    <= value_d;
      raw_q      <= raw_d;
      low_bits_q <= low_bits_d;
    end
  end

  // group control
  logic                       group_valid_q;
  logic        [AB_IDX_W-1:0] group_ab_q;
  skf_sb_fmt_t                group_sb_fmt_q;
  skf_code_e                  group_code_q;
  logic        [         3:0] group_tile_q;
  logic                       group_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q  <= 1'b0;
      group_ab_q     <= '0;
      group_sb_fmt_q <= '0;
      group_code_q   <= CODE_R8;
      group_tile_q   <= '0;
      group_last_q   <= 1'b0;
    end else begin
      group_valid_q <= in_valid_q && tile_done;
      if (in_valid_q && tile_done) begin
        group_ab_q     <= in_q.ab;
        group_sb_fmt_q <= in_q.sb_fmt;
        group_code_q   <= in_code_q;
        group_tile_q   <= tile_index;
        group_last_q   <= in_q.last;
      end
    end
  end

  // PREDICTION AND ZIGZAG
  group_samples_t coded;

  for (genvar tile = 0; tile < GroupTiles; tile++) begin : g_predict_tile
    for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_predict_channel
      logic    [4:0] bits;
      sample_t       mask;
      logic          keep;

      // the second tile of a group carries R8 only
      assign keep = (tile == 0) || (group_code_q == CODE_R8);
      assign bits = code_channel_bits(group_code_q, channel);
      assign mask = low_mask(bits) & {SAMPLE_W{keep}};
      assign coded[tile][channel][0] = value_q[tile][channel][0] & mask;

      for (genvar pixel = 1; pixel < TILE_PIX; pixel++) begin : g_predict_pixel
        localparam int unsigned Left = (pixel + TILE_PIX - 1) & (TILE_PIX - 1);
        localparam int unsigned Above = (pixel + TILE_PIX - 4) & (TILE_PIX - 1);

        sample_t prediction;
        sample_t residual;
        logic    sign;

        if (pixel < 4) begin : g_first_row
          assign prediction = value_q[tile][channel][Left];
        end else if ((pixel & 3) == 0) begin : g_first_column
          assign prediction = value_q[tile][channel][Above];
        end else begin : g_interior
          logic [SAMPLE_W:0] neighbour_sum;
          assign neighbour_sum = {1'b0, value_q[tile][channel][Left]} +
                                 {1'b0, value_q[tile][channel][Above]};
          assign prediction = SAMPLE_W'(neighbour_sum >> 1);
        end
        assign residual = (value_q[tile][channel][pixel] - prediction) & mask;
        assign sign = |(residual & ~(mask >> 1));
        assign coded[tile][channel][pixel] =
            ({residual[SAMPLE_W-2:0], 1'b0} ^ {SAMPLE_W{sign}}) & mask;
      end
    end
  end

  // OUTPUT REGISTER
  logic tile_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_valid_q <= 1'b0;
    end else begin
      tile_valid_q <= group_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_q) begin
      tile_o.ab       <= group_ab_q;
      tile_o.sb_fmt   <= group_sb_fmt_q;
      tile_o.code     <= group_code_q;
      tile_o.tile     <= group_tile_q;
      tile_o.pair     <= (group_code_q == CODE_R8);
      tile_o.sb_last  <= group_last_q;
      tile_o.low_bits <= low_bits_q;
      tile_o.sample   <= coded;
      tile_o.raw      <= raw_q;
    end
  end

  assign tile_valid_o = tile_valid_q;
  assign idle_o = !in_sb_q && !beat_valid_q && !in_valid_q && !group_valid_q && !tile_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic          stall_q;
  skf_enc_beat_t stalled_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= beat_valid_i && !beat_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_beat_q <= beat_i;
  end

  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stall_q |-> beat_valid_i && beat_i == stalled_beat_q);
  a_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take |-> beat_i.first == (beat_i.beat == '0) &&
                   beat_i.first == !in_sb_q);
  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take && in_sb_q |-> beat_i.beat == beat_q.beat + 1'b1 &&
                   beat_i.sb_fmt == beat_q.sb_fmt && beat_i.ab == beat_q.ab);
  a_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take |-> beat_i.last == (BEATS_W'(beat_i.beat) ==
                                                 sb_beats(
      beat_i.sb_fmt
  ) - 1'b1));
  a_tile_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tile_valid_o |-> !$isunknown(tile_o));
`endif

endmodule

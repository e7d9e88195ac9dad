// Width selection, raw and solid escapes and the residual fields of each tile group.
module skf_enc_pack_width #(
    // verilator lint_off UNUSEDPARAM
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT  // no size here depends on it
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  skf_pkg::skf_enc_tile_t  tile_i,
    input  logic                    tile_valid_i,
    output skf_pkg::skf_enc_group_t group_o,
    output logic                    group_valid_o,
    output logic                    idle_o
);

  import skf_pkg::*;

  localparam int unsigned GroupTiles = 2;
  localparam int unsigned ResCount = TILE_PIX - 1;
  localparam int unsigned WidthW = WCODE_W;
  localparam int unsigned FieldW = ENC_FIELD_W;
  localparam int unsigned PairBits = 8;  // R8 channel width
  localparam int unsigned PairFieldW = ENC_PAIR_FIELD_W;
  localparam int unsigned PairRecW = TILE_BYTES_MAX;  // R8 tile of 16 bytes, in bits
  localparam int unsigned PairHeadW = ENC_PAIR_HEAD_W;
  localparam int unsigned RecW = TILE_BYTES_MAX * 8;
  localparam int unsigned HeadW = ENC_HEAD_W;
  localparam int unsigned StepW = ENC_STEP_W;
  localparam int unsigned TotalW = 7;  // widths of a tile, up to 66
  localparam int unsigned BitsW = 11;  // coded bits, up to 1076
  localparam int unsigned GroupLenW = ENC_GROUP_LEN_W;

  typedef logic [WidthW-1:0] width_t;
  typedef logic [CH_MAX-1:0][SAMPLE_W-1:0] bases_t;

  function automatic width_t bit_length(logic [SAMPLE_W-1:0] value);
    width_t length;
    length = '0;
    for (int position = 0; position < SAMPLE_W; position++) begin
      if (value[position]) length = width_t'(position + 1);
    end
    return length;
  endfunction

  // width codes and bases ahead of the residuals
  function automatic logic [BitsW-1:0] head_bits(skf_fmt_e format);
    unique case (format)
      FMT_R8:                 return BitsW'(12);
      FMT_RG8:                return BitsW'(24);
      FMT_RGB565:             return BitsW'(32);
      FMT_RGBA8, FMT_RGB10A2: return BitsW'(50);
      default:                return BitsW'(86);
    endcase
  endfunction

  // fifteen residuals of w bits each, packed back to back
  function automatic logic [FieldW-1:0] residual_field(logic [FieldW-1:0] residual, width_t width);
    logic [FieldW-1:0] field;
    field = '0;
    for (int candidate = 1; candidate <= SAMPLE_W; candidate++) begin
      if (int'(width) == candidate) begin
        for (int index = 0; index < ResCount; index++) begin
          for (int position = 0; position < candidate; position++) begin
            field[index*candidate+position] = residual[index*SAMPLE_W+position];
          end
        end
      end
    end
    return field;
  endfunction

  // WIDTH SELECTION, STAGE 1
  logic                                       s1_valid_q;
  skf_enc_tile_t                              s1_tile_q;
  width_t        [GroupTiles-1:0][CH_MAX-1:0] s1_width_q;
  width_t        [GroupTiles-1:0][CH_MAX-1:0] width_d;

  for (genvar tile = 0; tile < GroupTiles; tile++) begin : g_width_tile
    for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_width_channel
      logic [TILE_PIX-1:0][SAMPLE_W-1:0] samples;
      logic [SAMPLE_W-1:0]               residual_or;

      assign samples = tile_i.sample[tile][channel];

      always_comb begin
        residual_or = '0;
        for (int pixel = 1; pixel < TILE_PIX; pixel++) begin
          residual_or |= samples[pixel];
        end
      end

      assign width_d[tile][channel] = bit_length(residual_or);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= tile_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_valid_i) begin
      s1_tile_q  <= tile_i;
      s1_width_q <= width_d;
    end
  end

  // WIDTH SELECTION, STAGE 2
  skf_fmt_e                              s1_format;
  logic                                  s1_pair;
  logic                                  s1_first;
  width_t   [    CH_MAX-1:0]             width0;
  width_t                                width1;
  logic     [    TotalW-1:0]             total0;
  logic     [    CH_MAX-1:0][ StepW-1:0] steps0;
  logic     [     BitsW-1:0]             bits0;
  logic     [     BitsW-1:0]             bits1;
  logic     [     BitsW-1:0]             coded_len0;
  logic     [     BitsW-1:0]             coded_len1;
  logic     [     BitsW-1:0]             tile_bytes;
  logic                                  raw0;
  logic                                  raw1;
  logic     [ GroupLenW-1:0]             len0;
  logic     [ GroupLenW-1:0]             len1;
  logic     [    CH_MAX-1:0][FieldW-1:0] field0;
  logic     [PairFieldW-1:0]             field1;
  logic     [     HeadW-1:0]             head0;
  logic     [ PairHeadW-1:0]             head1;
  bases_t                                bases0;
  bases_t                                bases1;

  assign s1_format = s1_tile_q.format;
  assign s1_pair   = s1_tile_q.pair;
  assign s1_first  = (s1_tile_q.tile == '0);
  assign width0    = s1_width_q[0];
  assign width1    = s1_width_q[1][0];

  // bit count and raw escape
  always_comb begin
    total0 = '0;
    for (int channel = 0; channel < CH_MAX; channel++) begin
      steps0[channel] = StepW'(total0);
      total0 += TotalW'(width0[channel]);
    end
    bits0 = head_bits(s1_format) + ((BitsW'(total0) << 4) - BitsW'(total0));
    bits1 = BitsW'(PairHeadW) + ((BitsW'(width1) << 4) - BitsW'(width1));
    coded_len0 = (bits0 + BitsW'(7)) >> 3;
    coded_len1 = (bits1 + BitsW'(7)) >> 3;
    tile_bytes = BitsW'(fmt_tile_bytes(s1_format));
    raw0 = (coded_len0 >= tile_bytes);
    raw1 = (coded_len1 >= BitsW'(PairRecW / 8));
    len0 = raw0 ? GroupLenW'(tile_bytes) : GroupLenW'(coded_len0);
    len1 = '0;
    if (s1_pair) len1 = raw1 ? GroupLenW'(PairRecW / 8) : GroupLenW'(coded_len1);
  end

  // residual placement, stage 1
  for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_field
    assign field0[channel] = residual_field(
        s1_tile_q.sample[0][channel][TILE_PIX-1:1], width0[channel]
    );
    assign bases0[channel] = s1_tile_q.sample[0][channel][0];
    if (channel == 0) begin : g_pair_base
      assign bases1[channel] = s1_tile_q.sample[1][0][0];
    end else begin : g_no_pair_base
      assign bases1[channel] = '0;
    end
  end

  assign field1 = PairFieldW'(residual_field(s1_tile_q.sample[1][0][TILE_PIX-1:1], width1));

  // width codes and bases
  always_comb begin
    head1 = {bases1[0][PairBits-1:0], width1[3:0]};
    unique case (s1_format)
      FMT_R8:  head0 = HeadW'({bases0[0][7:0], width0[0][3:0]});
      FMT_RG8: head0 = HeadW'({bases0[1][7:0], bases0[0][7:0], width0[1][3:0], width0[0][3:0]});
      FMT_RGB565: begin
        head0 = HeadW'({
          bases0[2][6:0],
          bases0[1][6:0],
          bases0[0][5:0],
          width0[2][3:0],
          width0[1][3:0],
          width0[0][3:0]
        });
      end
      FMT_RGBA8: begin
        head0 = HeadW'({
          bases0[3][7:0],
          bases0[2][8:0],
          bases0[1][8:0],
          bases0[0][7:0],
          width0[3][3:0],
          width0[2][3:0],
          width0[1][3:0],
          width0[0][3:0]
        });
      end
      FMT_RGB10A2: begin
        head0 = HeadW'({
          bases0[3][1:0],
          bases0[2][10:0],
          bases0[1][10:0],
          bases0[0][9:0],
          width0[3][3:0],
          width0[2][3:0],
          width0[1][3:0],
          width0[0][3:0]
        });
      end
      default: begin
        head0 = HeadW'({
          bases0[3][15:0],
          bases0[2][16:0],
          bases0[1][16:0],
          bases0[0][15:0],
          width0[3],
          width0[2],
          width0[1],
          width0[0]
        });
      end
    endcase
  end

  // solid detection
  // Every width 0 leaves a tile flat at its base, so flat tiles with equal bases are 256 equal
  // pixels. The transforms are bijections, so equal coded bases mean equal client bytes.
  logic                              flat0;
  logic                              flat1;
  bases_t                            reference;
  bases_t                            reference_q;
  logic                              solid_d;
  logic                              solid_q;
  logic   [ COLOUR_W-1:0]            colour;
  logic   [ COLOUR_W-1:0]            colour_q;
  logic   [NUM_TILES-1:0][LEN_W-1:0] lens;
  logic   [NUM_TILES-1:0][LEN_W-1:0] lens_q;

  always_comb begin
    flat0 = (width0 == '0);
    flat1 = (width1 == '0);
    reference = s1_first ? bases0 : reference_q;
    solid_d   = (s1_first || solid_q) && flat0 && (bases0 == reference) &&
                (!s1_pair || (flat1 && bases1 == reference));
    colour = colour_q;
    if (s1_first) begin
      colour = s1_tile_q.raw[COLOUR_W-1:0];
      unique case (fmt_pix_shift(
          s1_format
      ))
        2'd0: colour[COLOUR_W-1:8] = '0;
        2'd1: colour[COLOUR_W-1:16] = '0;
        2'd2: colour[COLOUR_W-1:32] = '0;
        default: ;
      endcase
    end
    lens = lens_q;
    lens[s1_tile_q.tile] = len0;
    if (s1_pair) lens[s1_tile_q.tile+1'b1] = len1;
  end

  typedef struct packed {
    logic solid;
    logic [NUM_TILES-1:0][LEN_W-1:0] len;
    logic [COLOUR_W-1:0] colour;
  } sb_summary_t;

  sb_summary_t summary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solid_q <= 1'b0;
    end else if (s1_valid_q) begin
      solid_q <= solid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      reference_q <= reference;
      colour_q    <= colour;
      lens_q      <= lens;
      if (s1_tile_q.sb_last) begin
        summary_q.solid  <= solid_d;
        summary_q.len    <= solid_d ? '0 : lens;
        summary_q.colour <= solid_d ? colour : '0;
      end
    end
  end

  // stage 2 registers
  logic                                  s2_valid_q;
  logic     [  AB_IDX_W-1:0]             s2_ab_q;
  skf_fmt_e                              s2_format_q;
  logic                                  s2_pair_q;
  logic                                  s2_last_q;
  logic     [    CH_MAX-1:0][ StepW-1:0] s2_steps_q;
  logic                                  s2_raw0_q;
  logic                                  s2_raw1_q;
  logic     [ GroupLenW-1:0]             s2_len0_q;
  logic     [ GroupLenW-1:0]             s2_len1_q;
  logic     [    CH_MAX-1:0][FieldW-1:0] s2_field0_q;
  logic     [PairFieldW-1:0]             s2_field1_q;
  logic     [     HeadW-1:0]             s2_head0_q;
  logic     [ PairHeadW-1:0]             s2_head1_q;
  logic     [      RecW-1:0]             s2_raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) s2_last_q <= s1_tile_q.sb_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ab_q     <= s1_tile_q.ab;
      s2_format_q <= s1_format;
      s2_pair_q   <= s1_pair;
      s2_steps_q  <= steps0;
      s2_raw0_q   <= raw0;
      s2_raw1_q   <= raw1;
      s2_len0_q   <= len0;
      s2_len1_q   <= len1;
      s2_field0_q <= field0;
      s2_field1_q <= field1;
      s2_head0_q  <= head0;
      s2_head1_q  <= head1;
      s2_raw_q    <= s1_tile_q.raw;
    end
  end

  assign group_valid_o  = s2_valid_q;
  assign group_o.ab     = s2_ab_q;
  assign group_o.format = s2_format_q;
  assign group_o.pair   = s2_pair_q;
  assign group_o.last   = s2_last_q;
  assign group_o.steps  = s2_steps_q;
  assign group_o.raw0   = s2_raw0_q;
  assign group_o.raw1   = s2_raw1_q;
  assign group_o.len0   = s2_len0_q;
  assign group_o.len1   = s2_len1_q;
  assign group_o.field0 = s2_field0_q;
  assign group_o.field1 = s2_field1_q;
  assign group_o.head0  = s2_head0_q;
  assign group_o.head1  = s2_head1_q;
  assign group_o.raw    = s2_raw_q;
  assign group_o.solid  = summary_q.solid;
  assign group_o.len    = summary_q.len;
  assign group_o.colour = summary_q.colour;

  // IDLE
  logic in_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sb_q <= 1'b0;
    end else if (tile_valid_i) begin
      in_sb_q <= !tile_i.sb_last;
    end
  end

  assign idle_o = !in_sb_q && !s1_valid_q && !s2_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [3:0] next_tile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tile_q <= '0;
    end else if (tile_valid_i) begin
      next_tile_q <= tile_i.sb_last ? '0 : tile_i.tile + (tile_i.pair ? 4'd2 : 4'd1);
    end
  end

  a_tile_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tile_valid_i |-> tile_i.tile == next_tile_q &&
                   tile_i.pair == (tile_i.format == FMT_R8));
  a_tile_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tile_valid_i |-> tile_i.sb_last ==
                   (tile_i.tile == (tile_i.pair ? 4'd14 : 4'd15)));
  a_tile_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tile_valid_i |-> !$isunknown(tile_i));
  a_length_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q |-> len0 >= GroupLenW'(2) &&
                   BitsW'(len0) <= tile_bytes && len1 <= GroupLenW'(PairRecW / 8));
`endif

endmodule

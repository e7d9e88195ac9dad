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
  localparam int unsigned ResidualCount = TILE_PIX - 1;
  localparam int unsigned WidthW = WCODE_W;
  localparam int unsigned FieldW = ENC_FIELD_W;
  localparam int unsigned PairBits = 8;  // R8 channel width
  localparam int unsigned PairFieldW = ENC_PAIR_FIELD_W;
  localparam int unsigned PairRecordW = TILE_BYTES_MAX;  // R8 tile of 16 bytes, in bits
  localparam int unsigned PairHeadW = ENC_PAIR_HEAD_W;
  localparam int unsigned RecordW = TILE_BYTES_MAX * 8;
  localparam int unsigned HeadW = ENC_HEAD_W;
  localparam int unsigned StepW = ENC_STEP_W;
  localparam int unsigned TotalW = 7;  // widths of a tile, up to 66
  localparam int unsigned BitsW = 11;  // coded bits, up to 1076
  localparam int unsigned GroupLenW = ENC_GROUP_LEN_W;
  localparam int unsigned LowW = 12;  // bits 5:0 of a UV10 pixel, V above U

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
  function automatic logic [BitsW-1:0] head_bits(skf_code_e code);
    unique case (code)
      CODE_R8:                  return BitsW'(12);
      CODE_Y10:                 return BitsW'(14);
      CODE_RG8:                 return BitsW'(24);
      CODE_UV10:                return BitsW'(28);
      CODE_RGB565:              return BitsW'(32);
      CODE_RGBA8, CODE_RGB10A2: return BitsW'(50);
      default:                  return BitsW'(86);
    endcase
  endfunction

  // fifteen residuals of w bits each, packed back to back
  function automatic logic [FieldW-1:0] residual_field(logic [FieldW-1:0] residual, width_t width);
    logic [FieldW-1:0] field;
    field = '0;
    for (int candidate = 1; candidate <= SAMPLE_W; candidate++) begin
      if (int'(width) == candidate) begin
        for (int index = 0; index < ResidualCount; index++) begin
          for (int position = 0; position < candidate; position++) begin
            field[index*candidate+position] = residual[index*SAMPLE_W+position];
          end
        end
      end
    end
    return field;
  endfunction

  // WIDTH SELECTION, STAGE 1
  logic                                       tile_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  skf_enc_tile_t                              tile_q;  // SB format for coverage only
  // verilator lint_on UNUSEDSIGNAL
  width_t        [GroupTiles-1:0][CH_MAX-1:0] tile_width_q;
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
      tile_valid_q <= 1'b0;
    end else begin
      tile_valid_q <= tile_valid_i;
    end
  end

  // low bits of the 10-bit planes, for the solid compare
  // Icarus Verilog 13 takes no variable index into a struct member, so the bytes are copied out.
  logic [RecordW-1:0] tile_raw;
  logic [   LowW-1:0] low_first_d;  // low bits of pixel 0
  logic               low_flat_d;  // every pixel has the low bits of pixel 0
  logic [   LowW-1:0] tile_low_first_q;
  logic               tile_low_flat_q;

  assign tile_raw = tile_i.raw;

  always_comb begin
    low_first_d = '0;
    low_flat_d  = 1'b1;
    if (tile_i.code == CODE_Y10) begin
      low_first_d = LowW'(tile_raw[5:0]);
      for (int pixel = 1; pixel < TILE_PIX; pixel++) begin
        low_flat_d &= (tile_raw[16*pixel+:6] == tile_raw[5:0]);
      end
    end
    if (tile_i.code == CODE_UV10) begin
      low_first_d = {tile_raw[21:16], tile_raw[5:0]};
      for (int pixel = 1; pixel < TILE_PIX; pixel++) begin
        low_flat_d &= ({tile_raw[32*pixel+16+:6], tile_raw[32*pixel+:6]} == low_first_d);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_valid_i) begin
      tile_q           <= tile_i;
      tile_width_q     <= width_d;
      tile_low_first_q <= low_first_d;
      tile_low_flat_q  <= low_flat_d;
    end
  end

  // WIDTH SELECTION, STAGE 2
  skf_code_e                              tile_code;
  logic                                   tile_pair;
  logic                                   tile_first;
  width_t    [    CH_MAX-1:0]             width0;
  width_t                                 width1;
  logic      [    TotalW-1:0]             total0;
  logic      [    CH_MAX-1:0][ StepW-1:0] steps0;
  logic      [     BitsW-1:0]             bits0;
  logic      [     BitsW-1:0]             bits1;
  logic      [     BitsW-1:0]             coded_len0;
  logic      [     BitsW-1:0]             coded_len1;
  logic      [     BitsW-1:0]             tile_bytes;
  logic                                   raw0;
  logic                                   raw1;
  logic      [ GroupLenW-1:0]             len0;
  logic      [ GroupLenW-1:0]             len1;
  logic      [    CH_MAX-1:0][FieldW-1:0] field0;
  logic      [PairFieldW-1:0]             field1;
  logic      [     HeadW-1:0]             head0;
  logic      [ PairHeadW-1:0]             head1;
  bases_t                                 bases0;
  bases_t                                 bases1;

  assign tile_code  = tile_q.code;
  assign tile_pair  = tile_q.pair;
  assign tile_first = (tile_q.tile == '0);
  assign width0     = tile_width_q[0];
  assign width1     = tile_width_q[1][0];

  // bit count and raw escape
  always_comb begin
    total0 = '0;
    for (int channel = 0; channel < CH_MAX; channel++) begin
      steps0[channel] = StepW'(total0);
      total0 += TotalW'(width0[channel]);
    end
    bits0 = head_bits(tile_code) + ((BitsW'(total0) << 4) - BitsW'(total0));
    bits1 = BitsW'(PairHeadW) + ((BitsW'(width1) << 4) - BitsW'(width1));
    coded_len0 = (bits0 + BitsW'(7)) >> 3;
    coded_len1 = (bits1 + BitsW'(7)) >> 3;
    tile_bytes = BitsW'(code_tile_bytes(tile_code));
    raw0 = (coded_len0 >= tile_bytes) || tile_q.low_bits;
    raw1 = (coded_len1 >= BitsW'(PairRecordW / 8));
    len0 = raw0 ? GroupLenW'(tile_bytes) : GroupLenW'(coded_len0);
    len1 = '0;
    if (tile_pair) len1 = raw1 ? GroupLenW'(PairRecordW / 8) : GroupLenW'(coded_len1);
  end

  // residual placement, stage 1
  // Y10 and UV10 fields are moved up by their extra head bits over R8 and RG8 (2 and 4). The
  // packer then places them at the R8 and RG8 offsets, and its record mux keeps five inputs.
  for (genvar channel = 0; channel < CH_MAX; channel++) begin : g_field
    logic [FieldW-1:0] field;

    assign field = residual_field(tile_q.sample[0][channel][TILE_PIX-1:1], width0[channel]);
    if (channel < 2) begin : g_field_shift
      assign field0[channel] = (tile_code == CODE_Y10) ? field << 2 :
          ((tile_code == CODE_UV10) ? field << 4 : field);
    end else begin : g_field_plain
      assign field0[channel] = field;
    end
    assign bases0[channel] = tile_q.sample[0][channel][0];
    if (channel == 0) begin : g_pair_base
      assign bases1[channel] = tile_q.sample[1][0][0];
    end else begin : g_no_pair_base
      assign bases1[channel] = '0;
    end
  end

  assign field1 = PairFieldW'(residual_field(tile_q.sample[1][0][TILE_PIX-1:1], width1));

  // width codes and bases
  always_comb begin
    head1 = {bases1[0][PairBits-1:0], width1[3:0]};
    unique case (tile_code)
      CODE_R8:  head0 = HeadW'({bases0[0][7:0], width0[0][3:0]});
      CODE_RG8: head0 = HeadW'({bases0[1][7:0], bases0[0][7:0], width0[1][3:0], width0[0][3:0]});
      CODE_Y10: head0 = HeadW'({bases0[0][9:0], width0[0][3:0]});
      CODE_UV10: begin
        head0 = HeadW'({bases0[1][9:0], bases0[0][9:0], width0[1][3:0], width0[0][3:0]});
      end
      CODE_RGB565: begin
        head0 = HeadW'({
          bases0[2][6:0],
          bases0[1][6:0],
          bases0[0][5:0],
          width0[2][3:0],
          width0[1][3:0],
          width0[0][3:0]
        });
      end
      CODE_RGBA8: begin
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
      CODE_RGB10A2: begin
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
  // pixels. The transforms are bijections, so equal coded bases mean equal client bytes. Y10 and
  // UV10 code bits 15:6 only, and their bits 5:0 are compared beside the bases.
  logic                              flat0;
  logic                              flat1;
  bases_t                            reference;
  bases_t                            reference_q;
  logic   [     LowW-1:0]            reference_low;
  logic   [     LowW-1:0]            reference_low_q;
  logic                              solid_d;
  logic                              solid_q;
  logic   [ COLOUR_W-1:0]            colour;
  logic   [ COLOUR_W-1:0]            colour_q;
  logic   [NUM_TILES-1:0][LEN_W-1:0] lens;
  logic   [NUM_TILES-1:0][LEN_W-1:0] lens_q;

  always_comb begin
    flat0 = (width0 == '0);
    flat1 = (width1 == '0);
    reference = tile_first ? bases0 : reference_q;
    reference_low = tile_first ? tile_low_first_q : reference_low_q;
    solid_d = (tile_first || solid_q) && flat0 && (bases0 == reference) && tile_low_flat_q &&
              (tile_low_first_q == reference_low) &&
              (!tile_pair || (flat1 && bases1 == reference));
    colour = colour_q;
    if (tile_first) begin
      colour = tile_q.raw[COLOUR_W-1:0];
      unique case (code_pix_shift(
          tile_code
      ))
        2'd0: colour[COLOUR_W-1:8] = '0;
        2'd1: colour[COLOUR_W-1:16] = '0;
        2'd2: colour[COLOUR_W-1:32] = '0;
        default: ;
      endcase
    end
    lens = lens_q;
    lens[tile_q.tile] = len0;
    if (tile_pair) lens[tile_q.tile+1'b1] = len1;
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
    end else if (tile_valid_q) begin
      solid_q <= solid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_valid_q) begin
      reference_q     <= reference;
      reference_low_q <= reference_low;
      colour_q        <= colour;
      lens_q          <= lens;
      if (tile_q.sb_last) begin
        summary_q.solid  <= solid_d;
        summary_q.len    <= solid_d ? '0 : lens;
        summary_q.colour <= solid_d ? colour : '0;
      end
    end
  end

  // group registers
  logic                                   group_valid_q;
  logic      [  AB_IDX_W-1:0]             group_ab_q;
  skf_code_e                              group_code_q;
  logic                                   group_pair_q;
  logic                                   group_last_q;
  logic      [    CH_MAX-1:0][ StepW-1:0] group_steps_q;
  logic                                   group_raw0_q;
  logic                                   group_raw1_q;
  logic      [ GroupLenW-1:0]             group_len0_q;
  logic      [ GroupLenW-1:0]             group_len1_q;
  logic      [    CH_MAX-1:0][FieldW-1:0] group_field0_q;
  logic      [PairFieldW-1:0]             group_field1_q;
  logic      [     HeadW-1:0]             group_head0_q;
  logic      [ PairHeadW-1:0]             group_head1_q;
  logic      [   RecordW-1:0]             group_raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else begin
      group_valid_q <= tile_valid_q;
      if (tile_valid_q) group_last_q <= tile_q.sb_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_valid_q) begin
      group_ab_q     <= tile_q.ab;
      group_code_q   <= tile_code;
      group_pair_q   <= tile_pair;
      group_steps_q  <= steps0;
      group_raw0_q   <= raw0;
      group_raw1_q   <= raw1;
      group_len0_q   <= len0;
      group_len1_q   <= len1;
      group_field0_q <= field0;
      group_field1_q <= field1;
      group_head0_q  <= head0;
      group_head1_q  <= head1;
      group_raw_q    <= tile_q.raw;
    end
  end

  assign group_valid_o  = group_valid_q;
  assign group_o.ab     = group_ab_q;
  assign group_o.code   = group_code_q;
  assign group_o.pair   = group_pair_q;
  assign group_o.last   = group_last_q;
  assign group_o.steps  = group_steps_q;
  assign group_o.raw0   = group_raw0_q;
  assign group_o.raw1   = group_raw1_q;
  assign group_o.len0   = group_len0_q;
  assign group_o.len1   = group_len1_q;
  assign group_o.field0 = group_field0_q;
  assign group_o.field1 = group_field1_q;
  assign group_o.head0  = group_head0_q;
  assign group_o.head1  = group_head1_q;
  assign group_o.raw    = group_raw_q;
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

  assign idle_o = !in_sb_q && !tile_valid_q && !group_valid_q;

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
                   tile_i.pair == (tile_i.code == CODE_R8));
  a_tile_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tile_valid_i |-> tile_i.sb_last ==
                   (tile_i.tile == (tile_i.pair ? 4'd14 : 4'd15)));
  a_tile_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tile_valid_i |-> !$isunknown(tile_i));
  a_length_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tile_valid_q |-> len0 >= GroupLenW'(2) &&
                   BitsW'(len0) <= tile_bytes && len1 <= GroupLenW'(PairRecordW / 8));
`endif

endmodule

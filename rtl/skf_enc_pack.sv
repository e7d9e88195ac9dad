// Encoder back: width selection, raw and solid escapes, bit and byte packing into body beats.
module skf_enc_pack #(
    // verilator lint_off UNUSEDPARAM
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT  // no size here depends on it
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  skf_pkg::skf_enc_tile_t   tile_i,
    input  logic                     tile_valid_i,
    output skf_pkg::skf_ab_write_t   ab_write_o,
    output logic                     ab_write_valid_o,
    output skf_pkg::skf_enc_result_t result_o,
    output logic                     result_valid_o,
    output logic                     idle_o
);

  import skf_pkg::*;

  localparam int unsigned GroupTiles = 2;
  localparam int unsigned ResCount = TILE_PIX - 1;
  localparam int unsigned WidthW = WCODE_W;
  localparam int unsigned FieldW = ResCount * SAMPLE_W;  // residuals of one channel
  localparam int unsigned PairBits = 8;  // R8 channel width
  localparam int unsigned PairFieldW = ResCount * PairBits;
  localparam int unsigned PairRecW = TILE_BYTES_MAX;  // R8 tile of 16 bytes, in bits
  localparam int unsigned PairHeadW = 4 + PairBits;
  localparam int unsigned RecW = TILE_BYTES_MAX * 8;
  localparam int unsigned HeadW = 86;  // width codes and bases of RGBA16F
  localparam int unsigned StepW = 6;  // widths of the channels ahead, up to 50
  localparam int unsigned TotalW = 7;  // widths of a tile, up to 66
  localparam int unsigned BitsW = 11;  // coded bits, up to 1076
  localparam int unsigned GroupLenW = 8;  // group bytes, up to 128
  localparam int unsigned EndW = SB_OFS_W + 1;
  localparam int unsigned ChunkCount = 5;  // beats one group can touch
  localparam int unsigned AlignW = RecW + DATA_W;
  localparam int unsigned ByteW = BEAT_SHIFT;
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingW = 3;
  localparam int unsigned RingCountW = 4;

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

  // shift by 15 times the widths ahead, one stage per bit of the step count
  function automatic logic [RecW-1:0] place_field(logic [FieldW-1:0] field,
                                                  logic [StepW-1:0] steps);
    logic [RecW-1:0] placed;
    placed = RecW'(field);
    for (int stage = 0; stage < StepW; stage++) begin
      if (steps[stage]) placed = placed << (ResCount << stage);
    end
    return placed;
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

  // RESIDUAL PLACEMENT, STAGE 2
  logic [     RecW-1:0] residuals0;
  logic [     RecW-1:0] coded0;
  logic [     RecW-1:0] record0;
  logic [ PairRecW-1:0] coded1;
  logic [ PairRecW-1:0] record1;
  logic [     RecW-1:0] group_record;
  logic [GroupLenW-1:0] group_len;
  logic [ SB_OFS_W-1:0] offset_q;
  logic [     EndW-1:0] group_end;

  always_comb begin
    residuals0 = '0;
    for (int channel = 0; channel < CH_MAX; channel++) begin
      residuals0 |= place_field(s2_field0_q[channel], s2_steps_q[channel]);
    end
    unique case (s2_format_q)
      FMT_R8:                 coded0 = RecW'(s2_head0_q) | (residuals0 << 12);
      FMT_RG8:                coded0 = RecW'(s2_head0_q) | (residuals0 << 24);
      FMT_RGB565:             coded0 = RecW'(s2_head0_q) | (residuals0 << 32);
      FMT_RGBA8, FMT_RGB10A2: coded0 = RecW'(s2_head0_q) | (residuals0 << 50);
      default:                coded0 = RecW'(s2_head0_q) | (residuals0 << 86);
    endcase
    if (!s2_raw0_q) record0 = coded0;
    else if (s2_pair_q) record0 = RecW'(s2_raw_q[PairRecW-1:0]);
    else record0 = s2_raw_q;

    coded1 = PairRecW'(s2_head1_q) | (PairRecW'(s2_field1_q) << PairHeadW);
    record1 = s2_raw1_q ? s2_raw_q[2*PairRecW-1:PairRecW] : coded1;

    // an R8 pair is one group, tile 1 right behind tile 0
    group_record = record0;
    if (s2_pair_q) group_record |= RecW'((2 * PairRecW)'(record1) << {s2_len0_q[4:0], 3'b0});
    group_len = s2_len0_q + s2_len1_q;
    group_end = EndW'(offset_q) + EndW'(group_len);
  end

  // tile offset prefix
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (s2_valid_q) begin
      offset_q <= s2_last_q ? '0 : group_end[SB_OFS_W-1:0];
    end
  end

  // result of the SB, held until its last body beat leaves
  skf_enc_result_t       summary_result;
  logic                  result_push;
  logic                  result_push_ready;
  skf_enc_result_t       result_head;
  logic                  result_head_valid;
  logic            [1:0] result_count;
  logic                  result_pop;

  assign result_push = s2_valid_q && s2_last_q;
  assign summary_result.ab = s2_ab_q;
  assign summary_result.solid = summary_q.solid;
  assign summary_result.len = summary_q.len;
  assign summary_result.colour = summary_q.colour;
  assign summary_result.body_beats  =
      summary_q.solid ? '0 : BEATS_W'((group_end + EndW'(BEAT_BYTES - 1)) >> BEAT_SHIFT);

  skf_fifo #(
      .data_t(skf_enc_result_t),
      .Depth (2)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (summary_result),
      .in_valid_i (result_push),
      .in_ready_o (result_push_ready),
      .out_data_o (result_head),
      .out_valid_o(result_head_valid),
      .out_ready_i(result_pop),
      .count_o    (result_count)
  );

  // stage 3 registers
  logic                 s3_valid_q;
  logic                 s3_last_q;
  logic [ AB_IDX_W-1:0] s3_ab_q;
  logic [     RecW-1:0] s3_record_q;
  logic [GroupLenW-1:0] s3_len_q;
  logic [ SB_OFS_W-1:0] s3_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) s3_last_q <= s2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_ab_q     <= s2_ab_q;
      s3_record_q <= group_record;
      s3_len_q    <= group_len;
      s3_offset_q <= offset_q;
    end
  end

  // BYTE ALIGNMENT INTO BODY BEATS
  // Pending body beats wait in a ring. A group lands at the slot after the last pending beat, its
  // first beat merged with the partial beat that the previous group left there. A beat is written
  // once it is complete, or at the end of the SB with its tail zero. A wide SB ending in a raw tile
  // can leave five beats pending while the groups of a narrow SB keep landing, and eight slots
  // cover that backlog.
  logic [    AlignW-1:0]               aligned;
  logic [ChunkCount-1:0][  DATA_W-1:0] chunk;
  logic [     ByteW-1:0]               shift_bytes;
  logic [   GroupLenW:0]               reach;
  logic [       RingW:0]               full_beats;
  logic                                partial;
  logic [       RingW:0]               span;
  logic [       RingW:0]               closed;
  logic [    BEAT_W-1:0]               first_beat;

  logic [ RingDepth-1:0][  DATA_W-1:0] ring_q;
  logic [ RingDepth-1:0][  BEAT_W-1:0] ring_beat_q;
  logic [ RingDepth-1:0][AB_IDX_W-1:0] ring_ab_q;
  logic [ RingDepth-1:0]               ring_last_q;
  logic [     RingW-1:0]               head_q;
  logic [RingCountW-1:0]               count_q;
  logic [     RingW-1:0]               tail;
  logic                                emit;

  assign shift_bytes = s3_offset_q[ByteW-1:0];
  assign first_beat  = s3_offset_q[SB_OFS_W-1:ByteW];
  assign aligned     = AlignW'(s3_record_q) << {shift_bytes, 3'b0};
  assign reach       = (GroupLenW + 1)'(shift_bytes) + (GroupLenW + 1)'(s3_len_q);
  assign full_beats  = (RingW + 1)'(reach >> ByteW);
  assign partial     = (reach[ByteW-1:0] != '0);
  assign span        = full_beats + (RingW + 1)'(partial);
  assign closed      = full_beats + (RingW + 1)'(s3_last_q && partial);
  assign emit        = (count_q != '0);
  assign tail        = head_q + RingW'(count_q);

  for (genvar index = 0; index < ChunkCount; index++) begin : g_chunk
    assign chunk[index] = aligned[DATA_W*index+:DATA_W];
  end

  // slot writes of the landing group
  logic [RingDepth-1:0]             slot_write;
  logic [RingDepth-1:0]             slot_last;
  logic [RingDepth-1:0][BEAT_W-1:0] slot_beat;
  logic [RingDepth-1:0][DATA_W-1:0] slot_data;

  always_comb begin
    for (int slot = 0; slot < RingDepth; slot++) begin
      logic [RingW-1:0] distance;
      distance         = RingW'(slot) - tail;
      slot_write[slot] = s3_valid_q && ((RingW + 1)'(distance) < span);
      slot_last[slot]  = s3_last_q && ((RingW + 1)'(distance) + 1'b1 == closed);
      slot_beat[slot]  = first_beat + BEAT_W'(distance);
      slot_data[slot]  = (int'(distance) < ChunkCount) ? chunk[distance] : '0;
      if ((distance == '0) && (shift_bytes != '0)) slot_data[slot] |= ring_q[slot];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < RingDepth; slot++) begin
      if (slot_write[slot]) begin
        ring_q[slot]      <= slot_data[slot];
        ring_beat_q[slot] <= slot_beat[slot];
        ring_ab_q[slot]   <= s3_ab_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_last_q <= '0;
      head_q      <= '0;
      count_q     <= '0;
    end else begin
      for (int slot = 0; slot < RingDepth; slot++) begin
        if (slot_write[slot]) ring_last_q[slot] <= slot_last[slot];
      end
      head_q  <= head_q + RingW'(emit);
      count_q <= count_q - RingCountW'(emit) + (s3_valid_q ? RingCountW'(closed) : '0);
    end
  end

  assign ab_write_valid_o = emit;
  assign ab_write_o.ab    = ring_ab_q[head_q];
  assign ab_write_o.beat  = ring_beat_q[head_q];
  assign ab_write_o.strb  = '1;
  assign ab_write_o.data  = ring_q[head_q];

  // RESULT
  skf_enc_result_t result_q;
  logic            result_valid_q;

  assign result_pop = emit && ring_last_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_pop) result_q <= result_head;
  end

  assign result_o       = result_q;
  assign result_valid_o = result_valid_q;

  // IDLE
  logic in_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sb_q <= 1'b0;
    end else if (tile_valid_i) begin
      in_sb_q <= !tile_i.sb_last;
    end
  end

  assign idle_o = !in_sb_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && (count_q == '0) &&
                  (result_count == '0) && !result_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [         3:0] next_tile_q;
  logic [AB_IDX_W-1:0] last_write_ab_q;

  always_ff @(posedge clk_i) begin
    if (result_pop) last_write_ab_q <= ab_write_o.ab;
  end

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
  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_valid_q |-> RingCountW'(count_q) - RingCountW'(emit) + RingCountW'(span)
                                  <= RingCountW'(RingDepth));
  a_ring_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= RingCountW'(RingDepth));
  a_group_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_valid_q |-> span <= (RingW + 1)'(ChunkCount));
  a_length_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q |-> len0 >= GroupLenW'(2) &&
                   BitsW'(len0) <= tile_bytes && len1 <= GroupLenW'(PairRecW / 8));
  a_result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_push |-> result_push_ready);
  a_result_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_pop |-> result_head_valid);
  a_result_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_pop |=> result_valid_o && result_o.ab == last_write_ab_q);
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ab_write_valid_o |-> !$isunknown(
      ab_write_o
  ));
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !$isunknown(result_o));
`endif

endmodule

// Encoder back: width selection, raw and solid escapes, bit and byte packing into body beats.
module skf_enc_pack #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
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

  localparam int unsigned ResidualCount = TILE_PIX - 1;
  localparam int unsigned FieldW = ENC_FIELD_W;
  localparam int unsigned PairRecordW = TILE_BYTES_MAX;  // R8 tile of 16 bytes, in bits
  localparam int unsigned PairHeadW = ENC_PAIR_HEAD_W;
  localparam int unsigned RecordW = TILE_BYTES_MAX * 8;
  localparam int unsigned StepW = ENC_STEP_W;
  localparam int unsigned GroupLenW = ENC_GROUP_LEN_W;
  localparam int unsigned EndW = SB_OFS_W + 1;
  localparam int unsigned ChunkCount = 5;  // beats one group can touch
  localparam int unsigned AlignW = RecordW + DATA_W;
  localparam int unsigned ByteW = BEAT_SHIFT;
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingW = 3;
  localparam int unsigned RingCountW = 4;

  // shift by 15 times the widths ahead, one stage per bit of the step count
  function automatic logic [RecordW-1:0] place_field(logic [FieldW-1:0] field,
                                                     logic [StepW-1:0] steps);
    logic [RecordW-1:0] placed;
    placed = RecordW'(field);
    for (int stage = 0; stage < StepW; stage++) begin
      if (steps[stage]) placed = placed << (ResidualCount << stage);
    end
    return placed;
  endfunction

  // WIDTH SELECTION
  skf_enc_group_t group;
  logic           group_valid;
  logic           width_idle;

  skf_enc_pack_width #(
      .Cfg(Cfg)
  ) u_width (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_i       (tile_i),
      .tile_valid_i (tile_valid_i),
      .group_o      (group),
      .group_valid_o(group_valid),
      .idle_o       (width_idle)
  );

  // RESIDUAL PLACEMENT, STAGE 2
  logic [    RecordW-1:0]             residuals0;
  logic [    RecordW-1:0]             coded0;
  logic [    RecordW-1:0]             record0;
  logic [PairRecordW-1:0]             coded1;
  logic [PairRecordW-1:0]             record1;
  logic [    RecordW-1:0]             group_record;
  logic [  GroupLenW-1:0]             group_len;
  logic [   SB_OFS_W-1:0]             offset_q;
  logic [       EndW-1:0]             group_end;

  // Icarus Verilog 13 takes no variable index into a struct member, so the two arrays are
  // copied out of the group first.
  logic [     CH_MAX-1:0][FieldW-1:0] group_fields;
  logic [     CH_MAX-1:0][ StepW-1:0] group_steps;

  assign group_fields = group.field0;
  assign group_steps  = group.steps;

  always_comb begin
    residuals0 = '0;
    for (int channel = 0; channel < CH_MAX; channel++) begin
      residuals0 |= place_field(group_fields[channel], group_steps[channel]);
    end
    // Y10 and UV10 residuals arrive moved up by their extra head bits
    unique case (group.code)
      CODE_R8, CODE_Y10:        coded0 = RecordW'(group.head0) | (residuals0 << 12);
      CODE_RG8, CODE_UV10:      coded0 = RecordW'(group.head0) | (residuals0 << 24);
      CODE_RGB565:              coded0 = RecordW'(group.head0) | (residuals0 << 32);
      CODE_RGBA8, CODE_RGB10A2: coded0 = RecordW'(group.head0) | (residuals0 << 50);
      default:                  coded0 = RecordW'(group.head0) | (residuals0 << 86);
    endcase
    if (!group.raw0) record0 = coded0;
    else if (group.pair) record0 = RecordW'(group.raw[PairRecordW-1:0]);
    else record0 = group.raw;

    coded1 = PairRecordW'(group.head1) | (PairRecordW'(group.field1) << PairHeadW);
    record1 = group.raw1 ? group.raw[2*PairRecordW-1:PairRecordW] : coded1;

    // an R8 pair is one group, tile 1 right behind tile 0
    group_record = record0;
    if (group.pair)
      group_record |= RecordW'((2 * PairRecordW)'(record1) << {group.len0[4:0], 3'b0});
    group_len = group.len0 + group.len1;
    group_end = EndW'(offset_q) + EndW'(group_len);
  end

  // tile offset prefix
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
    end else if (group_valid) begin
      offset_q <= group.last ? '0 : group_end[SB_OFS_W-1:0];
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

  assign result_push = group_valid && group.last;
  assign summary_result.ab = group.ab;
  assign summary_result.solid = group.solid;
  assign summary_result.len = group.len;
  assign summary_result.colour = group.colour;
  assign summary_result.body_beats  =
      group.solid ? '0 : BEATS_W'((group_end + EndW'(BEAT_BYTES - 1)) >> BEAT_SHIFT);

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

  // RECORD REGISTER
  logic                 record_valid_q;
  logic                 record_last_q;
  logic [ AB_IDX_W-1:0] record_ab_q;
  logic [  RecordW-1:0] record_q;
  logic [GroupLenW-1:0] record_len_q;
  logic [ SB_OFS_W-1:0] record_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_last_q  <= 1'b0;
    end else begin
      record_valid_q <= group_valid;
      if (group_valid) record_last_q <= group.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid) begin
      record_ab_q     <= group.ab;
      record_q        <= group_record;
      record_len_q    <= group_len;
      record_offset_q <= offset_q;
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

  assign shift_bytes = record_offset_q[ByteW-1:0];
  assign first_beat  = record_offset_q[SB_OFS_W-1:ByteW];
  assign aligned     = AlignW'(record_q) << {shift_bytes, 3'b0};
  assign reach       = (GroupLenW + 1)'(shift_bytes) + (GroupLenW + 1)'(record_len_q);
  assign full_beats  = (RingW + 1)'(reach >> ByteW);
  assign partial     = (reach[ByteW-1:0] != '0);
  assign span        = full_beats + (RingW + 1)'(partial);
  assign closed      = full_beats + (RingW + 1)'(record_last_q && partial);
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
      slot_write[slot] = record_valid_q && ((RingW + 1)'(distance) < span);
      slot_last[slot]  = record_last_q && ((RingW + 1)'(distance) + 1'b1 == closed);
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
        ring_ab_q[slot]   <= record_ab_q;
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
      count_q <= count_q - RingCountW'(emit) + (record_valid_q ? RingCountW'(closed) : '0);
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

  assign result_o = result_q;
  assign result_valid_o = result_valid_q;

  // IDLE
  assign idle_o = width_idle && !record_valid_q && (count_q == '0) && (result_count == '0) &&
                  !result_valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [AB_IDX_W-1:0] last_write_ab_q;

  always_ff @(posedge clk_i) begin
    if (result_pop) last_write_ab_q <= ab_write_o.ab;
  end

  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid_q |-> RingCountW'(count_q) - RingCountW'(emit) + RingCountW'(span)
                                  <= RingCountW'(RingDepth));
  a_ring_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= RingCountW'(RingDepth));
  a_group_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   record_valid_q |-> span <= (RingW + 1)'(ChunkCount));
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

module fv_xform_predict #(
    parameter logic [2:0] FormatCode = 3'(skf_pkg::FMT_R8)  // R8 or RGB10A2
) (
`ifdef FORMAL
    input logic                       clk_i,
    input logic                       beat_valid_i,
    input logic [skf_pkg::DATA_W-1:0] beat_data_i
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  logic beat_valid_i = 1'b0;
  logic [skf_pkg::DATA_W-1:0] beat_data_i = '0;
  always #5 clk_i = !clk_i;
`endif

  import skf_pkg::*;

  localparam skf_fmt_e Format = skf_fmt_e'(FormatCode);
  localparam int unsigned Lanes = 4;
  localparam int unsigned Latency = 7;  // four encoder stages, three decoder stages
  localparam bit TwoBeats = (Format == FMT_RGB10A2);
  localparam int unsigned Bits = TwoBeats ? 2 : 8;  // RGB10A2 alpha or R8
  localparam logic [BEATS_W-1:0] SbBeats = code_sb_beats(skf_code_e'(FormatCode));

  typedef logic [Lanes-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] grid_t;

  // RESET
`ifdef FORMAL
  localparam int unsigned ResetCycles = 1;
`else
  localparam int unsigned ResetCycles = 4;
`endif

  logic [2:0] reset_count_q = '0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 3'(ResetCycles)) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_ni = (reset_count_q == 3'(ResetCycles));

  // BEAT STREAM
  skf_enc_beat_t beat;
  logic beat_ready;
  logic beat_valid;
  logic beat_take;
  logic [BEAT_W-1:0] beat_index_q;
  logic stall_q;
  logic [DATA_W-1:0] stall_data_q;
  logic [DATA_W-1:0] beat_data;

  // A refused beat is offered again unchanged. The second beat of an RGB10A2 tile follows the
  // first at once, so that the encoder's partial tile never waits and the induction stays short.
  assign beat_valid = beat_valid_i || stall_q || (TwoBeats && beat_index_q[0]);
  assign beat_data  = stall_q ? stall_data_q : beat_data_i;
  assign beat_take  = beat_valid && beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_q <= 1'b0;
    else stall_q <= beat_valid && !beat_ready;
  end

  always_ff @(posedge clk_i) begin
    stall_data_q <= beat_data;
  end

  always_comb begin
    beat = '0;
    beat.sb_fmt = '{plane: 1'b0, format: Format};
    beat.beat = beat_index_q;
    beat.first = (beat_index_q == '0);
    beat.last = (BEATS_W'(beat_index_q) == SbBeats - 1'b1);
    beat.data = beat_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
    end else if (beat_take) begin
      beat_index_q <= beat.last ? '0 : beat_index_q + 1'b1;
    end
  end

  // ENCODER
  skf_enc_tile_t tile;
  logic tile_valid;
  logic encoder_idle;

  skf_enc_xform u_encoder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_i      (beat),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .tile_o      (tile),
      .tile_valid_o(tile_valid),
      .idle_o      (encoder_idle)
  );

  // INVERSE ZIGZAG
  // Same expression as skf_dec_unpack, which takes its residuals from the packed body.
  localparam logic [SAMPLE_W-1:0] Mask = SAMPLE_W'((1 << Bits) - 1);

  function automatic logic [TILE_PIX-1:0][SAMPLE_W-1:0] unzigzag(
      logic [TILE_PIX-1:0][SAMPLE_W-1:0] coded);
    logic [TILE_PIX-1:0][SAMPLE_W-1:0] residual;
    residual[0] = coded[0];
    for (int pixel = 1; pixel < TILE_PIX; pixel++) begin
      residual[pixel] = ({1'b0, coded[pixel][SAMPLE_W-1:1]} ^ {SAMPLE_W{coded[pixel][0]}}) & Mask;
    end
    return residual;
  endfunction

  grid_t residual;

  always_comb begin
    residual = '0;
    if (TwoBeats) begin
      residual[3] = unzigzag(tile.sample[0][3]);
    end else begin
      residual[0] = unzigzag(tile.sample[0][0]);
      residual[1] = unzigzag(tile.sample[1][0]);
    end
  end

  // DECODER
  logic decoder_valid;
  skf_code_e decoder_code;
  logic [Lanes-1:0] decoder_raw;
  logic decoder_tag;
  grid_t decoder_value;
  logic decoder_busy;

  skf_dec_predict u_decoder (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (tile_valid),
      .code_i  (sb_code(tile.sb_fmt)),
      .raw_i   ('0),
      .tag_i   (1'b0),
      .sample_i(residual),
      .valid_o (decoder_valid),
      .code_o  (decoder_code),
      .raw_o   (decoder_raw),
      .tag_o   (decoder_tag),
      .value_o (decoder_value),
      .busy_o  (decoder_busy)
  );

  // EXPECTED TILES
  // The tile values are cut from the client beats and delayed by the pipeline latency.
  logic [DATA_W-1:0] previous_data_q;
  grid_t expected;
  logic tile_end;
  logic [Latency-1:0] expect_valid_q;
  grid_t expect_q[Latency];

  always_comb begin
    expected = '0;
    for (int pixel = 0; pixel < TILE_PIX; pixel++) begin
      if (TwoBeats) begin
        expected[3][pixel] = SAMPLE_W'(pixel < 8 ? previous_data_q[32*pixel+30+:2] :
                                                   beat_data[32*(pixel-8)+30+:2]);
      end else begin
        expected[0][pixel] = SAMPLE_W'(beat_data[8*pixel+:8]);
        expected[1][pixel] = SAMPLE_W'(beat_data[8*(TILE_PIX+pixel)+:8]);
      end
    end
  end

  assign tile_end = beat_take && (!TwoBeats || beat_index_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) expect_valid_q <= '0;
    else expect_valid_q <= {expect_valid_q[Latency-2:0], tile_end};
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) previous_data_q <= beat_data;
    expect_q[0] <= expected;
    for (int stage = 1; stage < Latency; stage++) expect_q[stage] <= expect_q[stage-1];
  end

  // PROOF PROPERTIES
  logic [Lanes-1:0] lane_match;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam bit Used = TwoBeats ? (lane == 3) : (lane < 2);
    assign lane_match[lane] = !Used || decoder_value[lane] == expect_q[Latency-1][lane];
  end

  f_tile_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decoder_valid == expect_valid_q[Latency-1]);
  f_round_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !decoder_valid || lane_match == '1);

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_tile_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tile_end |-> ##Latency decoder_valid);
  a_round_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decoder_valid |-> lane_match == '1);
`endif

`ifndef FORMAL
  // RANDOM BEATS
  localparam int unsigned RunBeats = 5000;

  initial begin
    for (int count = 0; count < RunBeats; count++) begin
      @(negedge clk_i);
      beat_valid_i = ($urandom % 4) != 0;
      for (int word = 0; word < DATA_W / 32; word++) beat_data_i[32*word+:32] = $urandom;
    end
    @(negedge clk_i);
    beat_valid_i = 1'b0;
    repeat (Latency + 2) @(negedge clk_i);
    $display("PASS fv_xform_predict format %0d, %0d beats", Format, RunBeats);
    $finish;
  end
`endif

endmodule

// Decoder inverse prediction along the anti-diagonals of four channel lanes.
module skf_dec_predict #(
    parameter  int unsigned TagW  = 1,
    localparam int unsigned Lanes = 4
) (
    input  logic                                                                         clk_i,
    input  logic                                                                         rst_ni,
    input  logic                                                                         valid_i,
    input  skf_pkg::skf_code_e                                                           code_i,
    input  logic               [Lanes-1:0]                                               raw_i,
    input  logic               [ TagW-1:0]                                               tag_i,
    input  logic               [Lanes-1:0][skf_pkg::TILE_PIX-1:0][skf_pkg::SAMPLE_W-1:0] sample_i,
    output logic                                                                         valid_o,
    output skf_pkg::skf_code_e                                                           code_o,
    output logic               [Lanes-1:0]                                               raw_o,
    output logic               [ TagW-1:0]                                               tag_o,
    output logic               [Lanes-1:0][skf_pkg::TILE_PIX-1:0][skf_pkg::SAMPLE_W-1:0] value_o,
    output logic                                                                         busy_o
);

  import skf_pkg::*;

  localparam int unsigned Stages = 3;
  localparam int unsigned SumW = SAMPLE_W + 1;

  typedef logic [Lanes-1:0][TILE_PIX-1:0][SAMPLE_W-1:0] grid_t;

  // Lane 1 of an R8 pair holds the second tile, which has the width of channel 0.
  function automatic int unsigned channel_bits(skf_code_e code, int unsigned lane);
    return int'(code_channel_bits(code, (code == CODE_R8) ? 0 : lane));
  endfunction

  // STAGES
  // Stage s rebuilds anti-diagonals 2s+1 and 2s+2. A pixel on those diagonals takes its left and
  // above neighbours from the same stage output, so the two adds chain inside the stage.
  logic [Stages-1:0] valid_q;
  skf_code_e code_q[Stages];
  logic [Lanes-1:0] raw_q[Stages];
  logic [TagW-1:0] tag_q[Stages];
  grid_t grid_q[Stages];
  grid_t stage_in[Stages];
  grid_t stage_out[Stages];
  skf_code_e stage_code[Stages];
  logic [Lanes-1:0] stage_raw[Stages];

  assign stage_in[0]   = sample_i;
  assign stage_code[0] = code_i;
  assign stage_raw[0]  = raw_i;

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    if (stage > 0) begin : g_chain
      assign stage_in[stage]   = grid_q[stage-1];
      assign stage_code[stage] = code_q[stage-1];
      assign stage_raw[stage]  = raw_q[stage-1];
    end
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      logic [SAMPLE_W-1:0] mask;
      assign mask = SAMPLE_W'((1 << channel_bits(stage_code[stage], lane)) - 1);
      for (genvar pixel = 0; pixel < TILE_PIX; pixel++) begin : g_pixel
        localparam int unsigned X = pixel % 4;
        localparam int unsigned Y = pixel / 4;
        logic [SAMPLE_W-1:0] residual;
        logic [SAMPLE_W-1:0] value;
        assign residual = stage_in[stage][lane][pixel];
        if (X + Y == 2 * stage + 1 || X + Y == 2 * stage + 2) begin : g_rebuild
          logic [SAMPLE_W-1:0] rebuilt;
          if (Y == 0) begin : g_row
            assign rebuilt = (g_pixel[pixel-1].value + residual) & mask;
          end else if (X == 0) begin : g_column
            assign rebuilt = (g_pixel[pixel-4].value + residual) & mask;
          end else begin : g_inner
            logic [SumW-1:0] sum;
            assign sum = SumW'(g_pixel[pixel-1].value) + SumW'(g_pixel[pixel-4].value) +
                {residual, 1'b0};
            assign rebuilt = SAMPLE_W'(sum >> 1) & mask;
          end
          assign value = stage_raw[stage][lane] ? residual : rebuilt;
        end else begin : g_keep
          assign value = residual;
        end
        assign stage_out[stage][lane][pixel] = value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], valid_i};
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      if ((stage == 0) ? valid_i : valid_q[stage-1]) begin
        code_q[stage] <= stage_code[stage];
        raw_q[stage]  <= stage_raw[stage];
        grid_q[stage] <= stage_out[stage];
      end
    end
    if (valid_i) tag_q[0] <= tag_i;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign code_o  = code_q[Stages-1];
  assign raw_o   = raw_q[Stages-1];
  assign tag_o   = tag_q[Stages-1];
  assign value_o = grid_q[Stages-1];
  assign busy_o  = |valid_q;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {code_i, raw_i, tag_i}
  ));
`endif

endmodule

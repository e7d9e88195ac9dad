module fv_tile_round_trip #(
    parameter int unsigned Width = 4,
    parameter int unsigned Channels = 1,  // planar channels of a video tile, 2 for UV10
    parameter int unsigned LowW = 2,  // word bits below the sample, 6 in Y10 and UV10
    localparam int unsigned WordW = Width + LowW
) (
`ifdef FORMAL
    input logic                                 clk_i,
    input logic [15:0][   Width-1:0]            tile_i,
    input logic [ 2:0][        15:0][Width-1:0] rgb_i,
    input logic [15:0][Channels-1:0][WordW-1:0] video_i
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  logic [15:0][Width-1:0] tile_i = '0;
  logic [2:0][15:0][Width-1:0] rgb_i = '0;
  logic [15:0][Channels-1:0][WordW-1:0] video_i = '0;
  always #5 clk_i = !clk_i;
`endif

  localparam int unsigned Pixels = 16;
  localparam int unsigned ChromaW = Width + 1;
  localparam int unsigned SignedW = Width + 3;

  typedef logic [Width-1:0] sample_t;
  typedef logic [Pixels-1:0][Width-1:0] tile_t;

  // ENCODER
  // Same expressions as the prediction and zigzag of skf_enc_xform with SAMPLE_W = Width.
  function automatic tile_t encode(tile_t value);
    tile_t coded;
    coded[0] = value[0];
    for (int pixel = 1; pixel < Pixels; pixel++) begin
      sample_t prediction;
      sample_t residual;
      logic sign;
      logic [Width:0] neighbour_sum;
      neighbour_sum = {1'b0, value[(pixel+Pixels-1)%Pixels]} +
          {1'b0, value[(pixel+Pixels-4)%Pixels]};
      if (pixel < 4) prediction = value[pixel-1];
      else if ((pixel & 3) == 0) prediction = value[pixel-4];
      else prediction = Width'(neighbour_sum >> 1);
      residual = value[pixel] - prediction;
      sign = residual[Width-1];
      coded[pixel] = {residual[Width-2:0], 1'b0} ^ {Width{sign}};
    end
    return coded;
  endfunction

  // DECODER
  // Same expressions as the inverse zigzag of skf_dec_unpack and the carry-save rebuild of
  // skf_dec_predict with SAMPLE_W = Width, taken in anti-diagonal order.
  function automatic tile_t decode(tile_t coded);
    tile_t value;
    tile_t residual;
    for (int pixel = 0; pixel < Pixels; pixel++) begin
      residual[pixel] = {1'b0, coded[pixel][Width-1:1]} ^ {Width{coded[pixel][0]}};
    end
    value[0] = coded[0];
    for (int diagonal = 1; diagonal <= 6; diagonal++) begin
      for (int pixel = 1; pixel < Pixels; pixel++) begin
        if (pixel % 4 + pixel / 4 == diagonal) begin
          logic [Width:0] sum;
          sum = {1'b0, value[(pixel+Pixels-1)%Pixels]} + {1'b0, value[(pixel+Pixels-4)%Pixels]} +
              {residual[pixel], 1'b0};
          if (pixel < 4) value[pixel] = value[pixel-1] + residual[pixel];
          else if ((pixel & 3) == 0) value[pixel] = value[pixel-4] + residual[pixel];
          else value[pixel] = Width'(sum >> 1);
        end
      end
    end
    return value;
  endfunction

  // YCOCG-R
  // Forward as in skf_enc_xform, inverse as in skf_dec_pack, with Co and Cg one bit wider.
  typedef struct packed {
    sample_t y;
    logic [ChromaW-1:0] co;
    logic [ChromaW-1:0] cg;
  } ycocg_t;

  function automatic ycocg_t forward(sample_t red, sample_t green, sample_t blue);
    ycocg_t out;
    logic [Width:0] red_blue_sum;
    logic [Width:0] green_t_sum;
    sample_t t_value;
    red_blue_sum = {1'b0, red} + {1'b0, blue};
    t_value = Width'(red_blue_sum >> 1);
    out.co = {1'b0, red} - {1'b0, blue};
    out.cg = {1'b0, green} - {1'b0, t_value};
    green_t_sum = {1'b0, green} + {1'b0, t_value};
    out.y = Width'(green_t_sum >> 1);
    return out;
  endfunction

  function automatic logic [2:0][Width-1:0] inverse(ycocg_t coded);
    logic signed [SignedW-1:0] luma;
    logic signed [SignedW-1:0] co;
    logic signed [SignedW-1:0] cg;
    logic signed [SignedW-1:0] temp;
    logic signed [SignedW-1:0] co_rest;
    logic [2:0][Width-1:0] rgb;
    luma = SignedW'(coded.y);
    co = SignedW'($signed(coded.co));
    cg = SignedW'($signed(coded.cg));
    temp = luma - (cg >>> 1);
    co_rest = co - (co >>> 1);
    rgb[0] = Width'(temp + co_rest);
    rgb[1] = Width'(cg + temp);
    rgb[2] = Width'(temp - (co >>> 1));
    return rgb;
  endfunction

  // CHECKS
  tile_t decoded;
  logic [2:0][Pixels-1:0][Width-1:0] rgb_back;
  logic [Pixels-1:0][2:0][ChromaW-1:0] coded_colour;

  assign decoded = decode(encode(tile_i));

  for (genvar pixel = 0; pixel < Pixels; pixel++) begin : g_colour
    ycocg_t coded;
    logic [2:0][Width-1:0] rgb;
    assign coded = forward(rgb_i[0][pixel], rgb_i[1][pixel], rgb_i[2][pixel]);
    assign rgb   = inverse(coded);
    for (genvar channel = 0; channel < 3; channel++) begin : g_channel
      assign rgb_back[channel][pixel] = rgb[channel];
    end
  end

  // VIDEO PLANES
  // Samples sit above LowW zero bits of each word, channel 0 in the lower word of a pixel. A tile
  // with any low bit set is stored raw, so only the coded path can lose bits.
  logic [15:0][Channels-1:0][WordW-1:0] video_back;
  logic video_raw;

  always_comb begin
    video_raw = 1'b0;
    for (int pixel = 0; pixel < Pixels; pixel++) begin
      for (int channel = 0; channel < Channels; channel++) begin
        video_raw = video_raw || (video_i[pixel][channel][LowW-1:0] != '0);
      end
    end
  end

  for (genvar channel = 0; channel < Channels; channel++) begin : g_video
    tile_t samples;
    tile_t rebuilt;
    for (genvar pixel = 0; pixel < Pixels; pixel++) begin : g_sample
      assign samples[pixel] = video_i[pixel][channel][WordW-1:LowW];
      assign video_back[pixel][channel] = video_raw ? video_i[pixel][channel] :
          {rebuilt[pixel], {LowW{1'b0}}};
    end
    assign rebuilt = decode(encode(samples));
  end

  f_tile_round_trip :
  assert property (@(posedge clk_i) decoded == tile_i);
  f_ycocg_round_trip :
  assert property (@(posedge clk_i) rgb_back == rgb_i);
  f_video_round_trip :
  assert property (@(posedge clk_i) video_back == video_i);

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_tile_round_trip :
  assert property (@(posedge clk_i) !$isunknown(tile_i) |-> decoded == tile_i);
  a_ycocg_round_trip :
  assert property (@(posedge clk_i) !$isunknown(rgb_i) |-> rgb_back == rgb_i);
  a_video_round_trip :
  assert property (@(posedge clk_i) !$isunknown(video_i) |-> video_back == video_i);
`endif

`ifndef FORMAL
  // RANDOM TILES
  // Every fourth tile is flat or takes the extreme codes, which random tiles rarely reach.
  localparam int unsigned RunTiles = 20000;

  initial begin
    for (int count = 0; count < RunTiles; count++) begin
      @(negedge clk_i);
      for (int pixel = 0; pixel < Pixels; pixel++) begin
        tile_i[pixel] = Width'($urandom);
        for (int channel = 0; channel < 3; channel++) rgb_i[channel][pixel] = Width'($urandom);
        for (int channel = 0; channel < Channels; channel++) begin
          video_i[pixel][channel] = {Width'($urandom), LowW'(count % 2 == 0 ? 0 : $urandom)};
        end
        if (count % 4 == 3) begin
          tile_i[pixel]   = ($urandom % 2) ? '1 : '0;
          rgb_i[0][pixel] = ($urandom % 2) ? '1 : '0;
        end
      end
    end
    @(negedge clk_i);
    $display("PASS fv_tile_round_trip Width %0d, %0d tiles", Width, RunTiles);
    $finish;
  end
`endif

endmodule

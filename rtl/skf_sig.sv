// CRC-32 signatures of the sixteen tiles of an SB, from the encode pass beats.
module skf_sig #(
    // verilator lint_off UNUSEDPARAM
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT  // no size here depends on it
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  skf_pkg::skf_enc_beat_t   beat_i,
    input  logic                     beat_valid_i,   // beat handshake on the encode stream
    output skf_pkg::skf_sig_result_t result_o,
    output logic                     result_valid_o
);

  import skf_pkg::*;

  localparam int unsigned LaneBytes = BEAT_BYTES / 2;
  localparam int unsigned LaneW = LaneBytes * 8;
  localparam logic [CRC_W-1:0] CrcInit = '1;

  // INPUT REGISTER
  // The tile size class is registered with the beat, to keep the SB format decode off the CRC path.
  // verilator lint_off UNUSEDSIGNAL
  skf_enc_beat_t       beat_q;  // first is implied by beat 0
  // verilator lint_on UNUSEDSIGNAL
  logic                beat_valid_q;
  logic          [1:0] pix_shift_q;  // log2 of the pixel size in bytes (T is 16 << pix_shift_q)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_q      <= beat_i;
      pix_shift_q <= code_pix_shift(sb_code(beat_i.sb_fmt));
    end
  end

  // TILE BOUNDARIES
  logic       tile_start;
  logic       tile_end;
  logic [3:0] tile_index;

  always_comb begin
    tile_start = 1'b1;
    tile_end   = 1'b1;
    tile_index = beat_q.beat[3:0];
    unique case (pix_shift_q)
      2'd0: tile_index = {beat_q.beat[2:0], 1'b0};
      2'd2: begin
        tile_start = !beat_q.beat[0];
        tile_end   = beat_q.beat[0];
        tile_index = beat_q.beat[4:1];
      end
      2'd3: begin
        tile_start = (beat_q.beat[1:0] == 2'd0);
        tile_end   = (beat_q.beat[1:0] == 2'd3);
        tile_index = beat_q.beat[5:2];
      end
      default: ;
    endcase
  end

  // CRC LANES
  // In R8 each lane holds a whole tile. Otherwise the upper lane continues the lower one, so the
  // two lanes act as one 32-byte update.
  logic [CRC_W-1:0] running_q;
  logic [CRC_W-1:0] lane0_in;
  logic [CRC_W-1:0] lane0_out;
  logic [CRC_W-1:0] lane1_in;
  logic [CRC_W-1:0] lane1_out;
  logic             pair;

  assign pair     = (pix_shift_q == 2'd0);
  assign lane0_in = tile_start ? CrcInit : running_q;
  assign lane1_in = pair ? CrcInit : lane0_out;

  skf_crc32 #(
      .Bytes(LaneBytes)
  ) u_crc_lane0 (
      .crc_i (lane0_in),
      .data_i(beat_q.data[LaneW-1:0]),
      .crc_o (lane0_out)
  );

  skf_crc32 #(
      .Bytes(LaneBytes)
  ) u_crc_lane1 (
      .crc_i (lane1_in),
      .data_i(beat_q.data[DATA_W-1:LaneW]),
      .crc_o (lane1_out)
  );

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) running_q <= lane1_out;
  end

  // SIGNATURE STORE
  // The store doubles as the result register. It holds every CRC of the SB in the cycle after
  // the last beat, and tile 0 of the next SB lands only at the end of that cycle.
  logic [NUM_TILES-1:0][CRC_W-1:0] crc_q;
  logic [ AB_IDX_W-1:0]            ab_q;
  logic                            result_valid_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && tile_end) begin
      if (pair) begin
        crc_q[tile_index]      <= ~lane0_out;
        crc_q[tile_index+1'b1] <= ~lane1_out;
      end else begin
        crc_q[tile_index] <= ~lane1_out;
      end
    end
    if (beat_valid_q && beat_q.last) ab_q <= beat_q.ab;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= beat_valid_q && beat_q.last;
    end
  end

  assign result_o.ab    = ab_q;
  assign result_o.crc   = crc_q;
  assign result_valid_o = result_valid_q;

  // pass state for the assertions
  logic in_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sb_q <= 1'b0;
    end else if (beat_valid_i) begin
      in_sb_q <= !beat_i.last;
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i |-> beat_i.first == !in_sb_q &&
                   beat_i.first == (beat_i.beat == '0));
  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && in_sb_q |-> beat_i.beat == beat_q.beat + 1'b1 &&
                   beat_i.sb_fmt == beat_q.sb_fmt);
  a_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i |-> beat_i.last == (BEATS_W'(beat_i.beat) ==
                                                    sb_beats(
      beat_i.sb_fmt
  ) - 1'b1));
  a_result_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_q && beat_q.last |=> result_valid_o && result_o.ab == ab_q);
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !$isunknown(result_o));
`endif

endmodule

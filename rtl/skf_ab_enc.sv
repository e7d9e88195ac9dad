// Encode queue and encode pass reader of the assembly buffers.
module skf_ab_enc #(
    parameter int unsigned NumAb = 4
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // closed buffers ready to encode
    input  logic                                                                push_valid_i,
    input  logic                   [skf_pkg::AB_IDX_W-1:0]                      push_ab_i,
    input  skf_pkg::skf_sb_fmt_t   [            NumAb-1:0]                      ab_sb_fmt_i,
    // buffer state changes
    output logic                                                                start_valid_o,
    output logic                   [skf_pkg::AB_IDX_W-1:0]                      start_ab_o,
    output logic                                                                done_valid_o,
    output logic                   [skf_pkg::AB_IDX_W-1:0]                      done_ab_o,
    // RAM read port
    output logic                                                                rd_en_o,
    output logic                   [skf_pkg::AB_IDX_W-1:0]                      rd_ab_o,
    output logic                   [  skf_pkg::BEAT_W-1:0]                      rd_beat_o,
    input  logic                   [            NumAb-1:0][skf_pkg::DATA_W-1:0] rd_data_i,
    // beats towards the signature and encoder pipelines
    output skf_pkg::skf_enc_beat_t                                              beat_o,
    output logic                                                                beat_valid_o,
    input  logic                                                                beat_ready_i,
    output logic                                                                idle_o
);

  import skf_pkg::*;

  localparam int unsigned OutDepth = 3;  // read latency plus two, for one beat a cycle
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned QueueCountW = $clog2(NumAb + 1);

  // ENCODE QUEUE
  logic queue_valid;
  logic queue_pop;
  logic [AB_IDX_W-1:0] queue_ab;
  logic [QueueCountW-1:0] queue_count;
  logic queue_in_ready;

  skf_fifo #(
      .data_t(logic [AB_IDX_W-1:0]),
      .Depth (NumAb)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (push_ab_i),
      .in_valid_i (push_valid_i),
      .in_ready_o (queue_in_ready),
      .out_data_o (queue_ab),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .count_o    (queue_count)
  );

  // READER
  logic active_q;
  logic [AB_IDX_W-1:0] ab_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] last_beat;
  logic issue;
  logic issue_last;
  logic [OutCountW-1:0] out_count;
  logic inflight_q;

  assign last_beat = BEAT_W'(sb_beats(ab_sb_fmt_i[ab_q]) - 1'b1);
  assign issue = active_q && ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(inflight_q) <
                              (OutCountW + 1)'(OutDepth));
  assign issue_last = issue && (beat_q == last_beat);
  assign queue_pop = queue_valid && (!active_q || issue_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ab_q     <= '0;
      beat_q   <= '0;
    end else if (queue_pop) begin
      active_q <= 1'b1;
      ab_q     <= queue_ab;
      beat_q   <= '0;
    end else if (issue_last) begin
      active_q <= 1'b0;
    end else if (issue) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  assign start_valid_o = queue_pop;
  assign start_ab_o = queue_ab;
  assign done_valid_o = issue_last;
  assign done_ab_o = ab_q;
  assign rd_en_o = issue;
  assign rd_ab_o = ab_q;
  assign rd_beat_o = beat_q;

  // READ RETURN
  skf_enc_beat_t read_beat_q;
  skf_enc_beat_t out_in;
  logic out_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_beat_q.ab     <= ab_q;
      read_beat_q.sb_fmt <= ab_sb_fmt_i[ab_q];
      read_beat_q.beat   <= beat_q;
      read_beat_q.first  <= (beat_q == '0);
      read_beat_q.last   <= (beat_q == last_beat);
      read_beat_q.data   <= '0;
    end
  end

  always_comb begin
    out_in      = read_beat_q;
    out_in.data = rd_data_i[read_beat_q.ab];
  end

  // OUTPUT SKID
  skf_fifo #(
      .data_t(skf_enc_beat_t),
      .Depth (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (out_in),
      .in_valid_i (inflight_q),
      .in_ready_o (out_in_ready),
      .out_data_o (beat_o),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .count_o    (out_count)
  );

  assign idle_o = !active_q && !queue_valid && !inflight_q && !beat_valid_o;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> queue_in_ready);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> out_in_ready);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= QueueCountW'(NumAb));
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
  a_beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o |-> !$isunknown(beat_o));
`endif

endmodule

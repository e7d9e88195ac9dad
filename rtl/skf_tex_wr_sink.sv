// Write channels of the read-only texture port: every write is drained and answered with SLVERR.
module skf_tex_wr_sink (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     hold_i,
    output logic                     illegal_o,
    output logic                     idle_o,
    // slave write channels
    input  skf_pkg::skf_axi_slv_ax_t aw_i,
    input  logic                     aw_valid_i,
    output logic                     aw_ready_o,
    input  skf_pkg::skf_axi_w_t      w_i,
    input  logic                     w_valid_i,
    output logic                     w_ready_o,
    output skf_pkg::skf_axi_slv_b_t  b_o,
    output logic                     b_valid_o,
    input  logic                     b_ready_i
);

  import skf_pkg::*;

  localparam int unsigned AwDepth = 4;
  localparam int unsigned BDepth = 2;
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);
  localparam int unsigned BCountW = $clog2(BDepth + 1);

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // AW QUEUE
  // Writes are answered in the order of their AWs, which keeps the order of every ID.
  logic aw_queue_ready;
  logic aw_fire;
  logic [SLV_ID_W-1:0] head_id;
  logic head_valid;
  logic [AwCountW-1:0] aw_count;
  logic w_fire;
  logic w_last_fire;

  assign aw_ready_o = live_q && !hold_i && aw_queue_ready;
  assign aw_fire = aw_valid_i && aw_ready_o;

  skf_fifo #(
      .data_t(logic [SLV_ID_W-1:0]),
      .Depth (AwDepth)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (aw_i.id),
      .in_valid_i (aw_fire),
      .in_ready_o (aw_queue_ready),
      .out_data_o (head_id),
      .out_valid_o(head_valid),
      .out_ready_i(w_last_fire),
      .count_o    (aw_count)
  );

  // W DRAIN
  // W beats are taken only behind their AW. The drain holds AW alone, so the W beats of writes
  // already accepted still drain and the port can reach idle.
  logic b_queue_ready;

  assign w_ready_o = live_q && head_valid && b_queue_ready;
  assign w_fire = w_valid_i && w_ready_o;
  assign w_last_fire = w_fire && w_i.last;

  // The data and strobes of a refused write are dropped.
  // verilator lint_off UNUSEDSIGNAL
  skf_axi_w_t unused_w;
  assign unused_w = w_i;
  // verilator lint_on UNUSEDSIGNAL

  // B QUEUE
  logic [SLV_ID_W-1:0] b_id;
  logic [ BCountW-1:0] b_count;

  skf_fifo #(
      .data_t(logic [SLV_ID_W-1:0]),
      .Depth (BDepth)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (head_id),
      .in_valid_i (w_last_fire),
      .in_ready_o (b_queue_ready),
      .out_data_o (b_id),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .count_o    (b_count)
  );

  assign b_o.id   = b_id;
  assign b_o.resp = RESP_SLVERR;

  // The AW fields other than the ID are not needed to refuse the write.
  // verilator lint_off UNUSEDSIGNAL
  skf_axi_slv_ax_t unused_aw;
  assign unused_aw = aw_i;
  // verilator lint_on UNUSEDSIGNAL

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      illegal_o <= 1'b0;
      idle_o    <= 1'b0;
    end else begin
      illegal_o <= aw_fire;
      idle_o    <= (aw_count == '0) && (b_count == '0) && !aw_fire;
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_no_aw_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !aw_ready_o);
  a_w_behind_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> head_valid);
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !b_valid_o);
`endif

endmodule

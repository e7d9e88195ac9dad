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

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // BURST STATE
  // One write burst at a time: AW is taken when the previous B has gone, W beats until WLAST, then
  // the B. The drain holds AW alone, so the burst in progress still ends and the port reaches idle.
  logic busy_q;  // AW taken, B not yet handshaken
  logic w_done_q;  // WLAST taken
  logic [SLV_ID_W-1:0] id_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_ready_o = live_q && !hold_i && !busy_q;
  assign aw_fire = aw_valid_i && aw_ready_o;
  assign w_ready_o = live_q && busy_q && !w_done_q;
  assign w_fire = w_valid_i && w_ready_o;
  assign b_valid_o = busy_q && w_done_q;
  assign b_fire = b_valid_o && b_ready_i;
  assign b_o.id = id_q;
  assign b_o.resp = RESP_SLVERR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      w_done_q <= 1'b0;
      id_q     <= '0;
    end else begin
      if (aw_fire) begin
        busy_q <= 1'b1;
        id_q   <= aw_i.id;
      end else if (b_fire) begin
        busy_q <= 1'b0;
      end
      if (w_fire && w_i.last) w_done_q <= 1'b1;
      else if (b_fire) w_done_q <= 1'b0;
    end
  end

  // Only the ID of the AW and WLAST are needed to refuse a write.
  // verilator lint_off UNUSEDSIGNAL
  skf_axi_slv_ax_t unused_aw;
  skf_axi_w_t unused_w;
  assign unused_aw = aw_i;
  assign unused_w  = w_i;
  // verilator lint_on UNUSEDSIGNAL

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      illegal_o <= 1'b0;
      idle_o    <= 1'b1;
    end else begin
      illegal_o <= aw_fire;
      idle_o    <= !busy_q && !aw_fire;
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_no_aw_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !aw_ready_o);
  a_w_behind_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> busy_q && !w_done_q);
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !b_valid_o);
  a_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !aw_ready_o);
`endif

endmodule

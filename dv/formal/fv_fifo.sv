module fv_fifo #(
    parameter int unsigned Depth = 3
) (
`ifdef FORMAL
    input logic       clk_i,
    input logic       in_valid_i,
    input logic [3:0] in_data_i,
    input logic       out_ready_i,
    input logic       flush_i,
    input logic       watch_i
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  logic in_valid_i = 1'b0;
  logic [3:0] in_data_i = '0;
  logic out_ready_i = 1'b0;
  logic flush_i = 1'b0;
  logic watch_i = 1'b0;
  always #5 clk_i = !clk_i;
`endif

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [3:0] data_t;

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

  // DESIGN
  logic in_valid;
  logic in_ready;
  logic stall_q;
  data_t out_data;
  logic out_valid;
  logic [CountW-1:0] count;

  skf_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_data_i  (in_data_i),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .out_data_o (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .count_o    (count)
  );

  // A refused entry is offered again, as the FIFO's input protocol asks.
  assign in_valid = in_valid_i || stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_q <= 1'b0;
    else stall_q <= in_valid && !in_ready && !flush_i;
  end

  // MODEL
  // Any one pushed entry can be watched. It must leave after exactly the entries that were
  // ahead of it, with its own data, which rules out loss, duplication and reordering.
  logic push;
  logic pop;
  logic [CountW-1:0] held_q;
  logic watching_q;
  data_t watched_q;
  logic [CountW-1:0] ahead_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      watching_q <= 1'b0;
      watched_q  <= '0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      held_q     <= '0;
      watching_q <= 1'b0;
    end else begin
      held_q <= held_q + CountW'(push) - CountW'(pop);
      if (!watching_q && push && watch_i) begin
        watching_q <= 1'b1;
        watched_q  <= in_data_i;
        ahead_q    <= held_q - CountW'(pop);
      end else if (watching_q && pop) begin
        if (ahead_q == '0) watching_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROOF PROPERTIES
  f_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count == held_q && held_q <= CountW'(Depth));
  f_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_ready == (held_q != CountW'(Depth)) && out_valid == (held_q != '0));
  f_watched_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(watching_q && ahead_q == '0) || (out_valid && out_data == watched_q));
  f_watched_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watching_q || ahead_q < held_q);

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count == held_q && held_q <= CountW'(Depth));
  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_ready == (held_q != CountW'(Depth)) && out_valid == (held_q != '0));
  a_watched_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   watching_q && ahead_q == '0 |-> out_valid && out_data == watched_q);
  a_watched_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watching_q |-> ahead_q < held_q);
  c_watched_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  watching_q && pop && ahead_q == '0 && $past(
      count
  ) == CountW'(Depth));
`endif

`ifndef FORMAL
  // RANDOM TRAFFIC
  localparam int unsigned RunCycles = 20000;

  initial begin
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk_i);
      in_valid_i  = ($urandom % 3) != 0;
      in_data_i   = data_t'($urandom);
      out_ready_i = ($urandom % 2) != 0;
      flush_i     = ($urandom % 500) == 0;
      watch_i     = ($urandom % 4) == 0;
    end
    @(negedge clk_i);
    $display("PASS fv_fifo Depth %0d, %0d cycles", Depth, RunCycles);
    $finish;
  end
`endif

endmodule

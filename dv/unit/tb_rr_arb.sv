`timescale 1ns / 1ps

module tb_rr_arb;

  localparam int NumReq = 5;
  localparam int Cycles = 4000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = ~clk;

  // DUT
  logic [NumReq-1:0] req;
  logic accept;
  logic [NumReq-1:0] grant;
  logic [$clog2(NumReq)-1:0] grant_index;
  logic valid;

  skf_rr_arb #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .accept_i     (accept),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .valid_o      (valid)
  );

  // REFERENCE
  // The winner is the first requester after the last accepted winner, in cyclic order, starting at 0
  // after reset.
  int last;
  int errors;
  int accepts;

  function automatic int expected_winner(logic [NumReq-1:0] requests, int previous);
    for (int step = 1; step <= NumReq; step++) begin
      int candidate;
      candidate = (previous + step) % NumReq;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  task automatic check();
    int winner;
    winner = expected_winner(req, last);
    if (valid !== (req != '0)) begin
      $display("FAIL: valid %b with requests %b", valid, req);
      errors++;
    end
    if (winner >= 0 && (grant !== NumReq'(1) << winner || grant_index !== winner[$bits(grant_index)-1:0])) begin
      $display("FAIL: requests %b after winner %0d: grant %b (index %0d), expected %0d", req, last, grant,
               grant_index, winner);
      errors++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req = '0;
    accept = 1'b0;
    last = NumReq - 1;
    errors = 0;
    accepts = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // all requesters held for the first phase, random ones afterwards
      req = (cycle < Cycles / 4) ? '1 : NumReq'($urandom);
      accept = (cycle < Cycles / 4) ? 1'b1 : ($urandom_range(3) != 0);
      #0.1;
      check();
      @(posedge clk);
      if (accept && valid) begin
        last = grant_index;
        accepts++;
      end
    end
    if (errors != 0 || accepts <= Cycles / 2) begin
      $fatal(1, "FAIL tb_rr_arb: %0d errors, %0d accepts", errors, accepts);
    end
    $display("PASS tb_rr_arb (%0d accepts)", accepts);
    $finish;
  end

endmodule

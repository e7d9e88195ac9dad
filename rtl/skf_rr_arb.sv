// Round-robin arbiter with a one-hot grant and a priority pointer that moves on accept.
module skf_rr_arb #(
    parameter  int unsigned NumReq = 4,
    localparam int unsigned IndexW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] req_i,
    input  logic              accept_i,
    output logic [NumReq-1:0] grant_o,
    output logic [IndexW-1:0] grant_index_o,
    output logic              valid_o
);

  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic [NumReq-1:0] masked_grant;
  logic [NumReq-1:0] plain_grant;

  // lowest set bit of a vector
  function automatic logic [NumReq-1:0] lowest(logic [NumReq-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  assign masked_req   = req_i & mask_q;
  assign masked_grant = lowest(masked_req);
  assign plain_grant  = lowest(req_i);
  assign grant_o      = (masked_req != '0) ? masked_grant : plain_grant;
  assign valid_o      = (req_i != '0);

  always_comb begin
    grant_index_o = '0;
    for (int req = 0; req < NumReq; req++) begin
      if (grant_o[req]) grant_index_o = IndexW'(req);
    end
  end

  // PRIORITY MASK
  // The mask keeps every requester above the last winner.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (accept_i && valid_o) begin
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
`endif

endmodule

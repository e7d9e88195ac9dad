module skf_tb_apb_master
  import skf_pkg::*;
#(
  parameter type req_t = skf_pkg::skf_apb_req_t,
  parameter type rsp_t = skf_pkg::skf_apb_rsp_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  output req_t req_o,
  input  rsp_t rsp_i
);

  req_t req_q = '0;
  bit busy = 1'b0;
  longint unsigned transfers = 0;

  assign req_o = req_q;

  // Setup and access phases, then wait for PREADY.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                          input logic [APB_STRB_W-1:0] strb, output logic [APB_DATA_W-1:0] rdata,
                          output bit slverr);
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    @(posedge clk_i);
    req_q.psel <= 1'b1;
    req_q.penable <= 1'b0;
    req_q.pwrite <= write;
    req_q.paddr <= addr;
    req_q.pwdata <= write ? wdata : '0;
    req_q.pstrb <= write ? strb : '0;
    req_q.pprot <= 3'b000;
    @(posedge clk_i);
    req_q.penable <= 1'b1;
    @(posedge clk_i);
    while (!(rst_ni && rsp_i.pready)) @(posedge clk_i);
    rdata = rsp_i.prdata;
    slverr = rsp_i.pslverr;
    req_q.psel <= 1'b0;
    req_q.penable <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [APB_STRB_W-1:0] strb, output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output bit slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

  // A reset ends the transfer in flight.
  always @(negedge rst_ni) begin
    req_q.psel <= 1'b0;
    req_q.penable <= 1'b0;
  end

endmodule

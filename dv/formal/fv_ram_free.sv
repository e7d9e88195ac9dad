// Stand-in for the RAM wrapper in proofs that never look at data: read data is free.
module skf_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned StrbW = Width / 8
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic [StrbW-1:0] wr_strb_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  (* anyseq *) logic [Width-1:0] free_data;

  assign rd_data_o = free_data;

  logic unused_ok;
  assign unused_ok = ^{clk_i, wr_en_i, wr_addr_i, wr_data_i, wr_strb_i, rd_en_i, rd_addr_i};

endmodule

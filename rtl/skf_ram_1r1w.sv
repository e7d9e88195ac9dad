// Two-port RAM (one read, one write) with a byte write mask and a registered read.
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

`ifdef SKF_RAM_MACRO
  // MACRO BANKS
  // The array is tiled from 64 x 64 register files; the byte mask is spread to a bit mask.
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Rows = Depth / MacroDepth;
  localparam int unsigned Columns = Width / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Width-1:0] bit_mask;
  logic [Rows-1:0][Width-1:0] row_data;

  always_comb begin
    for (int byte_index = 0; byte_index < StrbW; byte_index++) begin
      bit_mask[8*byte_index+:8] = {8{wr_strb_i[byte_index]}};
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_wr;
    logic row_rd;
    if (Rows > 1) begin : g_select
      assign row_wr = wr_en_i && (wr_addr_i[AddrW-1-:RowW] == RowW'(row));
      assign row_rd = rd_en_i && (rd_addr_i[AddrW-1-:RowW] == RowW'(row));
    end else begin : g_single
      assign row_wr = wr_en_i;
      assign row_rd = rd_en_i;
    end
    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (row_wr),
          .waddr_in (wr_addr_i[5:0]),
          .wdata_in (wr_data_i[MacroWidth*column+:MacroWidth]),
          .wmask_in (bit_mask[MacroWidth*column+:MacroWidth]),
          .rclk     (clk_i),
          .ren_in   (row_rd),
          .raddr_in (rd_addr_i[5:0]),
          .rdata_out(row_data[row][MacroWidth*column+:MacroWidth])
      );
    end
  end

  if (Rows > 1) begin : g_row_pick
    logic [RowW-1:0] rd_row_q;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_row_q <= rd_addr_i[AddrW-1-:RowW];
    end
    assign rd_data_o = row_data[rd_row_q];
  end else begin : g_row_fixed
    assign rd_data_o = row_data[0];
  end

`else
  // BEHAVIOURAL MODEL
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      for (int byte_index = 0; byte_index < StrbW; byte_index++) begin
        if (wr_strb_i[byte_index])
          memory_q[wr_addr_i][8*byte_index+:8] <= wr_data_i[8*byte_index+:8];
      end
    end
    if (rd_en_i) rd_data_o <= memory_q[rd_addr_i];
  end
`endif

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_shape :
  assert property (@(posedge clk_i) (Depth % 64 == 0) && (Width % 64 == 0));
  a_wr_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown({wr_addr_i, wr_strb_i}));
  a_rd_known :
  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i));
`endif

endmodule

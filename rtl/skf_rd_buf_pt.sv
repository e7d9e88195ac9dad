// Pass-through return queue of the read buffers and the order of the pass-through bursts.
module skf_rd_buf_pt #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    output logic                                             idle_o,
    // pass-through read data (class PT)
    input  skf_pkg::skf_axi_mst_r_t                          pt_r_i,
    input  logic                                             pt_r_valid_i,
    output logic                                             pt_pop_o,
    // burst order
    input  logic                     [skf_pkg::SLV_ID_W-1:0] order_id_i,
    input  logic                                             order_push_i,
    input  logic                                             order_pop_i,
    output skf_pkg::skf_rd_pt_head_t                         head_o,
    // beat read, data one cycle later
    input  logic                                             read_i,
    output logic                     [  skf_pkg::DATA_W-1:0] read_data_o
);

  import skf_pkg::*;

  localparam int unsigned NumEntry = cfg_field(Cfg, CfgPieceQueue);
  localparam int unsigned Depth = cfg_field(Cfg, CfgPtRetBeats);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned RamDepth = (Depth < 64) ? 64 : Depth;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  // BURST ORDER
  // Pass-through bursts are selected in the order their pieces arrived, which is the order of
  // their data in the queue. An entry leaves when its burst is selected for return.
  // The oldest entry sits in a register of its own ahead of the FIFO, so the return selection
  // compares against a flop rather than the FIFO's read multiplexer.
  logic order_room;
  logic head_valid_q;
  logic [SLV_ID_W-1:0] head_id_q;
  logic head_pop;
  logic head_load;
  logic fifo_push;
  logic fifo_room;
  logic fifo_valid;
  logic fifo_pop;
  logic [SLV_ID_W-1:0] fifo_id;
  logic [$clog2(NumEntry+1)-1:0] fifo_count;

  assign head_pop   = head_valid_q && order_pop_i;
  assign fifo_pop   = head_pop && fifo_valid;
  assign fifo_push  = order_push_i && head_valid_q && (fifo_valid || !head_pop);
  assign head_load  = order_push_i && !fifo_push;
  assign order_room = !head_valid_q || fifo_room;

  skf_fifo #(
      .data_t(logic [SLV_ID_W-1:0]),
      .Depth (NumEntry)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (order_id_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_room),
      .out_data_o (fifo_id),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .count_o    (fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_id_q    <= '0;
    end else begin
      if (fifo_pop) begin
        head_id_q <= fifo_id;
      end else if (head_load) begin
        head_valid_q <= 1'b1;
        head_id_q    <= order_id_i;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // RETURN QUEUE
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [Depth-1:0][1:0] resp_q;
  logic pop_q;

  skf_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (pt_r_valid_i),
      .wr_addr_i(RamAddrW'(wr_ptr_q)),
      .wr_data_i(pt_r_i.data),
      .wr_strb_i('1),
      .rd_en_i  (read_i),
      .rd_addr_i(RamAddrW'(rd_ptr_q)),
      .rd_data_o(read_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      resp_q   <= '0;
      pop_q    <= 1'b0;
    end else begin
      pop_q <= read_i;
      if (pt_r_valid_i) begin
        wr_ptr_q         <= wr_ptr_q + 1'b1;
        resp_q[wr_ptr_q] <= pt_r_i.resp;
      end
      if (read_i) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (pt_r_valid_i && !read_i) count_q <= count_q + 1'b1;
      else if (read_i && !pt_r_valid_i) count_q <= count_q - 1'b1;
    end
  end

  assign head_o.next_valid = head_valid_q;
  assign head_o.next_id = head_id_q;
  assign head_o.beat_valid = (count_q != '0);
  assign head_o.resp = resp_q[rd_ptr_q];
  assign pt_pop_o = pop_q;
  assign idle_o = (count_q == '0) && !head_valid_q;

  // The master ID and RLAST are not needed, because all parts share one ID and return in order.
  // verilator lint_off UNUSED
  logic unused_ok;
  assign unused_ok = ^{pt_r_i.id, pt_r_i.last, fifo_count};
  // verilator lint_on UNUSED

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_depth :
  assert property (@(posedge clk_i) (Depth & (Depth - 1)) == 0);
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pt_r_valid_i |-> count_q < CountW'(Depth));
  a_read_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> count_q != '0);
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push_i |-> order_room);
  a_order_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_pop_i |-> head_valid_q);
  a_order_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_valid |-> head_valid_q);
`endif

endmodule

// Pool frees and pool log of retired compacted commits, and ring entry write responses.
module skf_wr_engine_pool #(
    parameter int unsigned NumCommit = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // accepted commits
    input logic accept_compact_i,
    input logic accept_fail_i,
    input skf_pkg::skf_key_t accept_key_i,
    output logic free_room_o,
    output logic fail_hold_o,
    // registered retirement
    input logic retire_valid_i,
    input logic retire_hdr_i,
    input logic retire_drop_i,
    input skf_pkg::skf_key_t retire_key_i,
    input logic retire_compact_i,
    input logic retire_alloc_i,
    input logic retire_free_old_i,
    input logic retire_leak_old_i,
    input skf_pkg::skf_block_t retire_new_block_i,
    input skf_pkg::skf_block_t retire_old_block_i,
    input logic [NumCommit-1:0] compact_live_i,  // read by the assertions only
    // pool frees and log
    output skf_pkg::skf_free_req_t free_o,
    output logic free_valid_o,
    input logic free_ready_i,
    output skf_pkg::skf_pool_log_t pool_log_o,
    output logic pool_log_valid_o,
    // master B
    input skf_pkg::skf_axi_mst_b_t b_i,
    input logic b_valid_i,
    output logic b_free_o,
    output logic [1:0] free_b_resp_o,
    output logic free_b_valid_o,
    output logic idle_o
);

  import skf_pkg::*;

  localparam int unsigned FreeQueueDepth = NumCommit;
  localparam int unsigned FreeCountW = $clog2(FreeQueueDepth + 1);

  logic [FreeCountW-1:0] free_owed_q;  // compacted entries live and free requests not yet taken
  skf_free_req_t retire_free;
  logic retire_free_valid;
  logic retire_quiet;
  logic retire_log;
  logic free_push_ready;
  logic free_pop;
  logic [FreeCountW-1:0] free_queued;
  logic fail_hold_q;
  skf_key_t fail_key_q;

  // POOL FREES
  // The free is decoded in the header update cycle from the registered retirement, so the header
  // cache holds the new header before the pool can see the old block, and the response decode
  // drives no pool logic. A header that landed frees the block its old header named, or counts
  // that block as leaked when the old header was faulty. A body or signature error returns the new
  // block. A header error frees neither block, because memory may name either of them, and counts
  // one leak when the commit had a block at all.
  always_comb begin
    retire_free.kind  = FREE_LEAK;
    retire_free.block = retire_old_block_i;
    retire_free_valid = 1'b0;
    retire_log        = 1'b0;
    if (retire_valid_i && retire_compact_i) begin
      if (!retire_hdr_i) begin
        retire_free.kind  = FREE_RETURN;
        retire_free.block = retire_new_block_i;
        retire_free_valid = retire_alloc_i;
      end else if (retire_drop_i) begin
        retire_free_valid = retire_alloc_i || retire_free_old_i || retire_leak_old_i;
      end else if (retire_free_old_i) begin
        retire_free.kind  = FREE_OLD;
        retire_free_valid = 1'b1;
      end else if (retire_leak_old_i) begin
        retire_free_valid = 1'b1;
        retire_log        = 1'b1;
      end
    end
  end

  assign retire_quiet = retire_valid_i && retire_compact_i && !retire_free_valid;
  assign free_pop = free_valid_o && free_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_owed_q <= '0;
    end else begin
      free_owed_q <= free_owed_q + FreeCountW'(accept_compact_i) - FreeCountW'(free_pop) -
          FreeCountW'(retire_quiet);
    end
  end

  assign free_room_o = (free_owed_q < FreeCountW'(FreeQueueDepth));

  skf_fifo #(
      .data_t(skf_free_req_t),
      .Depth (FreeQueueDepth)
  ) u_free_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (retire_free),
      .in_valid_i (retire_free_valid),
      .in_ready_o (free_push_ready),
      .out_data_o (free_o),
      .out_valid_o(free_valid_o),
      .out_ready_i(free_ready_i),
      .count_o    (free_queued)
  );

  // POOL LOG
  // A leak is logged with the header update, from its key register. A failed allocation is logged
  // in the cycle after its acceptance unless a leak is logged then, and commit requests wait while
  // it is pending, so one register holds it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_hold_q <= 1'b0;
    end else begin
      fail_hold_q <= accept_fail_i || (fail_hold_q && retire_log);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_fail_i) begin
      fail_key_q <= accept_key_i;
    end
  end

  assign fail_hold_o = fail_hold_q;
  assign pool_log_o.key = retire_log ? retire_key_i : fail_key_q;
  assign pool_log_o.cause = retire_log ? POOL_CAUSE_OLD : POOL_CAUSE_EMPTY;
  assign pool_log_valid_o = retire_log || fail_hold_q;

  // RING ENTRY WRITE RESPONSES
  assign b_free_o = (b_i.id[ID_INDEX_W-1:0] == FREE_WRITE_INDEX);
  assign free_b_resp_o = b_i.resp;
  assign free_b_valid_o = b_valid_i && b_free_o;

  // STATUS
  assign idle_o = !fail_hold_q && (free_owed_q == '0);

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  logic [FreeCountW:0] compact_count;
  logic [FreeCountW:0] free_live;

  assign compact_count = $countones(compact_live_i);
  assign free_live = compact_count + (FreeCountW + 1)'(retire_valid_i && retire_compact_i) +
      (FreeCountW + 1)'(free_queued);

  a_free_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_owed_q <= FreeCountW'(FreeQueueDepth) &&
                   (FreeCountW + 1)'(free_owed_q) == free_live);
  a_free_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_free_valid |-> free_push_ready);
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));
  a_free_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_o |-> free_o.kind != skf_free_kind_e'(2'd3));
  a_log_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fail_hold_q && !retire_log |=> !fail_hold_q);
`endif

endmodule

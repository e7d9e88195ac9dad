// Pool frees: ring entry writes at the issue pointer, their responses and the in-order tail.
module skf_pool_free #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input skf_pkg::skf_ring_cfg_t [skf_pkg::NUM_CLASSES-1:0] ring_i,
    input logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] ptr_mask_i,
    input logic [skf_pkg::NUM_CLASSES-1:0] load_ring_i,  // ring reprogrammed by a FRAME
    input logic [skf_pkg::NUM_CLASSES-1:0] load_tail_i,  // RING_TAIL written
    input logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] load_value_i,
    input logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] head_i,
    output logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] tail_o,
    output logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] issue_o,
    output logic err_o,
    output logic [skf_pkg::LEAK_INC_W-1:0] leak_o,
    output logic wr_err_o,
    output logic idle_o,
    // free requests
    input skf_pkg::skf_free_req_t free_i,
    input logic free_valid_i,
    output logic free_ready_o,
    // ring entry writes and their responses
    output skf_pkg::skf_free_write_t free_wr_o,
    output logic free_wr_valid_o,
    input logic free_wr_ready_i,
    input logic [1:0] free_b_resp_i,
    input logic free_b_valid_i
);

  import skf_pkg::*;

  localparam int unsigned NumFrees = cfg_field(Cfg, CfgPoolFrees);
  localparam int unsigned EntryW = (NumFrees > 1) ? $clog2(NumFrees) : 1;
  localparam int unsigned FreeCountW = $clog2(NumFrees + 1);

  typedef logic [RING_PTR_W-1:0] ptr_t;
  typedef logic [EntryW-1:0] entry_t;

  // Frees in flight, in issue order. The write is kept whole, so a retry needs no address add.
  typedef struct packed {
    skf_class_t block_class;
    ptr_t ptr;
    skf_free_write_t write;
  } free_entry_t;

  // RING GEOMETRY
  logic [NUM_CLASSES-1:0] ring_on;
  ptr_t [NUM_CLASSES-1:0] ptr_mask;
  ptr_t [NUM_CLASSES-1:0] ring_top;

  always_comb begin
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      ring_on[block_class] = (ring_i[block_class].size_log >= RING_LOG_W'(RING_LOG_MIN)) &&
          (ring_i[block_class].size_log <= RING_LOG_W'(RING_LOG_MAX));
      ptr_mask[block_class] = ptr_mask_i[block_class];
      ring_top[block_class] = ptr_mask[block_class] & ~(ptr_mask[block_class] >> 1);
    end
  end

  // Entry address of a pointer: ring base plus four times the index
  function automatic logic [ADDR_W-1:0] entry_addr(logic [ADDR_W-1:BEAT_SHIFT] base, ptr_t mask,
                                                   ptr_t ptr);
    logic [RING_LOG_MAX-1:0] index;
    logic [ADDR_W-1:BEAT_SHIFT] beat;
    index = RING_LOG_MAX'(ptr & (mask >> 1));
    beat  = base + (ADDR_W - BEAT_SHIFT)'(index[RING_LOG_MAX-1:3]);
    return {beat, index[2:0], 2'b00};
  endfunction

  // STATE
  ptr_t [NUM_CLASSES-1:0] tail_q;
  ptr_t [NUM_CLASSES-1:0] issue_q;
  logic [NUM_CLASSES-1:0] held_q;  // tail held after a failed retry

  free_entry_t flight_q[NumFrees];
  logic [NumFrees-1:0] flight_valid_q;
  logic [NumFrees-1:0] flight_okay_q;  // B returned OKAY
  logic [NumFrees-1:0] flight_failed_q;  // retry failed too
  logic [NumFrees-1:0] flight_retried_q;  // one error seen
  logic [NumFrees-1:0] flight_retry_q;  // second write waits to be sent
  entry_t alloc_ptr_q;
  entry_t retire_ptr_q;
  logic [FreeCountW-1:0] flight_count_q;

  skf_free_req_t request_q;
  logic request_valid_q;

  skf_free_write_t write_q;
  logic write_valid_q;

  function automatic entry_t next_entry(entry_t entry);
    return (entry == EntryW'(NumFrees - 1)) ? '0 : entry + 1'b1;
  endfunction

  // REQUEST STAGE
  // One request is held and decided a cycle later, so the class muxes start from a register.
  skf_class_t request_class;
  logic request_leak;
  logic request_bad_class;
  logic request_full;
  logic request_held;
  logic request_drop;
  logic request_issue;
  logic request_done;
  logic write_free;
  logic retry_pick_valid;
  entry_t retry_pick;
  ptr_t request_ptr;
  logic [ADDR_W-1:BEAT_SHIFT] request_base;
  ptr_t request_mask;

  assign free_ready_o = !request_valid_q;
  assign request_class = request_q.block.block_class;
  assign request_leak = (request_q.kind == FREE_LEAK);
  assign request_bad_class = (request_class >= CLASS_W'(NUM_CLASSES));

  always_comb begin
    request_ptr  = '0;
    request_base = '0;
    request_mask = '0;
    request_full = 1'b1;
    request_held = 1'b0;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      if (request_class == CLASS_W'(block_class)) begin
        request_ptr = issue_q[block_class];
        request_base = ring_i[block_class].base;
        request_mask = ptr_mask[block_class];
        request_full = !ring_on[block_class] ||
            (((issue_q[block_class] ^ head_i[block_class]) & ptr_mask[block_class]) ==
             ring_top[block_class]);
        request_held = held_q[block_class];
      end
    end
  end

  // A full ring, a ring that is off and a held tail drop the free, which is counted as leaked.
  assign write_free = !write_valid_q || free_wr_ready_i;
  assign request_drop = request_valid_q && !request_leak &&
      (request_bad_class || request_full || request_held);
  assign request_issue = request_valid_q && !request_leak && !request_drop && write_free &&
      !retry_pick_valid && (flight_count_q != FreeCountW'(NumFrees));
  assign request_done = request_valid_q && (request_leak || request_drop || request_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_q       <= '0;
    end else if (free_valid_i && free_ready_o) begin
      request_valid_q <= 1'b1;
      request_q       <= free_i;
    end else if (request_done) begin
      request_valid_q <= 1'b0;
    end
  end

  // RETRIES
  always_comb begin
    retry_pick_valid = 1'b0;
    retry_pick = '0;
    for (int entry = NumFrees - 1; entry >= 0; entry--) begin
      if (flight_retry_q[entry]) begin
        retry_pick_valid = 1'b1;
        retry_pick = EntryW'(entry);
      end
    end
  end

  // WRITE REGISTER
  // A retry goes ahead of a new free. Every write queues its entry for the in-order B.
  logic retry_go;
  logic write_load;
  entry_t write_entry;
  skf_free_write_t request_write;
  // A retry takes only the write of its entry.
  // verilator lint_off UNUSEDSIGNAL
  free_entry_t retry_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic b_order_ready;
  entry_t b_entry;
  logic b_entry_valid;

  assign retry_go = retry_pick_valid && write_free && b_order_ready;
  assign retry_entry = flight_q[retry_pick];
  assign write_load = retry_go || request_issue;
  assign write_entry = retry_go ? retry_pick : alloc_ptr_q;
  assign request_write.addr = entry_addr(request_base, request_mask, request_ptr);
  assign request_write.offset = request_q.block.offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_q       <= '0;
    end else if (write_load) begin
      write_valid_q <= 1'b1;
      write_q       <= retry_go ? retry_entry.write : request_write;
    end else if (free_wr_ready_i) begin
      write_valid_q <= 1'b0;
    end
  end

  assign free_wr_o = write_q;
  assign free_wr_valid_o = write_valid_q;

  skf_fifo #(
      .data_t(entry_t),
      .Depth (NumFrees)
  ) u_b_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (write_entry),
      .in_valid_i (write_load),
      .in_ready_o (b_order_ready),
      .out_data_o (b_entry),
      .out_valid_o(b_entry_valid),
      .out_ready_i(free_b_valid_i),
      .count_o    ()
  );

  // RESPONSES AND RETIREMENT
  // Entries retire in issue order. A failed entry holds its class's tail, and every entry of a held
  // class that retires after it is leaked, because memory may no longer match the ring.
  logic b_okay;
  logic b_second_error;
  logic retire;
  // The write of a retiring entry is not needed.
  // verilator lint_off UNUSEDSIGNAL
  free_entry_t retire_entry;
  // verilator lint_on UNUSEDSIGNAL
  skf_class_t retire_class;
  ptr_t retire_ptr;
  logic retire_held;
  logic retire_leak;
  logic retire_advance;

  assign b_okay = (free_b_resp_i == RESP_OKAY) || (free_b_resp_i == RESP_EXOKAY);
  assign b_second_error = free_b_valid_i && !b_okay && flight_retried_q[b_entry];
  assign retire = flight_valid_q[retire_ptr_q] &&
      (flight_okay_q[retire_ptr_q] || flight_failed_q[retire_ptr_q]);
  assign retire_entry = flight_q[retire_ptr_q];
  assign retire_class = retire_entry.block_class;
  assign retire_ptr = retire_entry.ptr;
  assign retire_leak = retire && (flight_failed_q[retire_ptr_q] || retire_held);

  always_comb begin
    retire_held = 1'b0;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      if (retire_class == CLASS_W'(block_class)) retire_held = held_q[block_class];
    end
  end
  assign retire_advance = retire && !retire_leak;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q   <= '0;
      flight_okay_q    <= '0;
      flight_failed_q  <= '0;
      flight_retried_q <= '0;
      flight_retry_q   <= '0;
      alloc_ptr_q      <= '0;
      retire_ptr_q     <= '0;
      flight_count_q   <= '0;
    end else begin
      if (request_issue) begin
        flight_valid_q[alloc_ptr_q]   <= 1'b1;
        flight_okay_q[alloc_ptr_q]    <= 1'b0;
        flight_failed_q[alloc_ptr_q]  <= 1'b0;
        flight_retried_q[alloc_ptr_q] <= 1'b0;
        flight_retry_q[alloc_ptr_q]   <= 1'b0;
        alloc_ptr_q                   <= next_entry(alloc_ptr_q);
      end
      if (retry_go) flight_retry_q[retry_pick] <= 1'b0;
      if (free_b_valid_i) begin
        if (b_okay) flight_okay_q[b_entry] <= 1'b1;
        else if (flight_retried_q[b_entry]) flight_failed_q[b_entry] <= 1'b1;
        else begin
          flight_retried_q[b_entry] <= 1'b1;
          flight_retry_q[b_entry]   <= 1'b1;
        end
      end
      if (retire) begin
        flight_valid_q[retire_ptr_q] <= 1'b0;
        retire_ptr_q <= next_entry(retire_ptr_q);
      end
      flight_count_q <= flight_count_q + FreeCountW'(request_issue) - FreeCountW'(retire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_issue) begin
      flight_q[alloc_ptr_q] <= {request_class, request_ptr, request_write};
    end
  end

  // POINTERS
  // A FRAME that writes RING_TAIL sets the tail and the issue pointer. Any reprogramming of the
  // class releases a held tail and brings the issue pointer back to the tail, because the entries
  // past a held tail belong to frees already counted as leaked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q  <= '0;
      issue_q <= '0;
      held_q  <= '0;
    end else begin
      for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
        if (load_tail_i[block_class]) begin
          tail_q[block_class]  <= load_value_i[block_class];
          issue_q[block_class] <= load_value_i[block_class];
        end else if (load_ring_i[block_class]) begin
          issue_q[block_class] <= tail_q[block_class];
        end else begin
          if (retire_advance && (retire_class == CLASS_W'(block_class))) begin
            tail_q[block_class] <= (tail_q[block_class] + 1'b1) & ptr_mask[block_class];
          end
          if (request_issue && (request_class == CLASS_W'(block_class))) begin
            issue_q[block_class] <= (issue_q[block_class] + 1'b1) & ptr_mask[block_class];
          end
        end
        if (load_ring_i[block_class]) held_q[block_class] <= 1'b0;
        else if (retire && flight_failed_q[retire_ptr_q] &&
                 (retire_class == CLASS_W'(block_class))) begin
          held_q[block_class] <= 1'b1;
        end
      end
    end
  end

  assign tail_o  = tail_q;
  assign issue_o = issue_q;

  // EVENTS
  // A drop for a held tail is a leak only, since the error was raised with the failed retry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o    <= 1'b0;
      leak_o   <= '0;
      wr_err_o <= 1'b0;
    end else begin
      err_o <= b_second_error ||
          (request_drop && (request_bad_class || request_full) && !request_held);
      leak_o <= LEAK_INC_W'(request_valid_q && (request_leak || request_drop)) +
          LEAK_INC_W'(retire_leak);
      wr_err_o <= b_second_error;
    end
  end

  assign idle_o = !request_valid_q && !write_valid_q && (flight_count_q == '0);

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_i && !free_ready_o |=> free_valid_i && $stable(
      free_i
  ));
  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_wr_valid_o && !free_wr_ready_i |=> free_wr_valid_o && $stable(
      free_wr_o
  ));
  a_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_count_q <= FreeCountW'(NumFrees));
  a_no_stray_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_b_valid_i |-> b_entry_valid);
  a_b_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_b_valid_i |-> flight_valid_q[b_entry] && !flight_okay_q[b_entry] &&
                   !flight_failed_q[b_entry] && !flight_retry_q[b_entry]);
  // The tail moves only over the entry that its own free wrote, after an OKAY.
  a_tail_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_advance |-> flight_okay_q[retire_ptr_q] &&
                   (retire_ptr == tail_q[retire_class]));
  a_load_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((load_tail_i | load_ring_i) != '0) |->
                   (flight_count_q == '0) && !request_valid_q);
  for (genvar block_class = 0; block_class < NUM_CLASSES; block_class++) begin : g_class_checks
    a_tail_moves_on_okay :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_tail_i[block_class]) |=> $stable(
        tail_q[block_class]
    ) || ($past(
        retire_advance
    ) && ($past(
        retire_class
    ) == CLASS_W'(block_class))));
    a_held_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_q[block_class] && !(load_tail_i[block_class]) |=>
                     $stable(
        tail_q[block_class]
    ));
  end
`endif

endmodule

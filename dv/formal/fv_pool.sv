module fv_pool #(
    parameter int unsigned Classes = 2,
    parameter bit Reprogram = 1'b0,
    parameter bit Recover = 1'b1
) (
`ifdef FORMAL
    input logic        clk_i,
    input logic [26:0] choice_bits,
    input logic [39:0] load_bits,
    input logic [ 7:0] lane_bad_bits
`endif
);

`ifndef FORMAL
  logic clk_i = 1'b0;
  always #5 clk_i = !clk_i;
`endif

  import skf_pkg::*;

  function automatic skf_cfg_t small_cfg();
    skf_cfg_t cfg;
    cfg = SKF_CFG_DEFAULT;
    cfg.pool_queue = 16;
    cfg.pool_frees = 2;
    return cfg;
  endfunction

  localparam skf_cfg_t Cfg = small_cfg();
  localparam int unsigned NumFrees = 2;
  localparam int unsigned Slots = 2;  // ring classes modelled, the first Classes of them on
  localparam int unsigned FirstClass = 1;
  localparam int unsigned RingLog = 3;
  localparam int unsigned Entries = 1 << RingLog;
  localparam int unsigned PtrW = RingLog + 1;
  localparam int unsigned IndexW = RingLog;
  localparam int unsigned WriteDepth = 4;
  localparam int unsigned WriteCountW = 3;
  localparam int unsigned BaseW = ADDR_W - BEAT_SHIFT;
  // Ring entries and frees name one of three blocks: the watched one, another good one and one
  // across 4 KB. A pool of no pages makes every entry bad.
  localparam logic [BLOCK_OFS_W-1:0] XOffset = 28'd8;
  localparam logic [BLOCK_OFS_W-1:0] GoodOffset = 28'd40;
  localparam logic [BLOCK_OFS_W-1:0] BadOffset = 28'd127;
  localparam int unsigned PagesW = 2;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [BLOCK_OFS_W-1:0] offset_t;

  typedef struct packed {
    logic alloc_valid;
    logic [CLASS_W-1:0] min_class;
    logic free_valid;
    logic free_x;
    logic [1:0] free_kind;
    logic [CLASS_W-1:0] free_class;
    logic free_bad;
    logic wr_ready;
    logic b_valid;
    logic [1:0] b_resp;
    logic b_lands;  // a failed write still reached memory
    logic ar_ready;
    logic r_valid;
    logic r_error;
    logic hold;
    logic load;
    logic load_pool;
    logic [Slots-1:0] load_ring;
  } choice_t;

  typedef struct packed {
    ptr_t [Slots-1:0] head;
    logic [Slots-1:0][PtrW-1:0] count;
    logic [Slots-1:0][Entries-1:0] stale;  // entries outside the ring that hold the watched block
    logic x_slot;
    logic x_in;
    index_t x_position;
    logic x_out;
    logic [PagesW-1:0] pages;
  } load_choice_t;

  function automatic logic in_ring(index_t entry, ptr_t head, ptr_t tail);
    index_t distance;
    ptr_t   free_count;
    distance   = entry - head[IndexW-1:0];
    free_count = tail - head;
    return PtrW'(distance) < free_count;
  endfunction

  function automatic skf_class_t slot_class(int slot);
    return CLASS_W'(FirstClass + slot);
  endfunction

  function automatic logic [BaseW-1:0] ring_beat(int block_class);
    return BaseW'(block_class + 1);
  endfunction

  // RESET AND FREE CHOICES
`ifdef FORMAL
  localparam int unsigned ResetCycles = 1;
  choice_t choice;
  load_choice_t load_choice;

  assign choice = choice_t'(choice_bits);
  assign load_choice = load_choice_t'(load_bits);
`else
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 40000;
  choice_t choice;
  load_choice_t load_choice;
  logic [Entries-1:0] lane_bad_bits;
  int unsigned cycle = 0;
  int unsigned handouts = 0;
  int unsigned x_handouts = 0;
  int unsigned frees_okay = 0;
  int unsigned loads = 0;
  int blocks_out = 0;  // handed out and not yet freed, so frees follow allocations

  always @(negedge clk_i) begin
    choice <= choice_t'($urandom);
    choice.load <= ($urandom % 50) == 0;
    choice.hold <= ($urandom % 8) == 0;
    if ($urandom % 16 != 0) choice.b_resp[1] <= 1'b0;  // mostly good responses
    if ($urandom % 8 != 0) choice.r_error <= 1'b0;
    if ($urandom % 2 != 0) choice.free_x <= 1'b1;
    load_choice <= load_choice_t'(40'({$urandom, $urandom}));
    if ($urandom % 64 != 0) load_choice.pages <= 2'd3;
    load_choice.x_in <= 1'b1;
    load_choice.x_position <= '0;
    lane_bad_bits <= Entries'($urandom) & Entries'($urandom);
    if ($urandom % 4 != 0) choice.free_bad <= 1'b0;
    if ($urandom % 8 != 0) choice.free_class <= slot_class(int'($urandom % Classes));
    choice.alloc_valid <= ($urandom % 4) == 0;
    choice.free_valid  <= ((blocks_out > 0) || ($urandom % 16 == 0)) && ($urandom % 3) == 0;
    if ($urandom % 4 != 0) choice.free_kind <= 2'(FREE_OLD);
    choice.min_class <= CLASS_W'($urandom % 4);
    cycle <= cycle + 1;
    if (cycle == RunCycles) begin
      $display("PASS fv_pool Classes %0d Reprogram %0d: %0d cycles, %0d blocks handed out",
               Classes, Reprogram, cycle, handouts);
      $display("  (%0d of the watched block), %0d frees returned, %0d loads", x_handouts,
               frees_okay, loads);
      $finish;
    end
  end
`endif

  logic [2:0] reset_count_q = '0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 3'(ResetCycles)) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_ni = (reset_count_q == 3'(ResetCycles));

  logic [Slots-1:0] slot_on;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_on
    assign slot_on[slot] = (slot < Classes);
  end

  // DESIGN
  skf_pool_cfg_t cfg;
  skf_pool_load_t load;
  logic load_valid;
  logic hold;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] head;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] tail;
  skf_pool_event_t pool_event;
  logic rd_err;
  logic wr_err;
  logic idle;
  skf_alloc_req_t alloc_req;
  logic alloc_valid;
  logic alloc_ready;
  skf_alloc_rsp_t alloc_rsp;
  skf_free_req_t free_req;
  logic free_valid;
  logic free_ready;
  skf_free_write_t free_wr;
  logic free_wr_valid;
  logic [1:0] b_resp;
  logic b_valid;
  skf_axi_mst_ax_t ar;
  logic ar_valid;
  skf_axi_mst_r_t r;
  logic r_valid;

  skf_pool #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .load_i           (load),
      .load_valid_i     (load_valid),
      .hold_i           (hold),
      .head_o           (head),
      .tail_o           (tail),
      .event_o          (pool_event),
      .rd_err_o         (rd_err),
      .wr_err_o         (wr_err),
      .idle_o           (idle),
      .alloc_i          (alloc_req),
      .alloc_valid_i    (alloc_valid),
      .alloc_ready_o    (alloc_ready),
      .alloc_rsp_o      (alloc_rsp),
      .free_i           (free_req),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_wr_o        (free_wr),
      .free_wr_valid_o  (free_wr_valid),
      .free_wr_ready_i  (choice.wr_ready),
      .free_b_resp_i    (b_resp),
      .free_b_valid_i   (b_valid),
      .refill_ar_o      (ar),
      .refill_ar_valid_o(ar_valid),
      .refill_ar_ready_i(choice.ar_ready),
      .refill_r_i       (r),
      .refill_r_valid_i (r_valid)
  );

  assign hold = choice.hold;

  // POOL REGISTERS AND FRAME LOADS
  // The first cycle out of reset programs the rings, as software does before it sets compact. Later
  // loads come only while the unit is idle and no request is offered, as at the end of a drain.
  logic programmed_q;
  logic [POOL_PAGES_W-1:0] pages_q;
  logic first_load;
  logic later_load;
  ptr_t [Slots-1:0] first_tail;
  logic [Slots-1:0] reprogram;
  logic [Slots-1:0] tail_rewrite;

  assign first_load = rst_ni && !programmed_q;
  // A reprogrammed ring has RING_TAIL written back with its live value, as software recovers a held
  // tail when it appends no block, or, with Reprogram, only another ring register written. Without
  // either, later loads only drop the queues.
  assign reprogram = (Reprogram || Recover) ? (choice.load_ring & slot_on) : '0;
  assign tail_rewrite = (later_load && !Reprogram) ? reprogram : '0;
  assign later_load = rst_ni && programmed_q && choice.load && hold && idle && !alloc_valid &&
      !free_valid && (choice.load_pool || (reprogram != '0));
  assign load_valid = first_load || later_load;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_first_tail
    assign first_tail[slot] = load_choice.head[slot] +
        (load_choice.count[slot][PtrW-1] ? ptr_t'(Entries) : load_choice.count[slot]);
  end

  always_comb begin
    cfg = '0;
    cfg.pages = (first_load || (later_load && choice.load_pool)) ?
        POOL_PAGES_W'(load_choice.pages) : pages_q;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      cfg.ring[block_class].base = ring_beat(block_class);
    end
    for (int slot = 0; slot < Classes; slot++) begin
      cfg.ring[slot_class(slot)].size_log = RING_LOG_W'(RingLog);
    end
    if (!programmed_q && !first_load) cfg = '0;

    load = '0;
    load.pool = first_load || choice.load_pool;
    for (int slot = 0; slot < Classes; slot++) begin
      load.ring[slot_class(slot)] = first_load || reprogram[slot];
      load.head[slot_class(slot)] = first_load;
      load.tail[slot_class(slot)] = first_load || tail_rewrite[slot];
      load.head_value[slot_class(slot)] = RING_PTR_W'(load_choice.head[slot]);
      load.tail_value[slot_class(slot)] = first_load ? RING_PTR_W'(first_tail[slot]) :
          tail[slot_class(slot)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      programmed_q <= 1'b0;
      pages_q      <= '0;
    end else if (load_valid) begin
      programmed_q <= 1'b1;
      pages_q      <= cfg.pages;
    end
  end

  // ALLOCATION REQUESTS
  logic alloc_hold_q;
  skf_alloc_req_t alloc_held_q;
  logic alloc_fire;

  assign alloc_valid = programmed_q && (alloc_hold_q || choice.alloc_valid);
  assign alloc_req   = alloc_hold_q ? alloc_held_q : skf_alloc_req_t'(choice.min_class);
  assign alloc_fire  = alloc_valid && alloc_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_hold_q <= 1'b0;
      alloc_held_q <= '0;
    end else begin
      alloc_hold_q <= alloc_valid && !alloc_ready;
      alloc_held_q <= alloc_req;
    end
  end

  // WATCHED BLOCK
  // One block offset is watched. It is handed out, freed once while out, and is back only when
  // the tail has passed the entry that its free wrote with an OKAY response.
  logic x_slot_q;
  logic x_out_q;
  logic x_freeing_q;  // its free was taken, and it is not back yet
  logic x_okay_q;  // its free write returned OKAY
  logic x_returned_q;  // came back through a free at least once
  index_t x_entry_q;
  logic x_handout;
  logic x_back;
  skf_class_t x_class;
  offset_t other_offset;

  assign x_class = slot_class(int'(x_slot_q));
  assign x_handout = alloc_fire && alloc_rsp.ok && (alloc_rsp.block.offset == XOffset);
  assign other_offset = choice.free_bad ? BadOffset : GoodOffset;

  // FREE REQUESTS
  logic free_hold_q;
  skf_free_req_t free_held_q;
  skf_free_req_t free_new;
  logic free_fire;
  logic free_of_x;

  always_comb begin
    free_new = '0;
    free_new.kind = (choice.free_kind == 2'd3) ? FREE_OLD : skf_free_kind_e'(choice.free_kind);
    if (choice.free_x && x_out_q && !x_freeing_q) begin
      free_new.block.block_class = x_class;
      free_new.block.offset = XOffset;
    end else begin
      free_new.block.block_class = choice.free_class;
      free_new.block.offset = other_offset;
    end
  end

  assign free_valid = programmed_q && (free_hold_q || choice.free_valid);
  assign free_req   = free_hold_q ? free_held_q : free_new;
  assign free_fire  = free_valid && free_ready;
  assign free_of_x  = (free_req.block.offset == XOffset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_hold_q <= 1'b0;
      free_held_q <= '0;
    end else begin
      free_hold_q <= free_valid && !free_ready;
      free_held_q <= free_req;
    end
  end

  // RING MEMORY
  // Only whether an entry holds the watched block is kept. A failed write may or may not have
  // reached memory, and an entry keeps its value after it is handed out.
  logic [Slots-1:0][Entries-1:0] holds_x_q;
  logic [Slots-1:0][Entries-1:0] okay_q;  // written with OKAY since the tail last passed it
  logic [Slots-1:0][Entries-1:0] busy_q;  // taken by a free since the tail last passed it
  logic [Slots-1:0][Entries-1:0] retry_wait_q;  // first write failed, retry not yet sent
  logic [Slots-1:0][Entries-1:0] retried_q;

  // ring entry writes and their responses, in order
  logic [WriteDepth-1:0] write_slot_q;
  index_t [WriteDepth-1:0] write_index_q;
  logic [WriteDepth-1:0] write_x_q;
  logic [1:0] write_head_q;
  logic [1:0] write_tail_q;
  logic [WriteCountW-1:0] write_count_q;

  logic wr_fire;
  logic [Slots-1:0] wr_hit;
  logic wr_slot;
  index_t wr_index;
  logic wr_x;
  logic b_okay;
  logic b_slot;
  index_t b_index;
  logic b_x;

  assign wr_fire = free_wr_valid && choice.wr_ready;
  assign wr_index = free_wr.addr[BEAT_SHIFT-1:2];
  assign wr_x = (free_wr.offset == XOffset);

  for (genvar slot = 0; slot < Slots; slot++) begin : g_wr_hit
    assign wr_hit[slot] = slot_on[slot] && (free_wr.addr[ADDR_W-1:BEAT_SHIFT] == ring_beat(
        int'(slot_class(slot))
    ));
  end

  assign wr_slot = wr_hit[1];
  assign b_valid = choice.b_valid && (write_count_q != '0);
  assign b_resp = choice.b_resp[1] ? choice.b_resp : RESP_OKAY;
  assign b_okay = (b_resp == RESP_OKAY);
  assign b_slot = write_slot_q[write_head_q];
  assign b_index = write_index_q[write_head_q];
  assign b_x = write_x_q[write_head_q];

  // refill reads and their data, in order
  logic [Slots-1:0] read_slot_q;
  logic read_head_q;
  logic read_tail_q;
  logic [1:0] read_count_q;
  logic [Slots-1:0] read_out_q;  // a refill read of the ring is in flight

  logic ar_fire;
  logic [Slots-1:0] ar_hit;
  logic r_slot;

  assign ar_fire = ar_valid && choice.ar_ready;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_ar_hit
    assign ar_hit[slot] = slot_on[slot] && (ar.addr == {ring_beat(
        int'(slot_class(slot))
    ), BEAT_SHIFT'(0)});
  end

  assign r_valid = choice.r_valid && (read_count_q != '0);
  assign r_slot  = read_slot_q[read_head_q];

  always_comb begin
    r = '0;
    r.id = mst_id(ID_WRP, REFILL_READ_INDEX);
    r.resp = choice.r_error ? RESP_SLVERR : RESP_OKAY;
    r.last = 1'b1;
    for (int lane = 0; lane < Entries; lane++) begin
      r.data[32*lane+:32] = {4'hF, lane_bad_bits[lane] ? BadOffset : GoodOffset};
      if (holds_x_q[r_slot][lane]) r.data[32*lane+:32] = {4'h0, XOffset};
    end
  end

  // POINTERS SEEN AT THE PORTS
  ptr_t [Slots-1:0] head_now;
  ptr_t [Slots-1:0] tail_now;
  ptr_t [Slots-1:0] head_prev_q;
  ptr_t [Slots-1:0] tail_prev_q;
  logic head_load_q;
  logic [Slots-1:0] tail_load_q;
  logic [Slots-1:0] head_step;
  logic [Slots-1:0] tail_step;
  logic [Slots-1:0] high_bits_clear;
  ptr_t [Slots-1:0] free_entries;
  logic [Slots-1:0] wr_in_ring;  // the entry written lies between head and tail

  for (genvar slot = 0; slot < Slots; slot++) begin : g_pointers
    localparam int unsigned BlockClass = FirstClass + slot;
    assign head_now[slot] = head[BlockClass][PtrW-1:0];
    assign tail_now[slot] = tail[BlockClass][PtrW-1:0];
    assign high_bits_clear[slot] = (head[BlockClass][RING_PTR_W-1:PtrW] == '0) &&
        (tail[BlockClass][RING_PTR_W-1:PtrW] == '0);
    assign head_step[slot] = !head_load_q && (head_now[slot] != head_prev_q[slot]);
    assign tail_step[slot] = !tail_load_q[slot] && (tail_now[slot] != tail_prev_q[slot]);
    assign free_entries[slot] = tail_now[slot] - head_now[slot];
    assign wr_in_ring[slot] = in_ring(wr_index, head_now[slot], tail_now[slot]);
  end

  logic   x_slot_first;
  logic   x_placed;
  index_t x_entry_first;
  ptr_t   x_ring_first;  // entries of its first ring

  assign x_slot_first = (Classes > 1) && load_choice.x_slot;
  assign x_ring_first = first_tail[x_slot_first] - load_choice.head[x_slot_first];
  assign x_placed = load_choice.x_in && (PtrW'(load_choice.x_position) < x_ring_first);
  assign x_entry_first = load_choice.x_position + load_choice.head[x_slot_first][IndexW-1:0];

  assign x_back = x_okay_q && tail_step[x_slot_q] &&
      (tail_prev_q[x_slot_q][IndexW-1:0] == x_entry_q);

  // MODEL STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_slot_q      <= 1'b0;
      x_out_q       <= 1'b0;
      x_freeing_q   <= 1'b0;
      x_okay_q      <= 1'b0;
      x_returned_q  <= 1'b0;
      x_entry_q     <= '0;
      holds_x_q     <= '0;
      okay_q        <= '0;
      busy_q        <= '0;
      retry_wait_q  <= '0;
      retried_q     <= '0;
      write_slot_q  <= '0;
      write_index_q <= '0;
      write_x_q     <= '0;
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
      read_slot_q   <= '0;
      read_head_q   <= 1'b0;
      read_tail_q   <= 1'b0;
      read_count_q  <= '0;
      read_out_q    <= '0;
      head_prev_q   <= '0;
      tail_prev_q   <= '0;
      head_load_q   <= 1'b1;
      tail_load_q   <= '1;
    end else begin
      head_prev_q <= head_now;
      tail_prev_q <= tail_now;
      head_load_q <= first_load;
      tail_load_q <= {Slots{first_load}} | tail_rewrite;

      // first programming: the watched block lies in one ring entry, or is out, or neither
      if (first_load) begin
        x_slot_q <= x_slot_first;
        for (int slot = 0; slot < Slots; slot++) begin
          for (int entry = 0; entry < Entries; entry++) begin
            holds_x_q[slot][entry] <= load_choice.stale[slot][entry] &&
                !in_ring(IndexW'(entry), load_choice.head[slot], first_tail[slot]);
          end
        end
        if (x_placed) holds_x_q[x_slot_first][x_entry_first] <= 1'b1;
        else x_out_q <= load_choice.x_out;
      end

      // watched block
      if (x_handout) x_out_q <= 1'b1;
      if (free_fire && free_of_x) x_freeing_q <= 1'b1;
      if (b_valid && b_okay && b_x) begin
        x_okay_q  <= 1'b1;
        x_entry_q <= b_index;
      end
      if (x_back) begin
        x_returned_q <= 1'b1;
        x_out_q      <= 1'b0;
        x_freeing_q  <= 1'b0;
        x_okay_q     <= 1'b0;
      end

      // entry writes
      if (wr_fire) begin
        write_slot_q[write_tail_q]  <= wr_slot;
        write_index_q[write_tail_q] <= wr_index;
        write_x_q[write_tail_q]     <= wr_x;
        write_tail_q                <= write_tail_q + 1'b1;
        if (retry_wait_q[wr_slot][wr_index]) begin
          retry_wait_q[wr_slot][wr_index] <= 1'b0;
          retried_q[wr_slot][wr_index]    <= 1'b1;
        end else begin
          busy_q[wr_slot][wr_index]    <= 1'b1;
          retried_q[wr_slot][wr_index] <= 1'b0;
        end
      end
      if (b_valid) begin
        write_head_q <= write_head_q + 1'b1;
        if (b_okay || choice.b_lands) holds_x_q[b_slot][b_index] <= b_x;
        if (b_okay) okay_q[b_slot][b_index] <= 1'b1;
        else if (retried_q[b_slot][b_index]) busy_q[b_slot][b_index] <= 1'b0;
        else retry_wait_q[b_slot][b_index] <= 1'b1;
      end
      write_count_q <= write_count_q + WriteCountW'(wr_fire) - WriteCountW'(b_valid);

      // the tail passes an entry
      for (int slot = 0; slot < Slots; slot++) begin
        if (tail_step[slot]) begin
          okay_q[slot][tail_prev_q[slot][IndexW-1:0]] <= 1'b0;
          busy_q[slot][tail_prev_q[slot][IndexW-1:0]] <= 1'b0;
        end
      end

      // Entries past a rewritten tail held frees that leaked, and the watched block, if among
      // them, is not back.
      for (int slot = 0; slot < Slots; slot++) begin
        if (tail_rewrite[slot]) begin
          okay_q[slot]       <= '0;
          busy_q[slot]       <= '0;
          retry_wait_q[slot] <= '0;
          retried_q[slot]    <= '0;
          if (x_slot_q == slot[0]) x_okay_q <= 1'b0;
        end
      end

      // refill reads
      if (ar_fire) begin
        read_slot_q[read_tail_q] <= ar_hit[1];
        read_tail_q <= !read_tail_q;
        read_out_q[ar_hit[1]] <= 1'b1;
      end
      if (r_valid) begin
        read_head_q <= !read_head_q;
        read_out_q[r_slot] <= 1'b0;
      end
      read_count_q <= read_count_q + 2'(ar_fire) - 2'(r_valid);
    end
  end

  // DESIGN STATE
  // The refill reach, the issue pointer and the free trackers are read inside the unit, because
  // the ports do not show which entries of a beat a refill keeps or where a free will write.
  logic [Slots-1:0] refill_inside;
  logic [Slots-1:0] retry_inside;
  logic [Slots-1:0] issue_not_full;
  logic [Slots-1:0] issue_order;
  logic flights_distinct;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_design
    localparam int unsigned BlockClass = FirstClass + slot;
    ptr_t refill_from;
    ptr_t retry_from;
    ptr_t issued;

    assign refill_from = u_dut.refill_q[BlockClass][PtrW-1:0] - head_now[slot];
    assign retry_from = u_dut.start_q[BlockClass][PtrW-1:0] - head_now[slot];
    assign issued = u_dut.issue[BlockClass][PtrW-1:0] - head_now[slot];
    assign refill_inside[slot] = !u_dut.issue_new[BlockClass] ||
        ((PtrW + 1)'(refill_from) + (PtrW + 1)'(u_dut.take_q[BlockClass]) <=
         (PtrW + 1)'(free_entries[slot]));
    assign retry_inside[slot] =
        !(u_dut.ar_load && u_dut.select_retry && u_dut.select[BlockClass]) ||
        ((PtrW + 1)'(retry_from) + (PtrW + 1)'(u_dut.size_q[BlockClass]) <=
         (PtrW + 1)'(free_entries[slot]));
    assign issue_not_full[slot] =
        !(u_dut.u_free.request_issue && (u_dut.u_free.request_class == CLASS_W'(BlockClass))) ||
        (issued != ptr_t'(Entries));
    assign issue_order[slot] = (free_entries[slot] <= issued) && (issued <= ptr_t'(Entries)) &&
        (u_dut.issue[BlockClass][RING_PTR_W-1:PtrW] == '0);
  end

  assign flights_distinct = !(u_dut.u_free.flight_valid_q == 2'b11) ||
      (u_dut.u_free.flight_q[0].block_class != u_dut.u_free.flight_q[1].block_class) ||
      (u_dut.u_free.flight_q[0].ptr != u_dut.u_free.flight_q[1].ptr);

  // CHECKS
  logic no_double_handout;
  logic [Slots-1:0] tail_over_okay;
  logic [Slots-1:0] head_below_tail;
  logic write_outside_ring;
  logic write_distinct;
  logic write_addressed;
  logic x_write_own_ring;
  logic read_addressed;
  logic alloc_response;
  logic idle_quiet;
  logic wr_wait_q;
  skf_free_write_t wr_prev_q;
  logic ar_wait_q;
  skf_axi_mst_ax_t ar_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q <= 1'b0;
      wr_prev_q <= '0;
      ar_wait_q <= 1'b0;
      ar_prev_q <= '0;
    end else begin
      wr_wait_q <= free_wr_valid && !choice.wr_ready;
      wr_prev_q <= free_wr;
      ar_wait_q <= ar_valid && !choice.ar_ready;
      ar_prev_q <= ar;
    end
  end

  assign no_double_handout = !x_handout || !x_out_q;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_checks
    assign tail_over_okay[slot] = !tail_step[slot] ||
        ((tail_now[slot] == tail_prev_q[slot] + 1'b1) &&
         okay_q[slot][tail_prev_q[slot][IndexW-1:0]]);
    assign head_below_tail[slot] = high_bits_clear[slot] &&
        (free_entries[slot] <= ptr_t'(Entries)) &&
        (!head_step[slot] || ((head_now[slot] == head_prev_q[slot] + 1'b1) &&
                              (head_prev_q[slot] != tail_prev_q[slot])));
  end

  assign write_outside_ring = !wr_fire || !wr_in_ring[wr_slot];
  assign write_distinct = !wr_fire || retry_wait_q[wr_slot][wr_index] || !busy_q[wr_slot][wr_index];
  assign write_addressed = !wr_fire || ((wr_hit != '0) && (free_wr.addr[1:0] == '0));
  assign x_write_own_ring = !wr_fire || !wr_x || (wr_slot == x_slot_q);
  assign read_addressed = !ar_fire ||
      ((ar_hit != '0) && !read_out_q[ar_hit[1]] && (ar.len == '0) &&
       (ar.id == mst_id(
      ID_WRP, REFILL_READ_INDEX
  )));
  assign alloc_response = !alloc_ready || (alloc_valid &&
      (!alloc_rsp.ok || ((alloc_rsp.block.block_class >= alloc_req.min_class) &&
                         (alloc_rsp.block.block_class >= CLASS_W'(FirstClass)) &&
                         (alloc_rsp.block.block_class < CLASS_W'(FirstClass + Classes)) &&
                         !block_fault(
      alloc_rsp.block, pages_q
  ) && (!x_handout || (alloc_rsp.block.block_class == x_class)))));
  assign idle_quiet = !idle || ((write_count_q == '0) && (read_count_q == '0) && !ar_valid &&
                                !free_wr_valid && (retry_wait_q == '0));

  // PROOF PROPERTIES
  f_no_double_handout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) no_double_handout);
  f_tail_over_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_over_okay == '1);
  f_refill_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refill_inside == '1 && retry_inside == '1);
  f_full_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_not_full == '1 && write_outside_ring);
  f_write_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_distinct && flights_distinct);
  f_head_below_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_below_tail == '1 && issue_order == '1);
  f_write_addressed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_addressed && x_write_own_ring &&
                   write_count_q <= WriteCountW'(NumFrees));
  f_read_addressed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_addressed);
  f_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !wr_wait_q || (free_wr_valid && free_wr == wr_prev_q));
  f_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ar_wait_q || (ar_valid && ar == ar_prev_q));
  f_alloc_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_response);
  f_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_quiet);

`ifdef FV_REACH
  // The bounded depth reaches a hand-out of the watched block after its free came back through
  // the ring, and a free written again after an error.
  f_x_handed_again :
  cover property (@(posedge clk_i) disable iff (!rst_ni) x_handout && x_returned_q);
  f_free_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  wr_fire && retry_wait_q[wr_slot][wr_index]);
`endif

`ifndef SKF_NO_ASSERT
  // CONCURRENT ASSERTIONS
  a_no_double_handout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_handout |-> !x_out_q);
  for (genvar slot = 0; slot < Classes; slot++) begin : g_slot_assertions
    a_tail_over_okay :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
        tail_now[slot]
    ) && !tail_load_q[slot] |-> tail_now[slot] == $past(
        tail_now[slot]
    ) + 1'b1 && okay_q[slot][$past(
        tail_now[slot][IndexW-1:0]
    )]);
    a_refill_inside :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     refill_inside[slot] && retry_inside[slot]);
    a_full_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     u_dut.u_free.request_issue &&
                     u_dut.u_free.request_class == slot_class(
        slot
    ) |-> u_dut.issue[slot_class(
        slot
    )][PtrW-1:0] - head_now[slot] != ptr_t'(Entries));
    a_head_below_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     high_bits_clear[slot] && free_entries[slot] <= ptr_t'(Entries) &&
                     issue_order[slot]);
    a_head_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
        head_now[slot]
    ) && !head_load_q |-> head_now[slot] == $past(
        head_now[slot]
    ) + 1'b1 && $past(
        head_now[slot] != tail_now[slot]
    ));
  end
  a_write_outside_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_fire |-> !wr_in_ring[wr_slot]);
  a_write_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire && !retry_wait_q[wr_slot][wr_index] |-> !busy_q[wr_slot][wr_index]);
  a_flights_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u_dut.u_free.flight_valid_q == 2'b11 &&
                   u_dut.u_free.flight_q[0].block_class == u_dut.u_free.flight_q[1].block_class |->
                   u_dut.u_free.flight_q[0].ptr != u_dut.u_free.flight_q[1].ptr);
  a_write_addressed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire |-> wr_hit != '0 && free_wr.addr[1:0] == '0 &&
                   (!wr_x || wr_slot == x_slot_q));
  a_write_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_count_q <= WriteCountW'(NumFrees));
  a_read_addressed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_fire |-> ar_hit != '0 && !read_out_q[ar_hit[1]] && ar.len == '0 &&
                   ar.id == mst_id(
      ID_WRP, REFILL_READ_INDEX
  ));
  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_wr_valid && !choice.wr_ready |=> free_wr_valid && $stable(
      free_wr
  ));
  a_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid && !choice.ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_alloc_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ready |-> alloc_response);
  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   idle |-> write_count_q == '0 && read_count_q == '0 && !ar_valid &&
                   !free_wr_valid && retry_wait_q == '0);

  // stimulus reaches the interesting cases
  c_x_handed_again :
  cover property (@(posedge clk_i) disable iff (!rst_ni) x_handout && x_returned_q);
  c_free_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  wr_fire && retry_wait_q[wr_slot][wr_index]);
  c_load_in_use :
  cover property (@(posedge clk_i) disable iff (!rst_ni) later_load && x_out_q);
`endif

`ifndef FORMAL
  // STIMULUS REACH
  always @(posedge clk_i) begin
    if (rst_ni && alloc_fire && alloc_rsp.ok) handouts <= handouts + 1;
    if (rst_ni && x_handout) x_handouts <= x_handouts + 1;
    if (rst_ni && b_valid && b_okay) frees_okay <= frees_okay + 1;
    if (rst_ni && later_load) loads <= loads + 1;
    if (rst_ni) blocks_out <= blocks_out + int'(alloc_fire && alloc_rsp.ok) - int'(free_fire);
  end
`endif

endmodule

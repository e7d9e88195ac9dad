// Body pool: per-class prefetch queues, ring refill reads, block allocation and frees.
module skf_pool #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input skf_pkg::skf_pool_cfg_t cfg_i,
    input skf_pkg::skf_pool_load_t load_i,
    input logic load_valid_i,
    input logic hold_i,
    output logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] head_o,
    output logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] tail_o,
    output skf_pkg::skf_pool_event_t event_o,
    output logic rd_err_o,
    output logic wr_err_o,
    output logic idle_o,
    // allocation
    input skf_pkg::skf_alloc_req_t alloc_i,
    input logic alloc_valid_i,
    output logic alloc_ready_o,
    output skf_pkg::skf_alloc_rsp_t alloc_rsp_o,
    // frees
    input skf_pkg::skf_free_req_t free_i,
    input logic free_valid_i,
    output logic free_ready_o,
    output skf_pkg::skf_free_write_t free_wr_o,
    output logic free_wr_valid_o,
    input logic free_wr_ready_i,
    input logic [1:0] free_b_resp_i,
    input logic free_b_valid_i,
    // ring refill reads
    output skf_pkg::skf_axi_mst_ax_t refill_ar_o,
    output logic refill_ar_valid_o,
    input logic refill_ar_ready_i,
    input skf_pkg::skf_axi_mst_r_t refill_r_i,
    input logic refill_r_valid_i
);

  import skf_pkg::*;

  localparam int unsigned QueueDepth = cfg_field(Cfg, CfgPoolQueue);
  localparam int unsigned SlotW = $clog2(QueueDepth);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned BeatW = $clog2(RING_BEAT_ENTRIES);
  localparam int unsigned TakeW = BeatW + 1;
  // A refill that stops short of its beat end is issued only when the queue runs this low.
  localparam int unsigned LowWater = RING_BEAT_ENTRIES / 2;

  typedef logic [RING_PTR_W-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [TakeW-1:0] take_t;

  // CLASS STATE
  // The queue of a class holds ring entries head to refill - 1, each in the slot given by the low
  // bits of its pointer, so a refill beat lands in place and allocation pops the head slot.
  logic [NUM_CLASSES-1:0] ring_on_q;
  ptr_t [NUM_CLASSES-1:0] ptr_mask_q;
  logic [NUM_CLASSES-1:0][ADDR_W-1:BEAT_SHIFT] ring_base;
  ptr_t [NUM_CLASSES-1:0] head_q;
  ptr_t [NUM_CLASSES-1:0] refill_q;
  ptr_t [NUM_CLASSES-1:0] tail;
  ptr_t [NUM_CLASSES-1:0] issue;
  count_t [NUM_CLASSES-1:0] count_q;  // entries from head to refill, read or on their way

  // refill of each class, at most one in flight
  logic [NUM_CLASSES-1:0] pending_q;  // issued or waiting for its retry
  logic [NUM_CLASSES-1:0] retry_q;  // first read failed, second not yet issued
  logic [NUM_CLASSES-1:0] second_q;  // the read in flight is the retry
  logic [NUM_CLASSES-1:0] stale_q;  // queue dropped while the read was in flight
  logic [NUM_CLASSES-1:0] broken_q;  // last refill failed twice, no prefetch until one passes
  ptr_t [NUM_CLASSES-1:0] start_q;
  take_t [NUM_CLASSES-1:0] size_q;

  // registered refill reach, see REFILL REACH
  take_t [NUM_CLASSES-1:0] take_q;
  logic [NUM_CLASSES-1:0] reach_end_q;
  logic [NUM_CLASSES-1:0] fresh_q;
  logic [NUM_CLASSES-1:0] nonempty_q;

  // queue fronts
  logic [NUM_CLASSES-1:0] front_valid;
  logic [NUM_CLASSES-1:0] front_good;
  logic [NUM_CLASSES-1:0] discard;
  logic [BLOCK_OFS_W-1:0] front_offset[NUM_CLASSES];

  // Blocks are handed out as offsets, so the pool base page is not read here.
  // verilator lint_off UNUSEDSIGNAL
  skf_pool_cfg_t pool_cfg;
  // verilator lint_on UNUSEDSIGNAL

  assign pool_cfg = cfg_i;

  // FRAME LOAD
  // A FRAME that applied POOL_BASE or POOL_PAGES drops every queue, since its entries were checked
  // against the old pool, and any load takes back a decision not yet handed out.
  logic [NUM_CLASSES-1:0] drop;
  logic cancel;

  assign drop   = load_valid_i ? (load_i.ring | {NUM_CLASSES{load_i.pool}}) : '0;
  assign cancel = load_valid_i;

  // ALLOCATION
  // The request is registered, the decision is taken from registers in the next cycle and
  // registered again, and alloc_ready_o is raised from it. Waiting re-decides every cycle.
  logic request_valid_q;
  logic [NUM_CLASSES-1:0] request_classes_q;  // min_class and every larger class
  logic [NUM_CLASSES-1:0] tried_q;  // refill failed twice during this allocation
  logic [NUM_CLASSES-1:0] wait_q;  // class the last decision waited on
  logic decided_q;
  logic decided_ok_q;
  logic [NUM_CLASSES-1:0] decided_class_q;
  skf_block_t decided_block_q;

  logic [NUM_CLASSES-1:0] candidates;
  logic [NUM_CLASSES-1:0] pick;
  logic pick_serve;
  logic pick_fail;
  logic pick_wait;
  skf_block_t pick_block;
  logic alloc_fire;
  logic [NUM_CLASSES-1:0] pop;

  function automatic logic [NUM_CLASSES-1:0] classes_from(skf_class_t min_class);
    logic [NUM_CLASSES-1:0] classes;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      classes[block_class] = (CLASS_W'(block_class) >= min_class);
    end
    return classes;
  endfunction

  assign candidates = request_classes_q & nonempty_q & ~tried_q;
  assign pick = candidates & (~candidates + 1'b1);
  assign pick_serve = ((pick & front_good) != '0);
  assign pick_fail = (candidates == '0);
  assign pick_wait = !pick_serve && !pick_fail;

  always_comb begin
    pick_block = '0;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      if (pick[block_class]) begin
        pick_block.block_class = CLASS_W'(block_class);
        pick_block.offset = front_offset[block_class];
      end
    end
  end

  assign alloc_ready_o = decided_q && !cancel;
  assign alloc_rsp_o.ok = decided_ok_q;
  assign alloc_rsp_o.block = decided_block_q;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign pop = (alloc_fire && decided_ok_q) ? decided_class_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q   <= 1'b0;
      request_classes_q <= '0;
      decided_q         <= 1'b0;
      decided_ok_q      <= 1'b0;
      decided_class_q   <= '0;
      decided_block_q   <= '0;
      wait_q            <= '0;
    end else begin
      if (alloc_fire) begin
        request_valid_q <= 1'b0;
        decided_q       <= 1'b0;
        wait_q          <= '0;
      end else if (cancel) begin
        decided_q <= 1'b0;
        wait_q    <= '0;
      end else if (request_valid_q && !decided_q) begin
        decided_q       <= !pick_wait;
        decided_ok_q    <= pick_serve;
        decided_class_q <= pick_serve ? pick : '0;
        decided_block_q <= pick_serve ? pick_block : '0;
        wait_q          <= pick_wait ? pick : '0;
      end else if (!request_valid_q && alloc_valid_i) begin
        request_valid_q   <= 1'b1;
        request_classes_q <= classes_from(alloc_i.min_class);
      end
    end
  end

  // REFILL PICK
  // A retry goes first, then the refill that a waiting allocation needs, then prefetches, which
  // take turns over the classes. Only the first two are issued while hold_i is high.
  logic [NUM_CLASSES-1:0] want_new;
  logic [NUM_CLASSES-1:0] want_retry;
  logic [NUM_CLASSES-1:0] want_demand;
  logic [NUM_CLASSES-1:0] select_first;
  logic [NUM_CLASSES-1:0] prefetch_grant;
  logic prefetch_go;
  logic [NUM_CLASSES-1:0] select;
  logic select_retry;
  logic ar_free;
  logic ar_load;
  logic pick_valid_q;
  logic pick_move;
  logic [NUM_CLASSES-1:0] issue_new;

  // A FRAME load comes only while the pool is idle and held, when no refill is wanted, so the load
  // stays off the AR select path (a_load_no_refill).
  assign want_retry = retry_q;
  assign select_retry = (want_retry != '0);
  assign select_first = select_retry ? want_retry : want_demand;
  assign select = (select_first != '0) ? (select_first & (~select_first + 1'b1)) : prefetch_grant;
  assign ar_free = !pick_valid_q || pick_move;
  assign prefetch_go = ar_free && (select_first == '0);

  skf_rr_arb #(
      .NumReq(NUM_CLASSES)
  ) u_prefetch_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (want_new),
      .accept_i     (prefetch_go),
      .grant_o      (prefetch_grant),
      .grant_index_o(),
      .valid_o      ()
  );
  assign ar_load   = ar_free && (select != '0);
  assign issue_new = (ar_load && !select_retry) ? select : '0;

  // AR REGISTERS
  // The class pick is registered with its ring base and beat, and the address is added in the next
  // cycle, because the pick over ten classes and the 35-bit add do not fit one cycle together.
  skf_axi_mst_ax_t ar_q;
  logic ar_valid_q;
  skf_class_t ar_class_q;
  skf_class_t pick_class_q;
  logic [ADDR_W-1:BEAT_SHIFT] pick_base_q;
  logic [RING_LOG_MAX-1:BeatW] pick_beat_q;
  skf_class_t select_index;
  ptr_t select_ptr;
  ptr_t select_mask;
  logic [ADDR_W-1:BEAT_SHIFT] select_base;
  logic [RING_LOG_MAX-1:BeatW] select_beat;  // ring beat of the first entry

  always_comb begin
    select_index = '0;
    select_ptr   = '0;
    select_mask  = '0;
    select_base  = '0;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      if (select[block_class]) begin
        select_index = CLASS_W'(block_class);
        select_ptr   = select_retry ? start_q[block_class] : refill_q[block_class];
        select_mask  = ptr_mask_q[block_class];
        select_base  = ring_base[block_class];
      end
    end
  end

  assign select_beat = (RING_LOG_MAX - BeatW)'((select_ptr & (select_mask >> 1)) >> BeatW);

  assign pick_move = !ar_valid_q || refill_ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_class_q <= '0;
      pick_base_q  <= '0;
      pick_beat_q  <= '0;
    end else begin
      pick_valid_q <= ar_load || (pick_valid_q && !pick_move);
      if (ar_load) begin
        pick_class_q <= select_index;
        pick_base_q  <= select_base;
        pick_beat_q  <= select_beat;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_class_q <= '0;
    end else if (pick_valid_q && pick_move) begin
      ar_valid_q <= 1'b1;
      ar_class_q <= pick_class_q;
      ar_q.id <= mst_id(ID_WRP, REFILL_READ_INDEX);
      ar_q.addr <= {pick_base_q + (ADDR_W - BEAT_SHIFT)'(pick_beat_q), BEAT_SHIFT'(0)};
      ar_q.len <= '0;
      ar_q.size <= 3'(BEAT_SHIFT);
      ar_q.burst <= BURST_INCR;
      ar_q.lock <= 1'b0;
      ar_q.cache <= 4'h3;
      ar_q.prot <= '0;
      ar_q.qos <= '0;
    end else if (refill_ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign refill_ar_o = ar_q;
  assign refill_ar_valid_o = ar_valid_q;

  // REFILL RETURN
  // Refills share one ID, so their data returns in issue order.
  logic [CLASS_W-1:0] r_class;
  logic r_class_valid;
  logic r_error;
  // bits 31:28 of each entry are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic [DATA_W-1:0] r_data;
  // verilator lint_on UNUSEDSIGNAL
  logic [RING_BEAT_ENTRIES-1:0][BLOCK_OFS_W-1:0] r_offset;
  logic [RING_BEAT_ENTRIES-1:0] r_bad;
  logic [SlotW-1:0] r_start;
  take_t r_size;
  logic [SlotW-BeatW-1:0] r_half;  // queue half that the beat lands in
  logic [BeatW:0] r_first;
  logic [BeatW:0] r_end;

  skf_fifo #(
      .data_t(logic [CLASS_W-1:0]),
      .Depth (NUM_CLASSES)
  ) u_refill_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (ar_class_q),
      .in_valid_i (ar_valid_q && refill_ar_ready_i),
      .in_ready_o (),
      .out_data_o (r_class),
      .out_valid_o(r_class_valid),
      .out_ready_i(refill_r_valid_i),
      .count_o    ()
  );

  // A refill beat is routed by the order queue, so its ID is not looked at.
  // verilator lint_off UNUSEDSIGNAL
  skf_axi_mst_r_t r_beat;
  // verilator lint_on UNUSEDSIGNAL

  assign r_beat  = refill_r_i;
  assign r_error = r_beat.resp[1];
  assign r_data  = r_beat.data;

  always_comb begin
    r_start = '0;
    r_size  = '0;
    for (int block_class = 0; block_class < NUM_CLASSES; block_class++) begin
      if (r_class == CLASS_W'(block_class)) begin
        r_start = SlotW'(start_q[block_class]);
        r_size  = size_q[block_class];
      end
    end
  end

  assign r_half  = r_start[SlotW-1:BeatW];
  assign r_first = {1'b0, r_start[BeatW-1:0]};
  assign r_end   = r_first + r_size;

  // Each entry is checked against the pool as it lands and is kept with a bad flag, so the head
  // steps over it in ring order.
  for (genvar lane = 0; lane < RING_BEAT_ENTRIES; lane++) begin : g_lane
    assign r_offset[lane] = r_data[RING_ENTRY_BYTES*8*lane+:BLOCK_OFS_W];
    assign r_bad[lane] = block_fault({r_class, r_offset[lane]}, pool_cfg.pages);
  end

  // PER CLASS
  logic [NUM_CLASSES-1:0] jump;

  for (genvar block_class = 0; block_class < NUM_CLASSES; block_class++) begin : g_class
    logic [QueueDepth-1:0] slot_valid_q;
    logic [QueueDepth-1:0] slot_bad_q;
    logic [BLOCK_OFS_W-1:0] slot_offset_q[QueueDepth];
    logic [SlotW-1:0] front_slot;
    logic [QueueDepth-1:0] fill;
    logic r_hit;
    logic r_fill;
    logic r_retry;
    logic r_give_up;
    logic room;
    logic eligible;
    ptr_t head_next;
    count_t count_next;

    // geometry
    logic [RING_LOG_W-1:0] size_log;

    // The ring size changes only at a FRAME load, when the pool is idle, so its decode is
    // registered to keep it off the allocation and refill paths.
    assign size_log = pool_cfg.ring[block_class].size_log;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_on_q[block_class]  <= 1'b0;
        ptr_mask_q[block_class] <= '0;
      end else begin
        ring_on_q[block_class] <= (size_log >= RING_LOG_W'(RING_LOG_MIN)) &&
            (size_log <= RING_LOG_W'(RING_LOG_MAX));
        ptr_mask_q[block_class] <= ring_ptr_mask(size_log);
      end
    end
    assign ring_base[block_class] = pool_cfg.ring[block_class].base;

    // queue front
    assign front_slot = head_q[block_class][SlotW-1:0];
    assign front_valid[block_class] = (count_q[block_class] != '0) && slot_valid_q[front_slot];
    assign front_good[block_class] = front_valid[block_class] && !slot_bad_q[front_slot];
    assign discard[block_class] = front_valid[block_class] && slot_bad_q[front_slot];
    assign front_offset[block_class] = slot_offset_q[front_slot];

    // refill wanted
    assign room = ({1'b0, count_q[block_class]} + (CountW + 1)'(take_q[block_class])) <=
        (CountW + 1)'(QueueDepth);
    assign eligible = ring_on_q[block_class] && !pending_q[block_class] && fresh_q[block_class] &&
        (take_q[block_class] != '0) && room;
    assign want_demand[block_class] = eligible && wait_q[block_class] &&
        (count_q[block_class] == '0);
    assign want_new[block_class] = eligible && !hold_i && !broken_q[block_class] &&
        (reach_end_q[block_class] || (count_q[block_class] <= CountW'(LowWater)));

    // refill return
    assign r_hit = refill_r_valid_i && (r_class == CLASS_W'(block_class));
    assign r_fill = r_hit && !stale_q[block_class] && !r_error;
    assign r_retry = r_hit && !stale_q[block_class] && r_error && !second_q[block_class];
    assign r_give_up = r_hit && !stale_q[block_class] && r_error && second_q[block_class];

    for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_slot
      localparam int unsigned Lane = slot % RING_BEAT_ENTRIES;
      localparam int unsigned Half = slot / RING_BEAT_ENTRIES;

      assign fill[slot] = r_fill && (r_half == (SlotW - BeatW)'(Half)) &&
          ((BeatW + 1)'(Lane) >= r_first) && ((BeatW + 1)'(Lane) < r_end);
    end

    // next head and count
    always_comb begin
      head_next  = head_q[block_class];
      count_next = count_q[block_class];
      if (pop[block_class] || discard[block_class]) begin
        head_next  = (head_q[block_class] + 1'b1) & ptr_mask_q[block_class];
        count_next = count_next - 1'b1;
      end
      if (load_valid_i && load_i.head[block_class]) head_next = load_i.head_value[block_class];
      if (issue_new[block_class]) count_next = count_next + CountW'(take_q[block_class]);
      if (r_give_up) count_next = count_next - CountW'(size_q[block_class]);
      if (drop[block_class]) count_next = '0;
    end

    assign jump[block_class] = issue_new[block_class] || r_give_up || drop[block_class] ||
        (load_valid_i && (load_i.head[block_class] || load_i.tail[block_class]));

    // queue and refill state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[block_class]    <= '0;
        refill_q[block_class]  <= '0;
        count_q[block_class]   <= '0;
        slot_valid_q           <= '0;
        slot_bad_q             <= '0;
        pending_q[block_class] <= 1'b0;
        retry_q[block_class]   <= 1'b0;
        second_q[block_class]  <= 1'b0;
        stale_q[block_class]   <= 1'b0;
        broken_q[block_class]  <= 1'b0;
        start_q[block_class]   <= '0;
        size_q[block_class]    <= '0;
        tried_q[block_class]   <= 1'b0;
      end else begin
        head_q[block_class]  <= head_next;
        count_q[block_class] <= count_next;

        if (pop[block_class] || discard[block_class]) slot_valid_q[front_slot] <= 1'b0;
        for (int slot = 0; slot < QueueDepth; slot++) begin
          if (fill[slot]) begin
            slot_valid_q[slot] <= 1'b1;
            slot_bad_q[slot]   <= r_bad[slot%RING_BEAT_ENTRIES];
          end
        end

        if (issue_new[block_class]) begin
          pending_q[block_class] <= 1'b1;
          second_q[block_class] <= 1'b0;
          start_q[block_class] <= refill_q[block_class];
          size_q[block_class] <= take_q[block_class];
          refill_q[block_class] <= (refill_q[block_class] + RING_PTR_W'(take_q[block_class])) &
              ptr_mask_q[block_class];
        end
        if (ar_load && select_retry && select[block_class]) begin
          retry_q[block_class]  <= 1'b0;
          second_q[block_class] <= 1'b1;
        end

        if (r_hit && stale_q[block_class]) begin
          pending_q[block_class] <= 1'b0;
          stale_q[block_class]   <= 1'b0;
        end
        if (r_fill) begin
          pending_q[block_class] <= 1'b0;
          broken_q[block_class]  <= 1'b0;
        end
        if (r_retry) retry_q[block_class] <= 1'b1;
        // The entries reserved for the read are given back, and the refill starts over later.
        if (r_give_up) begin
          pending_q[block_class] <= 1'b0;
          broken_q[block_class]  <= 1'b1;
          refill_q[block_class]  <= start_q[block_class];
        end

        if (alloc_fire) tried_q[block_class] <= 1'b0;
        else if (r_give_up && request_valid_q && wait_q[block_class]) begin
          tried_q[block_class] <= 1'b1;
        end

        // A dropped queue restarts at the head. A read still in flight is marked stale, and a
        // retry not yet issued is forgotten.
        if (drop[block_class]) begin
          slot_valid_q <= '0;
          refill_q[block_class] <= head_next;
          broken_q[block_class] <= 1'b0;
          retry_q[block_class] <= 1'b0;
          if (retry_q[block_class] || r_hit) pending_q[block_class] <= 1'b0;
          else if (pending_q[block_class]) stale_q[block_class] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (fill[slot]) slot_offset_q[slot] <= r_offset[slot%RING_BEAT_ENTRIES];
      end
    end

    // REFILL REACH
    // The entries a refill can take (up to the tail, within one ring beat) are registered. The
    // value is used only when the refill pointer and the tail did not jump in the cycle before,
    // and a tail that only grew makes it an underestimate.
    ptr_t  available;
    take_t to_beat_end;

    assign available   = (tail[block_class] - refill_q[block_class]) & ptr_mask_q[block_class];
    assign to_beat_end = TakeW'(RING_BEAT_ENTRIES) - TakeW'(refill_q[block_class][BeatW-1:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        take_q[block_class]      <= '0;
        reach_end_q[block_class] <= 1'b0;
        fresh_q[block_class]     <= 1'b0;
        nonempty_q[block_class]  <= 1'b0;
      end else begin
        if (available >= RING_PTR_W'(to_beat_end)) begin
          take_q[block_class] <= to_beat_end;
          reach_end_q[block_class] <= 1'b1;
        end else begin
          take_q[block_class] <= TakeW'(available);
          reach_end_q[block_class] <= 1'b0;
        end
        fresh_q[block_class] <= !jump[block_class];
        nonempty_q[block_class] <= ring_on_q[block_class] &&
            (((head_q[block_class] ^ tail[block_class]) & ptr_mask_q[block_class]) != '0);
      end
    end
  end

  assign head_o = head_q;
  assign tail_o = tail;

  // FREES
  logic free_err;
  logic [LEAK_INC_W-1:0] free_leak;
  logic free_idle;

  skf_pool_free #(
      .Cfg(Cfg)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_i         (pool_cfg.ring),
      .ptr_mask_i     (ptr_mask_q),
      .load_ring_i    (load_valid_i ? load_i.ring : '0),
      .load_tail_i    (load_valid_i ? load_i.tail : '0),
      .load_value_i   (load_i.tail_value),
      .head_i         (head_q),
      .tail_o         (tail),
      .issue_o        (issue),
      .err_o          (free_err),
      .leak_o         (free_leak),
      .wr_err_o       (wr_err_o),
      .idle_o         (free_idle),
      .free_i         (free_i),
      .free_valid_i   (free_valid_i),
      .free_ready_o   (free_ready_o),
      .free_wr_o      (free_wr_o),
      .free_wr_valid_o(free_wr_valid_o),
      .free_wr_ready_i(free_wr_ready_i),
      .free_b_resp_i  (free_b_resp_i),
      .free_b_valid_i (free_b_valid_i)
  );

  // EVENTS AND STATUS
  logic discard_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_err_q <= 1'b0;
      rd_err_o      <= 1'b0;
    end else begin
      discard_err_q <= (discard != '0);
      rd_err_o      <= refill_r_valid_i && r_error;
    end
  end

  assign event_o.err = discard_err_q || free_err;
  assign event_o.leak = free_leak;
  // A wanted refill and a bad entry still to discard keep the pool busy, so that the head does not
  // move after IDLE.
  assign idle_o = free_idle && !pick_valid_q && !ar_valid_q && (pending_q == '0) &&
      (want_new == '0) && (discard == '0);

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_queue_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (QueueDepth >= 2 * RING_BEAT_ENTRIES) && ((QueueDepth & (QueueDepth - 1)) == 0));
  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable(
      alloc_i
  ));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refill_ar_valid_o && !refill_ar_ready_i |=> refill_ar_valid_o && $stable(
      refill_ar_o
  ));
  a_load_no_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_valid_i |-> !ar_load && (retry_q == '0));
  a_alloc_good_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_fire && alloc_rsp_o.ok |-> !block_fault(
      alloc_rsp_o.block, pool_cfg.pages
  ));
  a_alloc_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_fire && alloc_rsp_o.ok |->
                   alloc_rsp_o.block.block_class >= alloc_i.min_class);
  a_no_stray_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_r_valid_i |-> r_class_valid);
  a_r_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refill_r_valid_i |-> pending_q[r_class] && !retry_q[r_class]);
  a_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_r_valid_i |-> r_beat.last);
  for (genvar block_class = 0; block_class < NUM_CLASSES; block_class++) begin : g_class_checks
    ptr_t filled;
    ptr_t free_count;
    ptr_t issued;
    logic [QueueDepth-1:0] window;  // slots from the head up to the refill pointer

    assign filled = (refill_q[block_class] - head_q[block_class]) & ptr_mask_q[block_class];
    assign free_count = (tail[block_class] - head_q[block_class]) & ptr_mask_q[block_class];
    assign issued = (issue[block_class] - head_q[block_class]) & ptr_mask_q[block_class];

    always_comb begin
      logic [SlotW-1:0] ahead;
      for (int slot = 0; slot < QueueDepth; slot++) begin
        ahead = (SlotW'(slot) - head_q[block_class][SlotW-1:0]) &
            ptr_mask_q[block_class][SlotW-1:0];
        window[slot] = ((SlotW'(slot) & ~ptr_mask_q[block_class][SlotW-1:0]) == '0) &&
            (RING_PTR_W'(ahead) < filled);
      end
    end

    a_queue_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count_q[block_class] <= CountW'(QueueDepth));
    a_queue_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_on_q[block_class] |-> filled == RING_PTR_W'(count_q[block_class]));
    // head <= refill <= tail <= issue <= head + 2^n in ring arithmetic
    a_pointer_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_on_q[block_class] |-> (filled <= free_count) && (free_count <= issued) &&
                     (issued <= (ptr_mask_q[block_class] >> 1) + 1'b1));
    a_settled_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !pending_q[block_class] && (count_q[block_class] != '0) |->
                     front_valid[block_class]);
    a_off_class_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !ring_on_q[block_class] |-> !issue_new[block_class]);
    a_single_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(pop[block_class] && discard[block_class]));
    a_slot_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (g_class[block_class].slot_valid_q & ~window) == '0);
  end
`endif

endmodule

// Header cache tags and lines, lookup with hit and miss, MSHRs and the commit write port.
module skf_hdr_cache_tags #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT,
    parameter bit Texture = 1'b0
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    input  logic                                             flush_i,
    input  logic                     [skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output logic                                             rd_err_o,
    output logic                                             idle_o,
    // lookups from newly allocated slots
    input  skf_pkg::skf_lookup_t                             lookup_i,
    input  logic                                             lookup_valid_i,
    output logic                                             lookup_ready_o,
    // header fetch (class HDR) on the master
    output skf_pkg::skf_axi_mst_ax_t                         hdr_ar_o,
    output logic                                             hdr_ar_valid_o,
    input  logic                                             hdr_ar_ready_i,
    input  skf_pkg::skf_axi_mst_r_t                          hdr_r_i,
    input  logic                                             hdr_r_valid_i,
    // header written by a commit
    input  skf_pkg::skf_hdr_update_t                         hdr_update_i,
    input  logic                                             hdr_update_valid_i,
    // line of a hit, to the header checks
    output skf_pkg::skf_lookup_t                             hit_o,
    output skf_pkg::skf_hdr_t                                hit_hdr_o,
    output logic                                             hit_valid_o,
    input  logic                                             hit_ready_i,
    // filled MSHR, one waiter at a time, to the header checks
    output skf_pkg::skf_lookup_t                             fill_o,
    output skf_pkg::skf_hdr_t                                fill_hdr_o,
    output logic                                             fill_err_o,
    output logic                                             fill_valid_o,
    input  logic                                             fill_ready_i
);

  import skf_pkg::*;

  localparam int unsigned NumSets = cfg_field(Cfg, CfgHcSets);
  localparam int unsigned NumWays = cfg_field(Cfg, CfgHcWays);
  localparam int unsigned NumMshr = cfg_field(Cfg, CfgNumMshr);
  localparam int unsigned NumSlot = cfg_field(Cfg, CfgNumSlot);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned MshrW = $clog2(NumMshr);
  localparam int unsigned LineW = SetW + WayW;
  localparam int unsigned SlotSpan = 2 ** $clog2(NumSlot);
  // The register files come 64 lines deep, so a smaller cache (8 x 4 on the texture path) takes
  // a whole one and leaves the upper lines unused.
  localparam int unsigned RamDepth = (NumSets * NumWays + 63) / 64 * 64;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam logic [3:0] AxCache = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AxSizeBeat = 3'(BEAT_SHIFT);
  localparam logic [ID_INDEX_W-1:0] HdrIndexBase = Texture ? TEX_HDR_INDEX_BASE : '0;

  function automatic logic [SetW-1:0] set_of(skf_key_t key);
    return key.sb[SetW-1:0] ^ SetW'(key.surf);
  endfunction

  // Pairwise tree over the slots, because the waiter carry chain is too slow for the last-waiter
  // test that feeds the check arbiter.
  function automatic logic at_most_one(logic [NumSlot-1:0] bits);
    logic [SlotSpan-1:0] any;
    logic [SlotSpan-1:0] many;
    any  = SlotSpan'(bits);
    many = '0;
    for (int span = 1; span < SlotSpan; span = span * 2) begin
      for (int base = 0; base < SlotSpan; base = base + 2 * span) begin
        many[base] = many[base] || many[base+span] || (any[base] && any[base+span]);
        any[base]  = any[base] || any[base+span];
      end
    end
    return !many[0];
  endfunction

  // TAGS
  skf_key_t tag_key_q[NumSets][NumWays];
  logic tag_valid_q[NumSets][NumWays];
  logic [WayW-1:0] victim_q[NumSets];

  // HEADER DATA
  logic ram_wr_en;
  logic [LineW-1:0] ram_wr_line;
  skf_hdr_t ram_wr_data;
  logic ram_rd_en;
  logic [LineW-1:0] ram_rd_line;
  logic [DATA_W-1:0] ram_rd_data;

  skf_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DATA_W)
  ) u_data (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(RamAddrW'(ram_wr_line)),
      .wr_data_i(ram_wr_data),
      .wr_strb_i('1),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(RamAddrW'(ram_rd_line)),
      .rd_data_o(ram_rd_data)
  );

  // LOOKUP STAGE: TAG AND MSHR COMPARE
  skf_lookup_t lookup_q;
  logic lookup_valid_q;
  logic [SetW-1:0] lookup_set;
  logic [SetW-1:0] lookup_set_q;  // set_of(lookup_q.key)
  logic [NumWays-1:0] way_hit;
  logic [WayW-1:0] hit_way;
  logic tag_hit;
  logic [NumMshr-1:0] mshr_match;
  logic [NumMshr-1:0] mshr_waking;  // filled MSHR of the key, waiters not all released
  logic mshr_hit;
  logic [NumMshr-1:0] mshr_hit_first;  // lowest matching MSHR
  logic [NumMshr-1:0] mshr_free;
  logic [NumMshr-1:0] mshr_alloc_first;  // lowest free MSHR
  logic [MshrW-1:0] mshr_alloc_index;
  logic mshr_available;
  logic lookup_done;
  logic lookup_alloc;
  logic lookup_merge;
  logic lookup_read;
  logic hit_ready;
  logic hdr_ar_push_ready;
  logic [NumSlot-1:0] lookup_slot;  // waiter bit of the lookup

  // MSHR state
  logic [NumMshr-1:0] mshr_valid_q;
  logic [NumMshr-1:0] mshr_filled_q;
  logic [NumMshr-1:0] mshr_err_q;
  skf_key_t mshr_key_q[NumMshr];
  skf_sb_fmt_t mshr_sb_fmt_q[NumMshr];
  logic [NumSlot-1:0] mshr_waiters_q[NumMshr];
  skf_hdr_t mshr_hdr_q[NumMshr];

  assign lookup_set  = lookup_set_q;
  assign lookup_slot = NumSlot'(1) << lookup_q.slot;

  always_comb begin
    way_hit = '0;
    hit_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      way_hit[way] = tag_valid_q[lookup_set][way] && (tag_key_q[lookup_set][way] == lookup_q.key);
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = WayW'(way);
    end
    tag_hit = (way_hit != '0);

    mshr_alloc_index = '0;
    for (int entry = 0; entry < NumMshr; entry++) begin
      mshr_match[entry] = mshr_valid_q[entry] && !mshr_filled_q[entry] &&
          (mshr_key_q[entry] == lookup_q.key);
      mshr_waking[entry] = mshr_valid_q[entry] && mshr_filled_q[entry] &&
          (mshr_key_q[entry] == lookup_q.key);
      mshr_free[entry] = !mshr_valid_q[entry];
    end
    for (int entry = NumMshr - 1; entry >= 0; entry--) begin
      if (mshr_free[entry]) mshr_alloc_index = MshrW'(entry);
    end
    mshr_hit_first = mshr_match & (~mshr_match + 1'b1);
    mshr_alloc_first = mshr_free & (~mshr_free + 1'b1);
    mshr_hit = (mshr_match != '0);
    mshr_available = (mshr_free != '0);
  end

  // A pending miss for the key takes the slot as a waiter, a hit reads the line, and a miss
  // allocates an MSHR and sends the header read. A miss whose key sits in a filled MSHR that is
  // still waking its waiters waits for the line to be installed. A second MSHR would install the
  // key in a second way, and a later commit update would reach only one of them.
  assign lookup_merge = lookup_valid_q && mshr_hit;
  assign lookup_read = lookup_valid_q && !mshr_hit && tag_hit && hit_ready;
  assign lookup_alloc = lookup_valid_q && !mshr_hit && (mshr_waking == '0) && !tag_hit &&
      mshr_available && hdr_ar_push_ready;
  assign lookup_done = lookup_merge || lookup_read || lookup_alloc;
  assign lookup_ready_o = !lookup_valid_q || lookup_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_ready_o) begin
      lookup_valid_q <= lookup_valid_i;
    end
  end

  // The set index is registered with the lookup, to keep its decode off the tag hit and the
  // allocation behind it.
  always_ff @(posedge clk_i) begin
    if (lookup_ready_o && lookup_valid_i) begin
      lookup_q     <= lookup_i;
      lookup_set_q <= set_of(lookup_i.key);
    end
  end

  assign ram_rd_en   = lookup_read;
  assign ram_rd_line = {lookup_set, hit_way};

  // header read request
  skf_axi_mst_ax_t hdr_ar;

  always_comb begin
    hdr_ar       = '0;
    hdr_ar.id    = mst_id(ID_HDR, HdrIndexBase + ID_INDEX_W'(mshr_alloc_index));
    hdr_ar.addr  = hdr_addr(desc_i[lookup_q.key.surf], lookup_q.key.sb);
    hdr_ar.len   = 8'd0;
    hdr_ar.size  = AxSizeBeat;
    hdr_ar.burst = BURST_INCR;
    hdr_ar.cache = AxCache;
  end

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_hdr_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (hdr_ar),
      .in_valid_i (lookup_alloc),
      .in_ready_o (hdr_ar_push_ready),
      .out_data_o (hdr_ar_o),
      .out_valid_o(hdr_ar_valid_o),
      .out_ready_i(hdr_ar_ready_i),
      .count_o    ()
  );

  // HIT STAGE: LINE DATA
  logic hit_valid_q;
  skf_lookup_t hit_q;

  assign hit_ready = !hit_valid_q || hit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q <= 1'b0;
    end else if (hit_ready) begin
      hit_valid_q <= lookup_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_read) hit_q <= lookup_q;
  end

  // The line is read once and held in the RAM output register until taken, because the
  // read enable is only pulsed when the stage below is free.
  assign hit_o       = hit_q;
  assign hit_hdr_o   = skf_hdr_t'(ram_rd_data);
  assign hit_valid_o = hit_valid_q;

  // MSHR FILL AND WAITER RELEASE
  logic [MshrW-1:0] fill_index;
  logic [NumMshr-1:0] wake_ready;
  logic [NumMshr-1:0] wake_first;  // lowest ready MSHR
  logic [NumMshr-1:0] wake_select;  // as wake_index, one-hot
  logic [MshrW-1:0] wake_index;
  logic [NumSlot-1:0] first_waiter[NumMshr];
  logic [NumMshr-1:0] single_waiter;
  logic wake_valid;
  logic [NumSlot-1:0] wake_waiter;
  logic [SLOT_IDX_W-1:0] wake_slot;
  logic wake_last;
  logic [NUM_TILES-1:0] wake_tiles;
  logic install;
  logic install_blocked;
  logic [NumMshr-1:0] waiter_add;  // lookup slot joins the MSHR
  logic [NumMshr-1:0] waiter_take;  // first waiter leaves the MSHR
  logic [NumSlot-1:0] waiters_next[NumMshr];

  assign fill_index = MshrW'(hdr_r_i.id[MshrW-1:0]);

  // Form the first waiter and the last-waiter test in every MSHR and select them by a one-hot, to
  // keep the carry chain of the waiter set off the path through the check arbiter to fill_ready_i.
  always_comb begin
    for (int entry = 0; entry < NumMshr; entry++) begin
      wake_ready[entry]    = mshr_valid_q[entry] && mshr_filled_q[entry];
      first_waiter[entry]  = mshr_waiters_q[entry] & (~mshr_waiters_q[entry] + 1'b1);
      single_waiter[entry] = at_most_one(mshr_waiters_q[entry]);
    end

    wake_index = '0;
    for (int entry = NumMshr - 1; entry >= 0; entry--) begin
      if (wake_ready[entry]) wake_index = MshrW'(entry);
    end
    wake_valid = (wake_ready != '0);
    wake_first = wake_ready & (~wake_ready + 1'b1);
    wake_select = wake_first;
    wake_select[0] = wake_first[0] || !wake_valid;

    wake_waiter = '0;
    wake_last = 1'b0;
    for (int entry = 0; entry < NumMshr; entry++) begin
      if (wake_select[entry]) begin
        wake_waiter = wake_waiter | first_waiter[entry];
        wake_last   = wake_last | single_waiter[entry];
      end
    end

    wake_slot = '0;
    for (int slot = 0; slot < NumSlot; slot++) begin
      if (wake_waiter[slot]) wake_slot = SLOT_IDX_W'(slot);
    end
  end

  // WAITER TILE MASKS
  // A slot waits on one MSHR at most, so the texture cache keeps each waiter's mask by slot and
  // reads it with the one-hot waiter. The display path always reads whole SBs.
  if (Texture) begin : g_waiter_tiles
    logic [NumSlot-1:0][NUM_TILES-1:0] waiter_tiles_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiter_tiles_q <= '0;
      end else if (lookup_alloc || lookup_merge) begin
        waiter_tiles_q[lookup_q.slot] <= lookup_q.tile_mask;
      end
    end

    always_comb begin
      wake_tiles = '0;
      for (int slot = 0; slot < NumSlot; slot++) begin
        if (wake_waiter[slot]) wake_tiles = wake_tiles | waiter_tiles_q[slot];
      end
    end
  end else begin : g_whole_tiles
    assign wake_tiles = '1;
  end

  // FILL OUTPUT
  // The fill is formed apart from the waiter pick, because the tile mask is read through the
  // picked waiter and one process for both would look circular to the simulator.
  always_comb begin
    fill_o.slot      = wake_slot;
    fill_o.key       = mshr_key_q[wake_index];
    fill_o.sb_fmt    = mshr_sb_fmt_q[wake_index];
    fill_o.tile_mask = wake_tiles;
    fill_hdr_o       = mshr_hdr_q[wake_index];
    fill_err_o       = mshr_err_q[wake_index];
  end

  // WAITER SETS
  // A free MSHR has no waiters, so an allocation adds the lookup slot as a merge does. Allocation,
  // merge and wake take a free, a pending and a filled MSHR, so at most one reaches an entry,
  // and the set is one AND-OR behind the late lookup decisions.
  always_comb begin
    for (int entry = 0; entry < NumMshr; entry++) begin
      waiter_add[entry] = (lookup_alloc && mshr_alloc_first[entry]) ||
          (lookup_merge && mshr_hit_first[entry]);
      waiter_take[entry] = wake_first[entry] && fill_ready_i;
      waiters_next[entry] = (mshr_waiters_q[entry] &
                             ~(first_waiter[entry] & {NumSlot{waiter_take[entry]}})) |
          (lookup_slot & {NumSlot{waiter_add[entry]}});
    end
  end

  // The last waiter's grant installs a good line, and a commit update on the write port defers it.
  assign install_blocked = hdr_update_valid_i;
  assign install = wake_valid && fill_ready_i && wake_last && !mshr_err_q[wake_index];
  assign fill_valid_o = wake_valid && !(wake_last && install_blocked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid_q  <= '0;
      mshr_filled_q <= '0;
      mshr_err_q    <= '0;
      for (int entry = 0; entry < NumMshr; entry++) begin
        mshr_waiters_q[entry] <= '0;
        mshr_key_q[entry]     <= '0;
        mshr_sb_fmt_q[entry]  <= '0;
      end
    end else begin
      for (int entry = 0; entry < NumMshr; entry++) begin
        if (lookup_alloc && mshr_alloc_first[entry]) begin
          mshr_valid_q[entry]  <= 1'b1;
          mshr_filled_q[entry] <= 1'b0;
          mshr_err_q[entry]    <= 1'b0;
          mshr_key_q[entry]    <= lookup_q.key;
          mshr_sb_fmt_q[entry] <= lookup_q.sb_fmt;
        end
        mshr_waiters_q[entry] <= waiters_next[entry];
      end
      if (hdr_r_valid_i) begin
        mshr_filled_q[fill_index] <= 1'b1;
        mshr_err_q[fill_index]    <= hdr_r_i.resp[1];
      end
      for (int entry = 0; entry < NumMshr; entry++) begin
        if (waiter_take[entry] && single_waiter[entry]) mshr_valid_q[entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_r_valid_i) mshr_hdr_q[fill_index] <= skf_hdr_t'(hdr_r_i.data);
  end

  assign rd_err_o = hdr_r_valid_i && hdr_r_i.resp[1];

  // CACHE WRITE PORT
  // A commit update writes the line in place if the key is cached, or drops it after an error.
  logic [SetW-1:0] update_set;
  logic [NumWays-1:0] update_hit;
  logic [WayW-1:0] update_way;
  logic [SetW-1:0] install_set;
  logic [NumWays-1:0] install_free;
  logic [WayW-1:0] install_way;

  always_comb begin
    update_set = set_of(hdr_update_i.key);
    update_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      update_hit[way] = tag_valid_q[update_set][way] &&
          (tag_key_q[update_set][way] == hdr_update_i.key);
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (update_hit[way]) update_way = WayW'(way);
    end

    install_set = set_of(mshr_key_q[wake_index]);
    install_way = victim_q[install_set];
    for (int way = 0; way < NumWays; way++) begin
      install_free[way] = !tag_valid_q[install_set][way];
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (install_free[way]) install_way = WayW'(way);
    end
  end

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_line = {install_set, install_way};
    ram_wr_data = mshr_hdr_q[wake_index];
    if (hdr_update_valid_i && !hdr_update_i.drop && (update_hit != '0)) begin
      ram_wr_en   = 1'b1;
      ram_wr_line = {update_set, update_way};
      ram_wr_data = hdr_update_i.hdr;
    end else if (install) begin
      ram_wr_en = 1'b1;
    end
  end

  // Only the surface of a tag is compared on a flush.
  // verilator lint_off UNUSEDSIGNAL
  logic flush_hit[NumSets][NumWays];

  always_comb begin
    skf_key_t key;
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        key = tag_key_q[set][way];
        flush_hit[set][way] = flush_i && flush_mask_i[key.surf];
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < NumSets; set++) begin
        victim_q[set] <= '0;
        for (int way = 0; way < NumWays; way++) begin
          tag_valid_q[set][way] <= 1'b0;
          tag_key_q[set][way]   <= '0;
        end
      end
    end else begin
      if (install) begin
        tag_valid_q[install_set][install_way] <= 1'b1;
        tag_key_q[install_set][install_way]   <= mshr_key_q[wake_index];
        victim_q[install_set]                 <= install_way + 1'b1;
      end
      if (hdr_update_valid_i && hdr_update_i.drop && (update_hit != '0)) begin
        tag_valid_q[update_set][update_way] <= 1'b0;
      end
      if (flush_i) begin
        for (int set = 0; set < NumSets; set++) begin
          for (int way = 0; way < NumWays; way++) begin
            if (flush_hit[set][way]) tag_valid_q[set][way] <= 1'b0;
          end
        end
      end
    end
  end

  // STATUS
  assign idle_o = !lookup_valid_q && !hit_valid_q && (mshr_valid_q == '0) && !hdr_ar_valid_o;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_fill_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hdr_r_valid_i |-> mshr_valid_q[fill_index] && !mshr_filled_q[fill_index]);
  a_hdr_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_r_valid_i |-> hdr_r_i.last);
  // A commit retires only after its readers' fetches, so no miss for its key is pending.
  for (genvar entry = 0; entry < NumMshr; entry++) begin : g_update_check
    a_update_no_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hdr_update_valid_i && mshr_valid_q[entry] && !mshr_filled_q[entry] |->
                     mshr_key_q[entry] != hdr_update_i.key);
  end
  for (genvar entry = 0; entry < NumMshr; entry++) begin : g_waiter_check
    a_free_no_waiters :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !mshr_valid_q[entry] |-> mshr_waiters_q[entry] == '0);
    a_one_waiter_update :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(waiter_add[entry] && waiter_take[entry]));
  end
  a_unique_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_q |-> $onehot0(way_hit));
  a_unique_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_q |-> $onehot0(
      mshr_match | mshr_waking
  ));
  a_waking_untagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_valid_q && (mshr_waking != '0) |-> !tag_hit);
`endif

endmodule

// Header cache with MSHRs, header checks, body fetch in job order and decoder job issue.
module skf_hdr_cache #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  skf_pkg::skf_desc_t       [skf_pkg::NUM_SURF-1:0] desc_i,
    input  logic                     [                  7:0] fetch_lead_i,
    input  logic                                             flush_i,
    input  logic                     [skf_pkg::NUM_SURF-1:0] flush_mask_i,
    output skf_pkg::skf_hdr_error_t                          hdr_err_o,
    output logic                                             hdr_err_valid_o,
    output logic                                             rd_err_o,
    output logic                                             idle_o,
    // lookups from newly allocated slots
    input  skf_pkg::skf_lookup_t                             lookup_i,
    input  logic                                             lookup_valid_i,
    output logic                                             lookup_ready_o,
    // merges of partial assembly buffers
    input  skf_pkg::skf_merge_req_t                          merge_req_i,
    input  logic                                             merge_req_valid_i,
    output logic                                             merge_req_ready_o,
    // header fetch (class HDR) and body fetch (class BODY) on the master
    output skf_pkg::skf_axi_mst_ax_t                         hdr_ar_o,
    output logic                                             hdr_ar_valid_o,
    input  logic                                             hdr_ar_ready_i,
    input  skf_pkg::skf_axi_mst_r_t                          hdr_r_i,
    input  logic                                             hdr_r_valid_i,
    output skf_pkg::skf_axi_mst_ax_t                         body_ar_o,
    output logic                                             body_ar_valid_o,
    input  logic                                             body_ar_ready_i,
    // decoder jobs and body FIFO accounting
    output skf_pkg::skf_dec_job_t                            job_o,
    output logic                                             job_valid_o,
    input  logic                                             job_ready_i,
    input  logic                                             body_pop_i,
    input  logic                                             dec_beat_i,
    // header written by a commit
    input  skf_pkg::skf_hdr_update_t                         hdr_update_i,
    input  logic                                             hdr_update_valid_i
);

  import skf_pkg::*;

  localparam int unsigned NumSets = cfg_field(Cfg, CfgHcSets);
  localparam int unsigned NumWays = cfg_field(Cfg, CfgHcWays);
  localparam int unsigned NumMshr = cfg_field(Cfg, CfgNumMshr);
  localparam int unsigned NumSlot = cfg_field(Cfg, CfgNumSlot);
  localparam int unsigned BodyFifoBeats = cfg_field(Cfg, CfgBodyFifoBeats);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned MshrW = $clog2(NumMshr);
  localparam int unsigned LineW = SetW + WayW;
  localparam int unsigned CreditW = $clog2(BodyFifoBeats + 1);
  localparam int unsigned WorkW = 10;
  localparam int unsigned JobQueueDepth = 4;

  // header under check: from a cache hit, an MSHR fill or a merge
  typedef struct packed {
    skf_hdr_t hdr;
    skf_key_t key;
    skf_fmt_e format;
    logic to_ab;
    logic [DEST_IDX_W-1:0] dest;
    logic fetch_err;
    logic use_addr;  // merge: body address given
    logic [ADDR_W-1:0] body_addr;
  } check_in_t;

  // decoder job with its body fetch
  typedef struct packed {
    skf_dec_job_t job;
    logic [ADDR_W-1:0] body_addr;
  } issue_t;

  function automatic logic [SetW-1:0] set_of(skf_key_t key);
    return key.sb[SetW-1:0] ^ SetW'(key.surf);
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
      .Depth(NumSets * NumWays),
      .Width(DATA_W)
  ) u_data (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_line),
      .wr_data_i(ram_wr_data),
      .wr_strb_i('1),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_line),
      .rd_data_o(ram_rd_data)
  );

  // LOOKUP STAGE: TAG AND MSHR COMPARE
  skf_lookup_t look_q;
  logic look_valid_q;
  logic [SetW-1:0] look_set;
  logic [NumWays-1:0] way_hit;
  logic [WayW-1:0] hit_way;
  logic tag_hit;
  logic [NumMshr-1:0] mshr_match;
  logic mshr_hit;
  logic [MshrW-1:0] mshr_hit_index;
  logic [NumMshr-1:0] mshr_free;
  logic [MshrW-1:0] mshr_alloc_index;
  logic mshr_available;
  logic look_done;
  logic look_alloc;
  logic look_merge;
  logic look_read;
  logic hit_ready;
  logic hdr_ar_push_ready;

  // MSHR state
  logic [NumMshr-1:0] mshr_valid_q;
  logic [NumMshr-1:0] mshr_filled_q;
  logic [NumMshr-1:0] mshr_err_q;
  skf_key_t mshr_key_q[NumMshr];
  skf_fmt_e mshr_format_q[NumMshr];
  logic [NumSlot-1:0] mshr_waiters_q[NumMshr];
  skf_hdr_t mshr_hdr_q[NumMshr];

  assign look_set = set_of(look_q.key);

  always_comb begin
    way_hit = '0;
    hit_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      way_hit[way] = tag_valid_q[look_set][way] && (tag_key_q[look_set][way] == look_q.key);
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = WayW'(way);
    end
    tag_hit = (way_hit != '0);

    mshr_hit_index = '0;
    mshr_alloc_index = '0;
    for (int entry = 0; entry < NumMshr; entry++) begin
      mshr_match[entry] = mshr_valid_q[entry] && !mshr_filled_q[entry] &&
          (mshr_key_q[entry] == look_q.key);
      mshr_free[entry] = !mshr_valid_q[entry];
    end
    for (int entry = NumMshr - 1; entry >= 0; entry--) begin
      if (mshr_match[entry]) mshr_hit_index = MshrW'(entry);
      if (mshr_free[entry]) mshr_alloc_index = MshrW'(entry);
    end
    mshr_hit = (mshr_match != '0);
    mshr_available = (mshr_free != '0);
  end

  // A pending miss for the key takes the slot as a waiter; a hit reads the line; a miss
  // allocates an MSHR and sends the header read.
  assign look_merge = look_valid_q && mshr_hit;
  assign look_read = look_valid_q && !mshr_hit && tag_hit && hit_ready;
  assign look_alloc = look_valid_q && !mshr_hit && !tag_hit && mshr_available && hdr_ar_push_ready;
  assign look_done = look_merge || look_read || look_alloc;
  assign lookup_ready_o = !look_valid_q || look_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else if (lookup_ready_o) begin
      look_valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_ready_o && lookup_valid_i) look_q <= lookup_i;
  end

  assign ram_rd_en   = look_read;
  assign ram_rd_line = {look_set, hit_way};

  // header read request
  skf_axi_mst_ax_t hdr_ar;

  always_comb begin
    hdr_ar       = '0;
    hdr_ar.id    = mst_id(ID_HDR, ID_INDEX_W'(mshr_alloc_index));
    hdr_ar.addr  = hdr_addr(desc_i[look_q.key.surf], look_q.key.sb);
    hdr_ar.len   = 8'd0;
    hdr_ar.size  = 3'd5;
    hdr_ar.burst = BURST_INCR;
    hdr_ar.cache = 4'b0011;
  end

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_hdr_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (hdr_ar),
      .in_valid_i (look_alloc),
      .in_ready_o (hdr_ar_push_ready),
      .out_data_o (hdr_ar_o),
      .out_valid_o(hdr_ar_valid_o),
      .out_ready_i(hdr_ar_ready_i),
      .count_o    ()
  );

  // HIT STAGE: LINE DATA
  logic hit_valid_q;
  skf_lookup_t hit_q;
  logic hit_grant;
  check_in_t hit_check;

  assign hit_ready = !hit_valid_q || hit_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q <= 1'b0;
    end else if (hit_ready) begin
      hit_valid_q <= look_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_read) hit_q <= look_q;
  end

  // The line is read once and held in the RAM output register until granted, because the
  // read enable is only pulsed when the stage below is free.
  always_comb begin
    hit_check        = '0;
    hit_check.hdr    = skf_hdr_t'(ram_rd_data);
    hit_check.key    = hit_q.key;
    hit_check.format = hit_q.format;
    hit_check.dest   = DEST_IDX_W'(hit_q.slot);
  end

  // MSHR FILL AND WAITER RELEASE
  logic [MshrW-1:0] fill_index;
  logic [NumMshr-1:0] gen_ready;
  logic [MshrW-1:0] gen_index;
  logic gen_valid;
  logic [NumSlot-1:0] gen_waiter;
  logic [SLOT_IDX_W-1:0] gen_slot;
  logic gen_grant;
  logic gen_last;
  check_in_t gen_check;
  logic install;
  logic install_blocked;

  assign fill_index = MshrW'(hdr_r_i.id[MshrW-1:0]);

  always_comb begin
    gen_index = '0;
    for (int entry = 0; entry < NumMshr; entry++) begin
      gen_ready[entry] = mshr_valid_q[entry] && mshr_filled_q[entry];
    end
    for (int entry = NumMshr - 1; entry >= 0; entry--) begin
      if (gen_ready[entry]) gen_index = MshrW'(entry);
    end
    gen_valid  = (gen_ready != '0);
    gen_waiter = mshr_waiters_q[gen_index] & (~mshr_waiters_q[gen_index] + 1'b1);
    gen_slot   = '0;
    for (int slot = 0; slot < NumSlot; slot++) begin
      if (gen_waiter[slot]) gen_slot = SLOT_IDX_W'(slot);
    end
    gen_last            = (mshr_waiters_q[gen_index] == gen_waiter);
    gen_check           = '0;
    gen_check.hdr       = mshr_hdr_q[gen_index];
    gen_check.key       = mshr_key_q[gen_index];
    gen_check.format    = mshr_format_q[gen_index];
    gen_check.dest      = DEST_IDX_W'(gen_slot);
    gen_check.fetch_err = mshr_err_q[gen_index];
  end

  // The last waiter's grant installs the line; a commit update on the write port defers it.
  assign install_blocked = hdr_update_valid_i;
  assign install = gen_valid && gen_grant && gen_last && !mshr_err_q[gen_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid_q  <= '0;
      mshr_filled_q <= '0;
      mshr_err_q    <= '0;
      for (int entry = 0; entry < NumMshr; entry++) begin
        mshr_waiters_q[entry] <= '0;
        mshr_key_q[entry]     <= '0;
        mshr_format_q[entry]  <= FMT_R8;
      end
    end else begin
      if (look_alloc) begin
        mshr_valid_q[mshr_alloc_index]   <= 1'b1;
        mshr_filled_q[mshr_alloc_index]  <= 1'b0;
        mshr_err_q[mshr_alloc_index]     <= 1'b0;
        mshr_key_q[mshr_alloc_index]     <= look_q.key;
        mshr_format_q[mshr_alloc_index]  <= look_q.format;
        mshr_waiters_q[mshr_alloc_index] <= NumSlot'(1) << look_q.slot;
      end
      if (look_merge) begin
        mshr_waiters_q[mshr_hit_index] <= mshr_waiters_q[mshr_hit_index] |
            (NumSlot'(1) << look_q.slot);
      end
      if (hdr_r_valid_i) begin
        mshr_filled_q[fill_index] <= 1'b1;
        mshr_err_q[fill_index]    <= hdr_r_i.resp[1];
      end
      if (gen_valid && gen_grant) begin
        mshr_waiters_q[gen_index] <= mshr_waiters_q[gen_index] & ~gen_waiter;
        if (gen_last) mshr_valid_q[gen_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_r_valid_i) mshr_hdr_q[fill_index] <= skf_hdr_t'(hdr_r_i.data);
  end

  assign rd_err_o = hdr_r_valid_i && hdr_r_i.resp[1];

  // MERGE INPUT
  check_in_t merge_check;
  logic merge_grant;

  always_comb begin
    merge_check           = '0;
    merge_check.hdr       = merge_req_i.hdr;
    merge_check.key       = merge_req_i.key;
    merge_check.format    = merge_req_i.format;
    merge_check.to_ab     = 1'b1;
    merge_check.dest      = DEST_IDX_W'(merge_req_i.ab);
    merge_check.fetch_err = merge_req_i.hdr_err;
    merge_check.use_addr  = 1'b1;
    merge_check.body_addr = merge_req_i.body_addr;
  end

  assign merge_req_ready_o = merge_grant;

  // CHECK INPUT ARBITRATION
  logic [2:0] check_request;
  logic [2:0] check_grant;
  logic check_grant_valid;
  logic check_in_ready;
  check_in_t check_pick;

  assign check_request = {
    merge_req_valid_i, gen_valid && !(gen_last && install_blocked), hit_valid_q
  };

  skf_rr_arb #(
      .NumReq(3)
  ) u_check_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (check_request),
      .accept_i(check_in_ready),
      .grant_o (check_grant),
      .grant_index_o(),
      .valid_o (check_grant_valid)
  );

  assign hit_grant   = check_grant[0] && check_in_ready;
  assign gen_grant   = check_grant[1] && check_in_ready;
  assign merge_grant = check_grant[2] && check_in_ready;

  always_comb begin
    unique case (1'b1)
      check_grant[0]: check_pick = hit_check;
      check_grant[1]: check_pick = gen_check;
      default: check_pick = merge_check;
    endcase
  end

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

    install_set = set_of(mshr_key_q[gen_index]);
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
    ram_wr_data = mshr_hdr_q[gen_index];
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
        tag_key_q[install_set][install_way]   <= mshr_key_q[gen_index];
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

  // CHECK STAGE 1: CHECK CODE, LENGTH SUM, FIELD TESTS
  logic check1_valid_q;
  check_in_t check1_q;
  logic check1_ready;
  logic check1_fault;
  logic [11:0] length_sum;
  logic lengths_bad;
  logic [LEN_W:0] tile_bytes;

  assign check_in_ready = !check1_valid_q || check1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_valid_q <= 1'b0;
    end else if (check_in_ready) begin
      check1_valid_q <= check_grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_in_ready && check_grant_valid) check1_q <= check_pick;
  end

  always_comb begin
    logic [NUM_TILES-1:0][LEN_W-1:0] lengths;
    lengths     = check1_q.hdr.len;
    tile_bytes  = fmt_tile_bytes(check1_q.format);
    length_sum  = '0;
    lengths_bad = 1'b0;
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      length_sum = length_sum + 12'(lengths[tile]);
      if ((lengths[tile] == '0) || ((LEN_W + 1)'(lengths[tile]) > tile_bytes)) lengths_bad = 1'b1;
    end
    check1_fault = (check1_q.hdr.check != hdr_check_code(check1_q.hdr)) ||
        (check1_q.hdr.mode == MODE_RSVD2) || (check1_q.hdr.mode == MODE_RSVD3) ||
        ((check1_q.hdr.mode == MODE_COMP) &&
         ((check1_q.hdr.format != check1_q.format) || lengths_bad));
  end

  // CHECK STAGE 2: JOB BUILD
  logic check2_valid_q;
  logic check2_ready;
  check_in_t check2_q;
  logic check2_fault_q;
  logic [11:0] length_sum_q;
  issue_t check2_issue;
  logic job_queue_ready;

  assign check1_ready = !check2_valid_q || check2_ready;
  assign check2_ready = job_queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check2_valid_q <= 1'b0;
    end else if (check1_ready) begin
      check2_valid_q <= check1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check1_ready && check1_valid_q) begin
      check2_q       <= check1_q;
      check2_fault_q <= check1_fault;
      length_sum_q   <= length_sum;
    end
  end

  always_comb begin
    check2_issue                = '0;
    check2_issue.job.to_ab      = check2_q.to_ab;
    check2_issue.job.dest       = check2_q.dest;
    check2_issue.job.format     = check2_q.format;
    check2_issue.job.err        = check2_fault_q || check2_q.fetch_err;
    check2_issue.job.solid      = (check2_q.hdr.mode == MODE_SOLID);
    check2_issue.job.len        = check2_q.hdr.len;
    check2_issue.job.colour     = check2_q.hdr.colour;
    check2_issue.job.body_beats = '0;
    if (!check2_issue.job.err && !check2_issue.job.solid) begin
      check2_issue.job.body_beats = BEATS_W'((length_sum_q + 12'd31) >> 5);
    end
    check2_issue.body_addr = check2_q.use_addr ? check2_q.body_addr :
        body_addr(desc_i[check2_q.key.surf], check2_q.key.sb, check2_q.hdr.half);
  end

  assign hdr_err_valid_o = check2_valid_q && check2_ready && check2_fault_q && !check2_q.fetch_err;
  assign hdr_err_o.key   = check2_q.key;
  assign hdr_err_o.merge = check2_q.to_ab;

  // JOB QUEUE AND BODY ISSUE
  // A body read is issued with its job only when the body FIFO has room for all its beats and
  // the decode work already queued is within the fetch lead, so bodies arrive just in time.
  issue_t head;
  logic head_valid;
  logic head_ready;
  logic head_needs_body;
  logic body_ar_push_ready;
  logic job_push_ready;
  logic [CreditW-1:0] body_credit_q;
  logic [WorkW-1:0] queued_work_q;
  logic room_ok;
  logic lead_ok;
  logic issue;
  skf_axi_mst_ax_t body_ar;

  skf_fifo #(
      .data_t(issue_t),
      .Depth (JobQueueDepth)
  ) u_job_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (check2_issue),
      .in_valid_i (check2_valid_q),
      .in_ready_o (job_queue_ready),
      .out_data_o (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .count_o    ()
  );

  assign head_needs_body = (head.job.body_beats != '0);
  assign room_ok = (body_credit_q >= CreditW'(head.job.body_beats));
  assign lead_ok = (queued_work_q <= WorkW'(fetch_lead_i));
  assign issue = head_valid && job_push_ready &&
      (!head_needs_body || (room_ok && lead_ok && body_ar_push_ready));
  assign head_ready = issue;

  always_comb begin
    body_ar       = '0;
    body_ar.id    = mst_id(ID_BODY, '0);
    body_ar.addr  = head.body_addr;
    body_ar.len   = 8'(head.job.body_beats - 1'b1);
    body_ar.size  = 3'd5;
    body_ar.burst = BURST_INCR;
    body_ar.cache = 4'b0011;
  end

  skf_fifo #(
      .data_t(skf_axi_mst_ax_t),
      .Depth (2)
  ) u_body_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (body_ar),
      .in_valid_i (issue && head_needs_body),
      .in_ready_o (body_ar_push_ready),
      .out_data_o (body_ar_o),
      .out_valid_o(body_ar_valid_o),
      .out_ready_i(body_ar_ready_i),
      .count_o    ()
  );

  skf_fifo #(
      .data_t(skf_dec_job_t),
      .Depth (2)
  ) u_job_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (head.job),
      .in_valid_i (issue),
      .in_ready_o (job_push_ready),
      .out_data_o (job_o),
      .out_valid_o(job_valid_o),
      .out_ready_i(job_ready_i),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_credit_q <= CreditW'(BodyFifoBeats);
      queued_work_q <= '0;
    end else begin
      body_credit_q <= body_credit_q - ((issue && head_needs_body) ?
          CreditW'(head.job.body_beats) : '0) + CreditW'(body_pop_i);
      queued_work_q <= queued_work_q + (issue ? WorkW'(fmt_sb_beats(
          head.job.format
      )) : '0) - WorkW'(dec_beat_i);
    end
  end

  // STATUS
  assign idle_o = !look_valid_q && !hit_valid_q && (mshr_valid_q == '0) && !check1_valid_q &&
      !check2_valid_q && !head_valid && !job_valid_o && !hdr_ar_valid_o && !body_ar_valid_o &&
      (queued_work_q == '0) && (body_credit_q == CreditW'(BodyFifoBeats));

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_body_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_credit_q <= CreditW'(BodyFifoBeats));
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
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> idle_o);
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));
  a_unique_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) look_valid_q |-> $onehot0(way_hit));
`endif

endmodule

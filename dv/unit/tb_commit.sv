`timescale 1ns / 1ps

module tb_commit;

  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int NumAb = 4;
  localparam int NumCommit = 8;
  localparam int MaxCases = 512;
  localparam int MaxBursts = 1024;
  localparam int MaxBeats = 4096;
  localparam int EntryW = $clog2(NumCommit);
  localparam int MaxBodyBeats = 64;
  localparam int MemBeats = 65536;
  localparam int MaxInit = 8192;
  localparam int Latency = 60;
  localparam int QueueDepth = 64;
  localparam int Timeout = 400000;
  localparam int MaxAllocs = 256;
  localparam logic [MST_ID_W-1:0] FreeWriteId = 6'h18;
  localparam int FreeStall = 3000;  // cycles without a free request taken, from a stall case on

  // case states
  localparam int CaseIdle = 0;
  localparam int CaseStarted = 1;
  localparam int CaseClosed = 2;
  localparam int CaseCommitted = 3;
  localparam int CaseDone = 4;

  localparam int WrNone = 0;
  localparam int WrBody = 1;
  localparam int WrSig = 2;
  localparam int WrHdr = 3;

  // burst kinds of the expected burst list
  localparam int KindPoison = 0;
  localparam int KindBody = 1;
  localparam int KindSig = 2;
  localparam int KindHdr = 3;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT NETS
  skf_desc_t [NUM_SURF-1:0] desc;
  skf_pool_cfg_t pool_cfg;
  skf_alloc_req_t alloc_req;
  logic alloc_valid;
  logic alloc_ready;
  skf_alloc_rsp_t alloc_rsp;
  logic rd_err;
  logic sig_cache_idle;
  skf_ab_event_t prefetch_start;
  logic prefetch_start_valid;
  skf_ab_close_t ab_close;
  logic ab_close_valid;
  skf_axi_mst_ax_t ar;
  logic ar_valid;
  logic ar_ready;
  skf_axi_mst_r_t r;
  logic r_valid;
  skf_sig_result_t sig_result;
  logic sig_result_valid;
  skf_enc_result_t enc_result;
  logic enc_result_valid;
  skf_merge_req_t merge_req;
  logic merge_req_valid;
  logic merge_req_ready;
  skf_commit_req_t commit_req;
  logic commit_req_valid;
  logic commit_req_ready;
  skf_commit_req_t cache_commit_req;
  logic cache_commit_req_valid;
  logic cache_commit_req_ready;
  skf_commit_req_t direct_req;
  logic direct_req_valid;
  logic direct_phase = 1'b0;
  skf_ab_read_t ab_read;
  logic ab_read_valid;
  logic [DATA_W-1:0] ab_read_data;
  logic [AB_IDX_W-1:0] ab_release;
  logic ab_release_valid;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_ce_alloc_t ce_alloc;
  logic ce_alloc_valid;
  logic [NumCommit-1:0] ce_retire;
  skf_key_t war_key;
  logic war_key_valid;
  logic war_busy;
  skf_axi_mst_ax_t aw;
  logic aw_valid;
  logic aw_ready;
  skf_axi_w_t w;
  logic w_valid;
  logic w_ready;
  skf_axi_mst_b_t b;
  logic b_valid;
  skf_hdr_update_t hdr_update;
  logic hdr_update_valid;
  skf_count_event_t count;
  logic count_valid;
  logic wr_err;
  logic engine_idle;
  skf_free_req_t free_req;
  logic free_req_valid;
  logic free_req_ready;
  skf_free_write_t free_wr;
  logic free_wr_valid;
  logic free_wr_ready;
  logic [1:0] free_b_resp;
  logic free_b_valid;
  skf_pool_log_t pool_log;
  logic pool_log_valid;

  skf_sig_cache #(
      .Cfg(Cfg)
  ) u_sig_cache (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .desc_i                (desc),
      .pool_cfg_i            (pool_cfg),
      .rd_err_o              (rd_err),
      .idle_o                (sig_cache_idle),
      .prefetch_start_i      (prefetch_start),
      .prefetch_start_valid_i(prefetch_start_valid),
      .ab_close_i            (ab_close),
      .ab_close_valid_i      (ab_close_valid),
      .ar_o                  (ar),
      .ar_valid_o            (ar_valid),
      .ar_ready_i            (ar_ready),
      .r_i                   (r),
      .r_valid_i             (r_valid),
      .sig_result_i          (sig_result),
      .sig_result_valid_i    (sig_result_valid),
      .enc_result_i          (enc_result),
      .enc_result_valid_i    (enc_result_valid),
      .merge_req_o           (merge_req),
      .merge_req_valid_o     (merge_req_valid),
      .merge_req_ready_i     (merge_req_ready),
      .alloc_o               (alloc_req),
      .alloc_valid_o         (alloc_valid),
      .alloc_ready_i         (alloc_ready),
      .alloc_rsp_i           (alloc_rsp),
      .commit_req_o          (cache_commit_req),
      .commit_req_valid_o    (cache_commit_req_valid),
      .commit_req_ready_i    (cache_commit_req_ready)
  );

  // Three-region commits come from the testbench once the signature cache has drained.
  assign commit_req = direct_phase ? direct_req : cache_commit_req;
  assign commit_req_valid = direct_phase ? direct_req_valid : cache_commit_req_valid;
  assign cache_commit_req_ready = !direct_phase && commit_req_ready;

  skf_wr_engine #(
      .Cfg(Cfg)
  ) u_wr_engine (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .commit_req_i      (commit_req),
      .commit_req_valid_i(commit_req_valid),
      .commit_req_ready_o(commit_req_ready),
      .ab_read_o         (ab_read),
      .ab_read_valid_o   (ab_read_valid),
      .ab_read_data_i    (ab_read_data),
      .ab_release_o      (ab_release),
      .ab_release_valid_o(ab_release_valid),
      .ce_valid_o        (ce_valid),
      .ce_key_o          (ce_key),
      .ce_alloc_o        (ce_alloc),
      .ce_alloc_valid_o  (ce_alloc_valid),
      .ce_retire_o       (ce_retire),
      .war_key_o         (war_key),
      .war_key_valid_o   (war_key_valid),
      .war_busy_i        (war_busy),
      .aw_o              (aw),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready),
      .w_o               (w),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready),
      .b_i               (b),
      .b_valid_i         (b_valid),
      .hdr_update_o      (hdr_update),
      .hdr_update_valid_o(hdr_update_valid),
      .count_o           (count),
      .count_valid_o     (count_valid),
      .wr_err_o          (wr_err),
      .free_o            (free_req),
      .free_valid_o      (free_req_valid),
      .free_ready_i      (free_req_ready),
      .free_wr_i         (free_wr),
      .free_wr_valid_i   (free_wr_valid),
      .free_wr_ready_o   (free_wr_ready),
      .free_b_resp_o     (free_b_resp),
      .free_b_valid_o    (free_b_valid),
      .pool_log_o        (pool_log),
      .pool_log_valid_o  (pool_log_valid),
      .idle_o            (engine_idle)
  );

  // VECTORS
  string vec_dir;
  logic [255:0] ctrl_mem[MaxCases];
  logic [175:0] addr_mem[MaxCases];
  logic [255:0] old_hdr_mem[MaxCases];
  logic [511:0] crc_mem[MaxCases];
  logic [255:0] exp_hdr_mem[MaxCases];
  logic [255:0] body_mem[MaxCases*MaxBodyBeats];
  logic [255:0] desc_mem[NUM_SURF];
  logic [31:0] count_mem[7];
  logic [511:0] direct_mem[MaxCases];
  logic [255:0] pool_mem[MaxCases];
  logic [63:0] alloc_block_mem[MaxAllocs];
  logic [63:0] alloc_mem[MaxAllocs];
  logic [31:0] pool_cfg_mem[2];
  int num_alloc_blocks;
  int num_allocs;
  logic [63:0] burst_mem[MaxBursts];
  logic [287:0] beat_mem[MaxBeats];
  logic [31:0] kept_mem[NUM_SURF];
  logic [31:0] init_addr_mem[MaxInit];
  logic [255:0] init_data_mem[MaxInit];
  logic [31:0] final_addr_mem[MaxInit];
  logic [255:0] final_data_mem[MaxInit];
  int num_cases;
  int num_cached;  // cases through the signature cache, ahead of the direct ones

  // case fields
  function automatic skf_key_t case_key(int index);
    skf_key_t key;
    key.surf = ctrl_mem[index][3:0];
    key.sb   = ctrl_mem[index][23:4];
    return key;
  endfunction

  function automatic logic case_partial(int index);
    return ctrl_mem[index][24];
  endfunction

  function automatic logic case_solid(int index);
    return ctrl_mem[index][25];
  endfunction

  function automatic int case_body_beats(int index);
    return int'(ctrl_mem[index][32:26]);
  endfunction

  function automatic logic case_hdr_rd_err(int index);
    return ctrl_mem[index][33];
  endfunction

  function automatic logic case_hdr_rd_twice(int index);
    return ctrl_mem[index][39];
  endfunction

  // a compacted surface never writes a poisoned header
  function automatic logic case_poison(int index);
    return case_hdr_rd_twice(index) && !pool_mem[index][0];
  endfunction

  function automatic int case_hdr_rd_fails(int index);
    return int'(case_hdr_rd_err(index)) + int'(case_hdr_rd_twice(index));
  endfunction

  function automatic logic case_poison_err(int index);
    return ctrl_mem[index][61];
  endfunction

  function automatic logic case_sig_rd_err(int index);
    return ctrl_mem[index][34];
  endfunction

  function automatic int case_wr_err(int index);
    return int'(ctrl_mem[index][36:35]);
  endfunction

  function automatic logic case_eliminate(int index);
    return ctrl_mem[index][37];
  endfunction

  function automatic logic case_drop(int index);
    return ctrl_mem[index][38];
  endfunction

  function automatic int case_war(int index);
    return int'(ctrl_mem[index][47:40]);
  endfunction

  function automatic int case_saved(int index);
    return int'(ctrl_mem[index][59:48]);
  endfunction

  function automatic logic case_counted(int index);
    return ctrl_mem[index][60];
  endfunction

  function automatic logic [ADDR_W-1:0] case_hdr_addr(int index);
    return addr_mem[index][39:0];
  endfunction

  function automatic logic [ADDR_W-1:0] case_sig_addr(int index);
    return addr_mem[index][79:40];
  endfunction

  function automatic logic [ADDR_W-1:0] case_body_addr(int index);
    return addr_mem[index][119:80];
  endfunction

  function automatic logic [ADDR_W-1:0] case_merge_addr(int index);
    return addr_mem[index][159:120];
  endfunction

  function automatic int case_sb_bytes(int index);
    return int'(addr_mem[index][171:160]);
  endfunction

  function automatic skf_sb_fmt_t case_sb_fmt(int index);
    skf_sb_fmt_t sb_fmt;
    sb_fmt.plane  = ctrl_mem[index][62];
    sb_fmt.format = desc[ctrl_mem[index][3:0]].format;
    return sb_fmt;
  endfunction

  // three-region cases driven straight into the engine
  function automatic logic case_direct(int index);
    return direct_mem[index][0];
  endfunction

  function automatic logic case_tile_partial(int index);
    return direct_mem[index][1];
  endfunction

  function automatic logic case_cut(int index);
    return direct_mem[index][2];
  endfunction

  function automatic logic [NUM_TILES-1:0] case_changed(int index);
    return direct_mem[index][18:3];
  endfunction

  function automatic int case_buf_beats(int index);
    return int'(direct_mem[index][25:19]);
  endfunction

  function automatic int case_kept(int index);
    return int'(direct_mem[index][30:26]);
  endfunction

  function automatic int case_errors(int index);
    return int'(direct_mem[index][35:31]);
  endfunction

  function automatic int case_burst_first(int index);
    return int'(direct_mem[index][51:36]);
  endfunction

  function automatic int case_bursts(int index);
    return int'(direct_mem[index][59:52]);
  endfunction

  function automatic int case_beat_first(int index);
    return int'(direct_mem[index][75:60]);
  endfunction

  function automatic logic [NUM_TILES-1:0][SB_OFS_W-1:0] case_tile_offset(int index);
    return direct_mem[index][251:76];
  endfunction

  function automatic logic [NUM_TILES-1:0][SB_OFS_W-1:0] case_packed_offset(int index);
    return direct_mem[index][427:252];
  endfunction

  // compacted cases
  function automatic logic case_compact(int index);
    return pool_mem[index][0];
  endfunction

  function automatic logic case_alloc_fail(int index);
    return pool_mem[index][1];
  endfunction

  function automatic logic case_alloc(int index);
    return pool_mem[index][2];
  endfunction

  function automatic logic case_free_old(int index);
    return pool_mem[index][3];
  endfunction

  function automatic logic case_leak_old(int index);
    return pool_mem[index][4];
  endfunction

  function automatic logic case_merged(int index);
    return case_partial(index) || pool_mem[index][5];
  endfunction

  function automatic skf_block_t case_new_block(int index);
    return pool_mem[index][37:6];
  endfunction

  function automatic skf_block_t case_old_block(int index);
    return pool_mem[index][69:38];
  endfunction

  function automatic logic case_frees(int index);
    return pool_mem[index][70];
  endfunction

  function automatic skf_free_kind_e case_free_kind(int index);
    return skf_free_kind_e'(pool_mem[index][72:71]);
  endfunction

  function automatic skf_block_t case_free_block(int index);
    return pool_mem[index][104:73];
  endfunction

  function automatic logic case_logs(int index);
    return pool_mem[index][105];
  endfunction

  function automatic skf_pool_cause_e case_log_cause(int index);
    return skf_pool_cause_e'(pool_mem[index][107:106]);
  endfunction

  function automatic logic case_ring_write(int index);
    return pool_mem[index][108];
  endfunction

  function automatic logic [ADDR_W-1:0] case_ring_addr(int index);
    return pool_mem[index][148:109];
  endfunction

  function automatic logic case_ring_err(int index);
    return pool_mem[index][149];
  endfunction

  function automatic logic [STRB_W-1:0] case_ring_strobe(int index);
    return pool_mem[index][181:150];
  endfunction

  function automatic logic [31:0] case_ring_word(int index);
    return pool_mem[index][213:182];
  endfunction

  function automatic int case_ring_lane(int index);
    return int'(pool_mem[index][216:214]);
  endfunction

  function automatic logic case_stall(int index);
    return pool_mem[index][217];
  endfunction

  function automatic logic burst_ok(int burst);
    return burst_mem[burst][0];
  endfunction

  function automatic int burst_kind(int burst);
    return int'(burst_mem[burst][2:1]);
  endfunction

  function automatic logic [ADDR_W-1:0] burst_addr(int burst);
    return burst_mem[burst][42:3];
  endfunction

  function automatic int burst_beats(int burst);
    return int'(burst_mem[burst][50:43]);
  endfunction

  function automatic logic [ID_CLASS_W-1:0] id_class(logic [MST_ID_W-1:0] id);
    return id[MST_ID_W-1-:ID_CLASS_W];
  endfunction

  // FAILURE
  int errors = 0;

  task automatic fail(input string message);
    $display("FAIL tb_commit cycle %0d: %s", cycle, message);
    $fatal(1, "FAIL tb_commit");
  endtask

  // SCOREBOARD STATE
  int state[MaxCases];
  int case_ab[MaxCases];
  int case_entry[MaxCases];
  logic merged_seen[MaxCases];
  logic body_ok_seen[MaxCases];
  logic sig_ok_seen[MaxCases];
  logic hdr_ok_seen[MaxCases];
  logic poison_aw_seen[MaxCases];
  logic poison_ok_seen[MaxCases];
  int hdr_reads[MaxCases];
  logic retired_early[MaxCases];
  logic committed_elim[MaxCases];
  int reads_seen[MaxCases];
  int war_end[MaxCases];
  logic first_write_seen[MaxCases];
  logic held[MaxCases];
  int bursts_seen[MaxCases];  // AWs of a direct case so far
  int bursts_okay[MaxCases];  // its bursts answered OKAY
  int beats_next[MaxCases];  // its next expected W beat in the beat list
  int ab_owner[NumAb];
  int entry_case[NumCommit];
  logic [DATA_W-1:0] ab_ram[NumAb*MaxBodyBeats];
  int next_close = 0;
  int next_encode = 0;
  int done_count = 0;
  int wr_err_count = 0;
  int rd_err_count = 0;
  int max_live = 0;
  longint saved_total[NUM_SURF];
  int elim_total[NUM_SURF];
  longint kept_total[NUM_SURF];
  logic cut_request = 1'b0;  // a direct case asks for a reset after its last burst
  int resets = 0;
  int retire_cycle[MaxCases];  // cycle of the header update, -1 before
  logic free_seen[MaxCases];
  logic log_seen[MaxCases];
  logic ring_b_seen[MaxCases];
  int frees_taken = 0;
  int logs_taken = 0;
  int ring_writes = 0;
  int ring_bs = 0;
  int free_stalls = 0;
  int max_free_wait = 0;  // retired cases whose free request is not yet taken

  function automatic logic key_busy(int index);
    for (int other = 0; other < index; other++) begin
      if (state[other] != CaseDone && state[other] != CaseIdle && case_key(
              other
          ) == case_key(
              index
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int free_ab();
    for (int ab = 0; ab < NumAb; ab++) begin
      if (ab_owner[ab] < 0) return ab;
    end
    return -1;
  endfunction

  // case whose commit is in flight at an address, -1 when none
  function automatic int case_at(logic [ADDR_W-1:0] addr, int kind);
    for (int index = 0; index < num_cases; index++) begin
      if (state[index] >= CaseStarted && state[index] < CaseDone && !case_direct(index)) begin
        if (kind == WrBody && case_body_beats(index) != 0 && case_body_addr(index) == addr)
          return index;
        if (kind == WrSig && case_sig_addr(index) == addr) return index;
        if (kind == WrHdr && case_hdr_addr(index) == addr) return index;
      end
    end
    return -1;
  endfunction

  // MEMORY MODEL
  logic [DATA_W-1:0] mem[MemBeats];

  // read bursts waiting for their data phase
  logic [MST_ID_W-1:0] read_id[QueueDepth];
  logic [ADDR_W-1:0] read_addr[QueueDepth];
  int read_len[QueueDepth];
  logic read_err[QueueDepth];
  int read_time[QueueDepth];
  int read_head = 0;
  int read_tail = 0;
  int r_beat = 0;

  // write bursts in AW order
  logic [MST_ID_W-1:0] write_id[QueueDepth];
  logic [ADDR_W-1:0] write_addr[QueueDepth];
  int write_len[QueueDepth];
  logic write_err[QueueDepth];
  logic write_poison[QueueDepth];
  int write_head = 0;
  int write_tail = 0;
  int w_beat = 0;

  // responses in completion order
  logic [MST_ID_W-1:0] resp_id[QueueDepth];
  logic [ADDR_W-1:0] resp_addr[QueueDepth];
  logic resp_err[QueueDepth];
  logic resp_poison[QueueDepth];
  int resp_time[QueueDepth];
  int resp_head = 0;
  int resp_tail = 0;

  // The first header reads of a case fail as many times as the case asks.
  function automatic logic read_fails(logic [ADDR_W-1:0] addr);
    int index;
    index = case_at(addr, WrHdr);
    if (index >= 0 && state[index] < CaseCommitted) begin
      hdr_reads[index]++;
      if (hdr_reads[index] <= case_hdr_rd_fails(index)) return 1'b1;
    end
    index = case_at(addr, WrSig);
    if (index >= 0 && case_sig_rd_err(index) && state[index] < CaseCommitted) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic write_fails(logic [ADDR_W-1:0] addr);
    int index;
    index = case_at(addr, WrBody);
    if (index >= 0 && case_wr_err(index) == WrBody) return 1'b1;
    index = case_at(addr, WrSig);
    if (index >= 0 && case_wr_err(index) == WrSig) return 1'b1;
    index = case_at(addr, WrHdr);
    if (index >= 0 && case_wr_err(index) == WrHdr) return 1'b1;
    return 1'b0;
  endfunction

  // AR and R
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
    end else begin
      ar_ready <= ($urandom_range(0, 9) < 7);
      if (ar_valid && ar_ready) begin
        if (id_class(ar.id) != ID_WRP) fail("prefetch AR with a wrong ID class");
        if (ar.size != 3'd5 || ar.burst != BURST_INCR) fail("prefetch AR size or burst");
        read_id[read_tail%QueueDepth]   = ar.id;
        read_addr[read_tail%QueueDepth] = ar.addr;
        read_len[read_tail%QueueDepth]  = int'(ar.len);
        read_err[read_tail%QueueDepth]  = read_fails(ar.addr);
        read_time[read_tail%QueueDepth] = cycle + Latency;
        read_tail++;
      end
      r_valid <= 1'b0;
      if (read_head != read_tail && read_time[read_head%QueueDepth] <= cycle && $urandom_range(
              0, 9
          ) < 8) begin
        r.id <= read_id[read_head%QueueDepth];
        // failed reads still carry the stored data, so only the response marks them
        r.data <= mem[16'((read_addr[read_head%QueueDepth]>>5)+ADDR_W'(r_beat))];
        r.resp <= read_err[read_head%QueueDepth] ? RESP_SLVERR : RESP_OKAY;
        r.last <= (r_beat == read_len[read_head%QueueDepth]);
        r_valid <= 1'b1;
        if (r_beat == read_len[read_head%QueueDepth]) begin
          r_beat = 0;
          read_head++;
        end else begin
          r_beat++;
        end
      end
    end
  end

  // AW, W and B
  // Writes of a direct case are told apart by entry and checked against its expected bursts in
  // order. Those of the other cases are told apart by address.
  int write_case[QueueDepth];  // direct case of the burst, -1 for the others
  int write_burst[QueueDepth];  // its index in the burst list
  int write_beat[QueueDepth];  // its first beat in the beat list
  logic write_drop[QueueDepth];  // issued after the reset point of a cut case
  int resp_case[QueueDepth];
  int resp_burst[QueueDepth];
  int write_free[QueueDepth];  // case of a ring entry write, -1 for the others
  int resp_free[QueueDepth];

  // ring entry writes handed to the engine, in order
  int ring_case[QueueDepth];
  int ring_head = 0;
  int ring_tail = 0;

  function automatic int direct_case_of(logic [MST_ID_W-1:0] id);
    int index;
    index = entry_case[id[EntryW-1:0]];
    if (index >= 0 && case_direct(index) && state[index] == CaseCommitted) return index;
    return -1;
  endfunction

  function automatic logic [DATA_W-1:0] strobe_bits(logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] bits;
    for (int lane = 0; lane < STRB_W; lane++) bits[8*lane+:8] = {8{strb[lane]}};
    return bits;
  endfunction

  always @(posedge clk) begin
    int index;
    int burst;
    logic [DATA_W-1:0] mask;
    logic [287:0] expect_beat;
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
    end else begin
      aw_ready <= ($urandom_range(0, 9) < 7);
      w_ready  <= ($urandom_range(0, 9) < 7);

      // first write of a commit held by a reader
      if (aw_valid && aw.id != FreeWriteId) begin
        index = direct_case_of(aw.id);
        if (index < 0) index = case_at(aw.addr, WrBody);
        if (index < 0) index = case_at(aw.addr, WrSig);
        if (index < 0) index = case_at(aw.addr, WrHdr);
        if (index >= 0 && !first_write_seen[index] && state[index] == CaseCommitted) begin
          first_write_seen[index] = 1'b1;
          if (held[index] && (war_end[index] < 0 || cycle < war_end[index] + 3))
            fail($sformatf("case %0d first write before the reader left", index));
        end
      end

      if (aw_valid && aw_ready) begin
        if (id_class(aw.id) != ID_BODY) fail("commit AW with a wrong ID class");
        if (aw.size != 3'd5 || aw.burst != BURST_INCR) fail("commit AW size or burst");
        write_poison[write_tail%QueueDepth] = 1'b0;
        write_case[write_tail%QueueDepth] = -1;
        write_drop[write_tail%QueueDepth] = 1'b0;
        write_free[write_tail%QueueDepth] = -1;
        index = (aw.id == FreeWriteId) ? -1 : direct_case_of(aw.id);
        if (aw.id == FreeWriteId) begin
          // ring entry write: one beat at the 32-byte line of the entry, after the commit retired
          if (ring_head == ring_tail) fail("ring entry write that the pool did not issue");
          index = ring_case[ring_head%QueueDepth];
          ring_head++;
          if (aw.addr != (case_ring_addr(index) & ~ADDR_W'(BEAT_BYTES - 1)) || aw.len != 8'd0)
            fail($sformatf(
                 "case %0d ring entry write AW %h len %0d, expected %h and one beat",
                 index,
                 aw.addr,
                 aw.len,
                 case_ring_addr(
                     index
                 )
                 ));
          if (retire_cycle[index] < 0 || (case_free_kind(index) == FREE_OLD && !hdr_ok_seen[index]))
            fail($sformatf("case %0d ring entry write before its commit ended", index));
          write_free[write_tail%QueueDepth] = index;
          write_err[write_tail%QueueDepth]  = case_ring_err(index);
          ring_writes++;
        end else if (index >= 0) begin
          burst = case_burst_first(index) + bursts_seen[index];
          if (bursts_seen[index] >= case_bursts(index)) begin
            if (!case_cut(index))
              fail($sformatf("case %0d writes more bursts than expected", index));
            write_drop[write_tail%QueueDepth] = 1'b1;
            burst = -1;
          end else begin
            if (aw.addr != burst_addr(burst) || int'(aw.len) + 1 != burst_beats(burst))
              fail($sformatf(
                   "case %0d burst %0d AW %h len %0d, expected %h and %0d beats",
                   index,
                   bursts_seen[index],
                   aw.addr,
                   aw.len,
                   burst_addr(
                       burst
                   ),
                   burst_beats(
                       burst
                   )
                   ));
            // the header goes out only after every earlier burst of the commit returned OKAY
            if (burst_kind(burst) == KindHdr && bursts_okay[index] != bursts_seen[index])
              fail($sformatf("case %0d header AW before every B of its commit", index));
            write_poison[write_tail%QueueDepth] = (burst_kind(burst) == KindPoison);
            write_beat[write_tail%QueueDepth]   = case_beat_first(index) + beats_next[index];
            beats_next[index] += burst_beats(burst);
          end
          write_case[write_tail%QueueDepth]  = index;
          write_burst[write_tail%QueueDepth] = burst;
          write_err[write_tail%QueueDepth]   = (burst >= 0) && !burst_ok(burst);
          bursts_seen[index]++;
        end else begin
          write_err[write_tail%QueueDepth] = write_fails(aw.addr);
          index = case_at(aw.addr, WrHdr);
          if (index >= 0 && state[index] == CaseCommitted) begin
            if (aw.len != 8'd0) fail("header AW length");
            if (case_poison(index) && !poison_aw_seen[index]) begin
              if (sig_ok_seen[index] || body_ok_seen[index])
                fail($sformatf("case %0d poisoned header after its data", index));
              poison_aw_seen[index] = 1'b1;
              write_poison[write_tail%QueueDepth] = 1'b1;
              write_err[write_tail%QueueDepth] = case_poison_err(index);
            end else if (!sig_ok_seen[index] || (!case_solid(index) && !body_ok_seen[index])) begin
              fail($sformatf("case %0d header AW before its body and signature B", index));
            end
          end
          // a poisoned case writes body and signatures only after the poisoned header's OKAY
          index = case_at(aw.addr, WrBody);
          if (index < 0) index = case_at(aw.addr, WrSig);
          if (index >= 0 && state[index] == CaseCommitted && case_poison(
                  index
              ) && !poison_ok_seen[index])
            fail($sformatf("case %0d data AW before the poisoned header B", index));
        end
        write_id[write_tail%QueueDepth]   = aw.id;
        write_addr[write_tail%QueueDepth] = aw.addr;
        write_len[write_tail%QueueDepth]  = int'(aw.len);
        write_tail++;
      end

      if (w_valid && w_ready) begin
        if (write_head == write_tail) fail("W beat without an AW");
        if (w.last != (w_beat == write_len[write_head%QueueDepth])) fail("W last misplaced");
        if (write_poison[write_head%QueueDepth] && w.data != HDR_POISON)
          fail("poisoned header data");
        index = write_case[write_head%QueueDepth];
        mask  = strobe_bits(w.strb);
        if (write_free[write_head%QueueDepth] >= 0) begin
          index = write_free[write_head%QueueDepth];
          expect_beat[255:0] = DATA_W'(case_ring_word(index)) << (32 * case_ring_lane(index));
          if (w.strb != case_ring_strobe(index) || (w.data & mask) != (expect_beat[255:0] & mask))
            fail($sformatf(
                 "case %0d ring entry beat %h strobe %h, expected %h strobe %h",
                 index,
                 w.data,
                 w.strb,
                 expect_beat[255:0],
                 case_ring_strobe(
                     index
                 )
                 ));
          index = -1;
        end else if (index < 0) begin
          if (w.strb != '1) fail("W strobe not all ones");
        end else if (!write_drop[write_head%QueueDepth]) begin
          expect_beat = beat_mem[write_beat[write_head%QueueDepth]+w_beat];
          if (w.strb != expect_beat[287:256] || (w.data & mask) != (expect_beat[255:0] & mask))
            fail($sformatf(
                 "case %0d burst at %h beat %0d: data %h strobe %h, expected %h strobe %h",
                 index,
                 write_addr[write_head%QueueDepth],
                 w_beat,
                 w.data,
                 w.strb,
                 expect_beat[255:0],
                 expect_beat[287:256]
                 ));
        end
        if (!write_err[write_head%QueueDepth] && !write_drop[write_head%QueueDepth]) begin
          mem[16'((write_addr[write_head%QueueDepth]>>5)+ADDR_W'(w_beat))] =
              (mem[16'((write_addr[write_head%QueueDepth]>>5)+ADDR_W'(w_beat))] & ~mask) |
              (w.data & mask);
        end
        if (w.last) begin
          // a cut case resets the block once its last expected burst has been written
          if (index >= 0 && case_cut(
                  index
              ) && write_burst[write_head%QueueDepth] == case_burst_first(
                  index
              ) + case_bursts(
                  index
              ) - 1)
            cut_request = 1'b1;
          resp_id[resp_tail%QueueDepth] = write_id[write_head%QueueDepth];
          resp_addr[resp_tail%QueueDepth] = write_addr[write_head%QueueDepth];
          resp_err[resp_tail%QueueDepth] = write_err[write_head%QueueDepth];
          resp_poison[resp_tail%QueueDepth] = write_poison[write_head%QueueDepth];
          resp_case[resp_tail%QueueDepth] = index;
          resp_burst[resp_tail%QueueDepth] = write_burst[write_head%QueueDepth];
          resp_free[resp_tail%QueueDepth] = write_free[write_head%QueueDepth];
          resp_time[resp_tail%QueueDepth] = cycle + Latency + $urandom_range(0, 3);
          resp_tail++;
          write_head++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      b_valid <= 1'b0;
      if (resp_head != resp_tail && resp_time[resp_head%QueueDepth] <= cycle && $urandom_range(
              0, 9
          ) < 8) begin
        b.id <= resp_id[resp_head%QueueDepth];
        b.resp <= resp_err[resp_head%QueueDepth] ? RESP_SLVERR : RESP_OKAY;
        b_valid <= 1'b1;
        index = resp_case[resp_head%QueueDepth];
        if (resp_free[resp_head%QueueDepth] >= 0) begin
          ring_b_seen[resp_free[resp_head%QueueDepth]] = 1'b1;
        end else if (index >= 0) begin
          if (!resp_err[resp_head%QueueDepth] && resp_burst[resp_head%QueueDepth] >= 0) begin
            bursts_okay[index]++;
            if (burst_kind(resp_burst[resp_head%QueueDepth]) == KindHdr) hdr_ok_seen[index] = 1'b1;
          end
        end else if (!resp_err[resp_head%QueueDepth]) begin
          index = case_at(resp_addr[resp_head%QueueDepth], WrBody);
          if (index >= 0) body_ok_seen[index] = 1'b1;
          index = case_at(resp_addr[resp_head%QueueDepth], WrSig);
          if (index >= 0) sig_ok_seen[index] = 1'b1;
          index = case_at(resp_addr[resp_head%QueueDepth], WrHdr);
          if (index >= 0 && resp_poison[resp_head%QueueDepth]) poison_ok_seen[index] = 1'b1;
          else if (index >= 0) hdr_ok_seen[index] = 1'b1;
        end
        resp_head++;
      end
    end
  end

  // POOL MODEL
  // Free requests are taken with random backpressure and now and then a long stall, which fills the
  // engine's free queue. A free of a block is answered with that case's ring entry write.
  function automatic int free_case(skf_free_req_t request);
    int leak_case;
    leak_case = -1;
    for (int index = 0; index < num_cases; index++) begin
      if (case_compact(
              index
          ) && case_frees(
              index
          ) && !free_seen[index] && case_free_kind(
              index
          ) == request.kind) begin
        if (request.kind != FREE_LEAK && case_free_block(index) == request.block) return index;
        // leaks name no block, so the one of the earliest retirement is taken
        if (request.kind == FREE_LEAK && retire_cycle[index] >= 0 &&
            (leak_case < 0 || retire_cycle[index] < retire_cycle[leak_case]))
          leak_case = index;
      end
    end
    return leak_case;
  endfunction

  int ring_time[QueueDepth];
  int ring_issue = 0;  // next ring entry write to offer

  always @(posedge clk) begin
    int index;
    skf_block_t block;
    if (!rst_n) begin
      free_req_ready <= 1'b0;
      free_wr_valid  <= 1'b0;
      free_wr        <= '0;
    end else begin
      if (free_stalls > 0) begin
        free_stalls--;
        free_req_ready <= 1'b0;
      end else begin
        if ($urandom_range(0, 499) == 0) free_stalls = $urandom_range(100, 400);
        free_req_ready <= ($urandom_range(0, 9) < 6);
      end
      if (free_req_valid && free_req_ready) begin
        index = free_case(free_req);
        if (index < 0)
          fail($sformatf(
               "free request kind %0d block %h that no case expects", free_req.kind, free_req.block
               ));
        if (retire_cycle[index] < 0 || cycle <= retire_cycle[index])
          fail($sformatf("case %0d free request before its header update", index));
        free_seen[index] = 1'b1;
        frees_taken++;
        if (case_ring_write(index)) begin
          ring_case[ring_tail%QueueDepth] = index;
          ring_time[ring_tail%QueueDepth] = cycle + $urandom_range(1, 20);
          ring_tail++;
        end else if (case_free_kind(index) != FREE_LEAK) begin
          fail($sformatf("case %0d free without its ring entry write", index));
        end
      end

      // ring entry writes, offered in order
      if (free_wr_valid && free_wr_ready) ring_issue++;
      if (!free_wr_valid || free_wr_ready) begin
        free_wr_valid <= 1'b0;
        if (ring_issue < ring_tail && ring_time[ring_issue%QueueDepth] <= cycle) begin
          index = ring_case[ring_issue%QueueDepth];
          block = case_free_block(index);
          free_wr.addr   <= case_ring_addr(index);
          free_wr.offset <= block.offset;
          free_wr_valid  <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    int waiting;
    waiting = 0;
    for (int index = 0; index < num_cases; index++) begin
      if (case_compact(index) && case_frees(index) && retire_cycle[index] >= 0 && !free_seen[index])
        waiting++;
    end
    if (waiting > max_free_wait) max_free_wait = waiting;
  end

  // responses of ring entry writes go to the pool side in order, never to the commit entries
  always @(posedge clk) begin
    if (rst_n) begin
      if (free_b_valid != (b_valid && b.id == FreeWriteId)) fail("ring entry write B misrouted");
      if (free_b_valid) begin
        if (free_b_resp != b.resp) fail("ring entry write response");
        ring_bs++;
      end
    end
  end

  // pool log
  always @(posedge clk) begin
    int   index;
    logic landed;
    if (rst_n && pool_log_valid) begin
      index = -1;
      for (int other = num_cases - 1; other >= 0; other--) begin
        if (case_compact(
                other
            ) && case_logs(
                other
            ) && !log_seen[other] && case_key(
                other
            ) == pool_log.key && state[other] >= CaseCommitted)
          index = other;
      end
      if (index < 0)
        fail($sformatf("pool log of surface %0d SB %0d", pool_log.key.surf, pool_log.key.sb));
      if (pool_log.cause != case_log_cause(index))
        fail($sformatf("case %0d pool log cause", index));
      // a leak is logged with the header update of its retirement, or later
      landed = hdr_ok_seen[index] && (retire_cycle[index] >= 0 || (hdr_update_valid &&
                                                                  hdr_update.key == pool_log.key));
      if (pool_log.cause == POOL_CAUSE_OLD && !landed)
        fail($sformatf("case %0d leak logged before its header landed", index));
      log_seen[index] = 1'b1;
      logs_taken++;
    end
  end

  // BLOCK ALLOCATOR
  // Allocation k takes the first unused block of the smallest class from the minimum up that holds
  // one visible at k, and fails when no class does. Blocks are laid out so that the order of the
  // answers is known ahead, as long as the signature cache allocates in case order.
  int allocs_done = 0;
  logic block_used[MaxAllocs];

  function automatic int alloc_pick(skf_class_t min_class);
    logic [63:0] entry;
    int pick;
    int pick_class;
    pick = -1;
    pick_class = NUM_CLASSES;
    for (int block = num_alloc_blocks - 1; block >= 0; block--) begin
      entry = alloc_block_mem[block];
      if (!block_used[block] && entry[31:28] >= min_class && entry[63:32] <= allocs_done &&
          entry[31:28] <= pick_class) begin
        pick = block;
        pick_class = entry[31:28];
      end
    end
    return pick;
  endfunction

  // The answer is valid in the cycle of ready, so it is formed at the falling edge.
  int alloc_answer;

  always @(negedge clk) begin
    alloc_answer = alloc_pick(alloc_req.min_class);
    if (alloc_answer >= 0) alloc_rsp <= {1'b1, alloc_block_mem[alloc_answer][31:0]};
    else alloc_rsp <= '0;
  end

  always @(posedge clk) begin
    int block;
    int expect_class;
    if (!rst_n) begin
      alloc_ready <= 1'b0;
    end else begin
      alloc_ready <= ($urandom_range(0, 9) < 6);
      if (alloc_valid && alloc_ready) begin
        if (allocs_done >= num_allocs) fail("more allocations than the compacted cases need");
        expect_class = int'(alloc_mem[allocs_done][3:0]);
        if (int'(alloc_req.min_class) != expect_class)
          fail($sformatf(
               "allocation %0d for class %0d, expected %0d",
               allocs_done,
               int'(alloc_req.min_class),
               expect_class
               ));
        block = alloc_pick(alloc_req.min_class);
        if ((block >= 0) != alloc_mem[allocs_done][4] || alloc_rsp.ok != (block >= 0))
          fail($sformatf("allocation %0d answered %0d", allocs_done, block));
        if (block >= 0) block_used[block] = 1'b1;
        allocs_done++;
      end
    end
  end

  // WRITE-AFTER-READ MODEL
  // Busy answers for the key presented two cycles earlier, as the read side may.
  skf_key_t war_key_d1;
  skf_key_t war_key_d2;
  logic war_valid_d1;
  logic war_valid_d2;
  int war_case = -1;
  int war_left = 0;
  logic war_blocked = 1'b0;
  skf_key_t war_block_key = '0;

  always @(posedge clk) begin
    war_key_d1   <= war_key;
    war_key_d2   <= war_key_d1;
    war_valid_d1 <= war_key_valid;
    war_valid_d2 <= war_valid_d1;
    if (war_blocked) begin
      if (war_left <= 1) begin
        war_blocked = 1'b0;
        war_end[war_case] = cycle;
      end else begin
        war_left--;
      end
    end
  end

  assign war_busy = war_blocked && war_valid_d2 && (war_key_d2 == war_block_key);

  // BUFFER SIDE
  // start, close and encode, each in case order
  initial begin : driver
    int ab;
    prefetch_start_valid = 1'b0;
    prefetch_start = '0;
    wait (rst_n);
    for (int index = 0; index < num_cached; index++) begin
      forever begin
        @(posedge clk);
        ab = free_ab();
        if (ab >= 0 && !key_busy(index)) break;
      end
      ab_owner[ab]   = index;
      case_ab[index] = ab;
      for (int beat = 0; beat < MaxBodyBeats; beat++) begin
        ab_ram[ab*MaxBodyBeats+beat] = body_mem[index*MaxBodyBeats+beat];
      end
      state[index] = CaseStarted;
      prefetch_start.ab <= AB_IDX_W'(ab);
      prefetch_start.key <= case_key(index);
      prefetch_start.sb_fmt <= case_sb_fmt(index);
      prefetch_start_valid <= 1'b1;
      @(posedge clk);
      prefetch_start_valid <= 1'b0;
    end
  end

  initial begin : closer
    int delay;
    ab_close_valid = 1'b0;
    ab_close = '0;
    wait (rst_n);
    while (next_close < num_cached) begin
      @(posedge clk);
      if (state[next_close] == CaseStarted) begin
        delay = $urandom_range(1, 60);
        repeat (delay) @(posedge clk);
        ab_close.ab <= AB_IDX_W'(case_ab[next_close]);
        ab_close.partial <= case_partial(next_close);
        ab_close_valid <= 1'b1;
        state[next_close] = CaseClosed;
        @(posedge clk);
        ab_close_valid <= 1'b0;
        next_close++;
      end
    end
  end

  task automatic send_sig_result(input int index);
    int gap;
    sig_result.ab <= AB_IDX_W'(case_ab[index]);
    sig_result.crc <= crc_mem[index];
    sig_result_valid <= 1'b1;
    @(posedge clk);
    sig_result_valid <= 1'b0;
    gap = $urandom_range(0, 4);
    repeat (gap) @(posedge clk);
  endtask

  task automatic send_enc_result(input int index);
    int gap;
    enc_result.ab <= AB_IDX_W'(case_ab[index]);
    enc_result.solid <= case_solid(index);
    enc_result.len <= ctrl_mem[index][191:64];
    enc_result.colour <= ctrl_mem[index][255:192];
    enc_result.body_beats <= BEATS_W'(case_body_beats(index));
    enc_result_valid <= 1'b1;
    @(posedge clk);
    enc_result_valid <= 1'b0;
    gap = $urandom_range(0, 4);
    repeat (gap) @(posedge clk);
  endtask

  initial begin : encoder
    int   delay;
    logic sig_first;
    sig_result_valid = 1'b0;
    enc_result_valid = 1'b0;
    sig_result = '0;
    enc_result = '0;
    wait (rst_n);
    while (next_encode < num_cached) begin
      @(posedge clk);
      if (state[next_encode] >= CaseClosed && (!case_partial(
              next_encode
          ) || merged_seen[next_encode])) begin
        delay = $urandom_range(1, 20);
        repeat (delay) @(posedge clk);
        sig_first = 1'($urandom_range(0, 1));
        if (sig_first) begin
          send_sig_result(next_encode);
          send_enc_result(next_encode);
        end else begin
          send_enc_result(next_encode);
          send_sig_result(next_encode);
        end
        next_encode++;
      end
    end
  end

  // DIRECT SIDE
  // Three-region commits go straight to the engine, in case order, once the signature cache has
  // drained. A cut case runs alone and ends in a reset.
  task automatic send_direct(input int index, input int ab);
    direct_req.ab <= AB_IDX_W'(ab);
    direct_req.key <= case_key(index);
    direct_req.eliminate <= case_eliminate(index);
    direct_req.merged <= case_merged(index);
    direct_req.poison <= 1'b0;
    direct_req.partial <= case_tile_partial(index);
    direct_req.changed <= case_changed(index);
    direct_req.new_len <= ctrl_mem[index][191:64];
    direct_req.packed_offset <= case_packed_offset(index);
    direct_req.tile_offset <= case_tile_offset(index);
    direct_req.hdr_addr <= case_hdr_addr(index);
    direct_req.body_addr <= case_body_addr(index);
    direct_req.sig_addr <= case_sig_addr(index);
    direct_req.body_beats <= BEATS_W'(case_body_beats(index));
    direct_req.sb_bytes <= (SB_OFS_W + 1)'(case_sb_bytes(index));
    direct_req.hdr <= exp_hdr_mem[index];
    direct_req.sig <= crc_mem[index];
    direct_req.compact <= case_compact(index);
    direct_req.alloc_fail <= case_alloc_fail(index);
    direct_req.alloc <= case_alloc(index);
    direct_req.new_block <= case_new_block(index);
    direct_req.free_old <= case_free_old(index);
    direct_req.leak_old <= case_leak_old(index);
    direct_req.old_block <= case_old_block(index);
    direct_req_valid <= 1'b1;
    do @(posedge clk); while (!commit_req_ready);
    direct_req_valid <= 1'b0;
  endtask

  initial begin : direct_driver
    int ab;
    direct_req_valid = 1'b0;
    direct_req = '0;
    wait (rst_n);
    wait (num_cases > 0 && done_count == num_cached);
    direct_phase = 1'b1;
    for (int index = num_cached; index < num_cases; index++) begin
      forever begin
        @(posedge clk);
        ab = free_ab();
        if (rst_n && ab >= 0 && !key_busy(index) && !direct_blocked(index)) break;
      end
      ab_owner[ab]   = index;
      case_ab[index] = ab;
      for (int beat = 0; beat < MaxBodyBeats; beat++) begin
        ab_ram[ab*MaxBodyBeats+beat] = body_mem[index*MaxBodyBeats+beat];
      end
      state[index] = CaseClosed;
      send_direct(index, ab);
    end
  end

  // A cut case waits for every earlier case and an idle engine, and later cases wait for it.
  function automatic logic direct_blocked(int index);
    for (int other = num_cached; other < index; other++) begin
      if (state[other] != CaseDone && (case_cut(other) || case_cut(index))) return 1'b1;
    end
    return case_cut(index) && !engine_idle;
  endfunction

  // The reset drops every transfer in flight and the testbench state that mirrors the block.
  always @(posedge clk) begin
    if (cut_request) begin
      cut_request = 1'b0;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      read_head  = read_tail;
      r_beat     = 0;
      write_head = write_tail;
      w_beat     = 0;
      resp_head  = resp_tail;
      for (int index = num_cached; index < num_cases; index++) begin
        if (state[index] == CaseCommitted) begin
          if (!case_cut(index)) fail($sformatf("case %0d in flight at a reset", index));
          state[index] = CaseDone;
          done_count++;
        end
      end
      for (int ab = 0; ab < NumAb; ab++) ab_owner[ab] = -1;
      for (int entry = 0; entry < NumCommit; entry++) entry_case[entry] = -1;
      war_blocked = 1'b0;
      resets++;
      rst_n <= 1'b1;
    end
  end

  // merge sink
  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      merge_req_ready <= 1'b0;
    end else begin
      merge_req_ready <= ($urandom_range(0, 9) < 5);
      if (merge_req_valid && merge_req_ready) begin
        index = ab_owner[merge_req.ab];
        if (index < 0 || !case_partial(index) || merged_seen[index])
          fail("merge request for a buffer that needs none");
        if (merge_req.key != case_key(index)) fail("merge key");
        if (merge_req.sb_fmt != case_sb_fmt(index)) fail("merge SB format");
        if (merge_req.hdr_err != case_hdr_rd_twice(index)) fail("merge header error flag");
        if (!case_hdr_rd_twice(index)) begin
          if (merge_req.hdr != old_hdr_mem[index]) fail("merge old header");
        end
        merged_seen[index] = 1'b1;
      end
    end
  end

  // buffer beats that hold a byte of a changed record
  function automatic logic record_beat(int index, int beat);
    logic [NUM_TILES-1:0][SB_OFS_W-1:0] packed_offset;
    logic [NUM_TILES-1:0] changed;
    int first;
    int last;
    packed_offset = case_packed_offset(index);
    changed = case_changed(index);
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      if (changed[tile]) begin
        first = int'(packed_offset[tile]);
        last  = first + int'(ctrl_mem[index][64+8*tile+:8]) - 1;
        if (beat >= first / 32 && beat <= last / 32) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // buffer reads and releases
  always @(posedge clk) begin
    int index;
    if (ab_read_valid) begin
      index = ab_owner[ab_read.ab];
      if (index < 0 || state[index] != CaseCommitted) fail("read of a buffer not committed");
      if (case_direct(index) && case_tile_partial(index)) begin
        if (!record_beat(index, int'(ab_read.beat)))
          fail($sformatf(
               "case %0d reads buffer beat %0d outside its changed records", index, ab_read.beat));
      end else begin
        if (int'(ab_read.beat) >= case_body_beats(index)) fail("read past the body");
        if (int'(ab_read.beat) != reads_seen[index]) fail("body beats out of order");
      end
      reads_seen[index]++;
      ab_read_data <= ab_ram[ab_read.ab*MaxBodyBeats+ab_read.beat];
    end else begin
      ab_read_data <= {8{$urandom}};
    end
    if (ab_release_valid) begin
      index = ab_owner[ab_release];
      if (index < 0) fail("release of a free buffer");
      if (state[index] != CaseCommitted) fail("release before the commit");
      if (case_direct(index) && case_tile_partial(index)) begin
        if (bursts_seen[index] < $countones(case_changed(index)))
          fail($sformatf("case %0d buffer released before its last tile burst", index));
      end else if (reads_seen[index] != ((committed_elim[index] || case_poison_err(
              index
          )) ? 0 : case_body_beats(
              index
          ))) begin
        fail("release before the last body beat");
      end
      if (!committed_elim[index] && case_entry[index] < 0) fail("release before the entry");
      if (case_poison_err(index) && case_body_beats(index) != 0 && !retired_early[index])
        fail("unread buffer released before the failed poisoned header retired");
      ab_owner[ab_release] = -1;
      if (committed_elim[index] || retired_early[index]) begin
        state[index] = CaseDone;
        done_count++;
      end
    end
  end

  // COMMIT CHECKS
  always @(posedge clk) begin
    int index;
    if (commit_req_valid && commit_req_ready) begin
      index = ab_owner[commit_req.ab];
      if (index < 0 || state[index] != CaseClosed) fail("commit of a buffer not closed");
      if (commit_req.key != case_key(index)) fail("commit key");
      if (commit_req.eliminate != case_eliminate(index))
        fail($sformatf(
             "case %0d elimination %0d, expected %0d",
             index,
             commit_req.eliminate,
             case_eliminate(
                 index
             )
             ));
      if (commit_req.merged != case_merged(index)) fail("commit merged flag");
      if (commit_req.compact != case_compact(
              index
          ) || commit_req.alloc_fail != case_alloc_fail(
              index
          ) || commit_req.free_old != case_free_old(
              index
          ) || commit_req.leak_old != case_leak_old(
              index
          ) || commit_req.alloc != case_alloc(
              index
          ))
        fail($sformatf("case %0d pool flags of the commit", index));
      if (commit_req.alloc && commit_req.new_block != case_new_block(index))
        fail($sformatf("case %0d new block %h", index, commit_req.new_block));
      if (commit_req.free_old && commit_req.old_block != case_old_block(index))
        fail($sformatf("case %0d old block %h", index, commit_req.old_block));
      if (!commit_req.eliminate) begin
        if (commit_req.hdr != exp_hdr_mem[index])
          fail($sformatf(
               "case %0d header %h, expected %h", index, commit_req.hdr, exp_hdr_mem[index]));
        if (commit_req.hdr_addr != case_hdr_addr(index)) fail("commit header address");
        if (commit_req.sig_addr != case_sig_addr(index)) fail("commit signature address");
        if (commit_req.body_addr != case_body_addr(index)) fail("commit body address");
        if (int'(commit_req.body_beats) != case_body_beats(index)) fail("commit body beats");
        if (commit_req.sig != crc_mem[index]) fail("commit signatures");
        if (commit_req.poison != case_poison(index)) fail("commit poison flag");
      end
      if (int'(commit_req.sb_bytes) != case_sb_bytes(index)) fail("commit SB size");
      // neither an eliminated SB nor one that got no block takes an entry
      committed_elim[index] = commit_req.eliminate || commit_req.alloc_fail;
      if (case_stall(index)) free_stalls = FreeStall;
      state[index] = CaseCommitted;
    end

    if (ce_alloc_valid) begin
      index = ab_owner[ce_alloc.ab];
      if (index < 0 || state[index] != CaseCommitted || committed_elim[index])
        fail("entry for a buffer not committed");
      if (!ce_valid[ce_alloc.entry] || ce_key[ce_alloc.entry] != case_key(index))
        fail("entry state at allocation");
      case_entry[index] = int'(ce_alloc.entry);
      entry_case[ce_alloc.entry] = index;
      // one commit is held at a time; a later request while it waits goes unheld
      if (case_war(index) != 0 && !war_blocked) begin
        held[index] = 1'b1;
        war_case = index;
        war_left = case_war(index);
        war_block_key = case_key(index);
        war_blocked = 1'b1;
        war_end[index] = -1;
      end
    end

    if (ce_retire != '0) begin
      if (!$onehot(ce_retire)) fail("two retirements in one cycle");
      if (!hdr_update_valid) fail("retirement without a header update");
      for (int entry = 0; entry < NumCommit; entry++) begin
        if (ce_retire[entry]) begin
          index = entry_case[entry];
          if (index < 0 || state[index] != CaseCommitted) fail("retirement of an idle entry");
          if (ce_valid[entry]) fail("entry still valid at retirement");
          if (hdr_update.key != case_key(index)) fail("header update key");
          retire_cycle[index] = cycle;
          if (hdr_update.drop != case_drop(index)) fail($sformatf("case %0d drop flag", index));
          if (!hdr_update.drop) begin
            if (hdr_update.hdr != exp_hdr_mem[index]) fail("header update contents");
            if (!hdr_ok_seen[index]) fail("retirement before the header B");
          end
          if (!case_drop(index) && !hdr_ok_seen[index]) fail("header never written");
          if (case_direct(index) && bursts_seen[index] != case_bursts(index))
            fail($sformatf(
                 "case %0d retired after %0d of %0d bursts",
                 index,
                 bursts_seen[index],
                 case_bursts(
                     index
                 )
                 ));
          if (case_poison(index) && !poison_aw_seen[index]) fail("poisoned header never written");
          // a failed poisoned header hands back its unread buffer just after the retirement
          entry_case[entry] = -1;
          if (ab_owner[case_ab[index]] != index) begin
            state[index] = CaseDone;
            done_count++;
          end else if (case_poison_err(index)) begin
            retired_early[index] = 1'b1;
          end else begin
            fail("retirement before the buffer release");
          end
        end
      end
    end else if (hdr_update_valid) begin
      fail("header update without a retirement");
    end

    if ($countones(ce_valid) > max_live) max_live = $countones(ce_valid);
    if (count_valid) begin
      saved_total[count.surf] += count.bytes_saved;
      kept_total[count.surf] += count.tiles_kept;
      if (count.eliminated) elim_total[count.surf]++;
    end
    if (wr_err) wr_err_count++;
    if (rd_err) rd_err_count++;
  end

  // MAIN
  initial begin : main
    int seed;
    int num_init;
    int num_final;
    longint exp_saved[NUM_SURF];
    int exp_elim[NUM_SURF];
    int exp_wr_err;
    int exp_rd_err;
    int held_count;
    int num_bursts;
    int num_beats;
    int partial_count;
    int cut_count;
    int compact_count;
    int exp_frees;
    int exp_logs;
    int exp_rings;
    logic [ADDR_W-1:0] addr;

    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh({vec_dir, "/count.hex"}, count_mem);
    num_cases  = int'(count_mem[0]);
    num_init   = int'(count_mem[1]);
    num_final  = int'(count_mem[2]);
    num_bursts = int'(count_mem[3]);
    num_beats  = int'(count_mem[4]);
    if ($isunknown(count_mem[4])) fail("vector counts missing");
    if (num_cases == 0 || num_cases > MaxCases || num_init > MaxInit || num_final > MaxInit ||
        num_bursts > MaxBursts || num_beats > MaxBeats)
      fail("vector counts missing or too large");
    $readmemh({vec_dir, "/ctrl.hex"}, ctrl_mem, 0, num_cases - 1);
    $readmemh({vec_dir, "/addr.hex"}, addr_mem, 0, num_cases - 1);
    $readmemh({vec_dir, "/old_hdr.hex"}, old_hdr_mem, 0, num_cases - 1);
    $readmemh({vec_dir, "/crc.hex"}, crc_mem, 0, num_cases - 1);
    $readmemh({vec_dir, "/exp_hdr.hex"}, exp_hdr_mem, 0, num_cases - 1);
    $readmemh({vec_dir, "/body.hex"}, body_mem, 0, num_cases * MaxBodyBeats - 1);
    $readmemh({vec_dir, "/desc.hex"}, desc_mem);
    $readmemh({vec_dir, "/direct.hex"}, direct_mem, 0, num_cases - 1);
    $readmemh({vec_dir, "/pool.hex"}, pool_mem, 0, num_cases - 1);
    num_alloc_blocks = int'(count_mem[5]);
    num_allocs = int'(count_mem[6]);
    if ($isunknown(count_mem[6]) || num_alloc_blocks > MaxAllocs || num_allocs > MaxAllocs)
      fail("allocator counts missing or too large");
    $readmemh({vec_dir, "/alloc_blocks.hex"}, alloc_block_mem, 0,
                (num_alloc_blocks > 0) ? num_alloc_blocks - 1 : 0);
    $readmemh({vec_dir, "/allocs.hex"}, alloc_mem, 0, (num_allocs > 0) ? num_allocs - 1 : 0);
    $readmemh({vec_dir, "/pool_cfg.hex"}, pool_cfg_mem);
    if ($isunknown(pool_cfg_mem[1])) fail("pool settings missing");
    pool_cfg = '0;
    pool_cfg.base_page = PAGE_W'(pool_cfg_mem[0]);
    pool_cfg.pages = POOL_PAGES_W'(pool_cfg_mem[1]);
    for (int block = 0; block < MaxAllocs; block++) block_used[block] = 1'b0;
    if (num_bursts > 0) begin
      $readmemh({vec_dir, "/bursts.hex"}, burst_mem, 0, num_bursts - 1);
      $readmemh({vec_dir, "/beats.hex"}, beat_mem, 0, num_beats - 1);
    end
    $readmemh({vec_dir, "/tiles_kept.hex"}, kept_mem);
    num_cached = 0;
    while (num_cached < num_cases && !case_direct(num_cached)) num_cached++;
    for (int index = num_cached; index < num_cases; index++) begin
      if (!case_direct(index)) fail("direct cases must come last");
    end
    if (num_init > 0) begin
      $readmemh({vec_dir, "/init_addr.hex"}, init_addr_mem, 0, num_init - 1);
      $readmemh({vec_dir, "/init_data.hex"}, init_data_mem, 0, num_init - 1);
    end
    $readmemh({vec_dir, "/final_addr.hex"}, final_addr_mem, 0, num_final - 1);
    $readmemh({vec_dir, "/final_data.hex"}, final_data_mem, 0, num_final - 1);

    for (int surf = 0; surf < NUM_SURF; surf++) begin
      desc[surf] = skf_desc_t'(desc_mem[surf][$bits(skf_desc_t)-1:0]);
      saved_total[surf] = 0;
      kept_total[surf] = 0;
      elim_total[surf] = 0;
      exp_saved[surf] = 0;
      exp_elim[surf] = 0;
    end
    for (int beat = 0; beat < MemBeats; beat++) mem[beat] = '0;
    for (int line = 0; line < num_init; line++) mem[init_addr_mem[line]] = init_data_mem[line];
    for (int index = 0; index < MaxCases; index++) begin
      state[index] = CaseIdle;
      case_ab[index] = -1;
      case_entry[index] = -1;
      merged_seen[index] = 1'b0;
      body_ok_seen[index] = 1'b0;
      sig_ok_seen[index] = 1'b0;
      hdr_ok_seen[index] = 1'b0;
      poison_aw_seen[index] = 1'b0;
      poison_ok_seen[index] = 1'b0;
      hdr_reads[index] = 0;
      retired_early[index] = 1'b0;
      committed_elim[index] = 1'b0;
      reads_seen[index] = 0;
      war_end[index] = 0;
      first_write_seen[index] = 1'b0;
      held[index] = 1'b0;
      bursts_seen[index] = 0;
      bursts_okay[index] = 0;
      beats_next[index] = 0;
      retire_cycle[index] = -1;
      free_seen[index] = 1'b0;
      log_seen[index] = 1'b0;
      ring_b_seen[index] = 1'b0;
    end
    for (int ab = 0; ab < NumAb; ab++) begin
      ab_owner[ab] = -1;
    end
    for (int entry = 0; entry < NumCommit; entry++) entry_case[entry] = -1;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (done_count < num_cases) begin
      @(posedge clk);
      if (cycle > Timeout) begin
        for (int index = 0; index < num_cases; index++) begin
          if (state[index] != CaseDone) $display("case %0d in state %0d", index, state[index]);
        end
        fail($sformatf("timeout with %0d of %0d cases done", done_count, num_cases));
      end
    end
    // the pool takes its last frees, and their ring entry writes are answered
    free_stalls = 0;
    repeat (Latency * 2) @(posedge clk);
    for (int wait_cycle = 0; wait_cycle < 4000; wait_cycle++) begin
      if (engine_idle && sig_cache_idle && ring_head == ring_tail && ring_bs == ring_writes) break;
      @(posedge clk);
    end

    // final checks
    if (!sig_cache_idle || !engine_idle)
      fail(
          $sformatf(
          "units not idle at the end (signature cache %0d, engine %0d)", sig_cache_idle, engine_idle
          ));
    if (ce_valid != '0) fail("commit entries left");
    for (int line = 0; line < num_final; line++) begin
      if (mem[final_addr_mem[line]] != final_data_mem[line]) begin
        addr = ADDR_W'(final_addr_mem[line]) << 5;
        fail(
            $sformatf(
            "memory at %h is %h, expected %h", addr, mem[final_addr_mem[line]], final_data_mem[line]
            ));
      end
    end
    exp_wr_err = 0;
    held_count = 0;
    exp_rd_err = 0;
    for (int index = 0; index < num_cases; index++) begin
      if (case_counted(index)) exp_saved[ctrl_mem[index][3:0]] += case_saved(index);
      if (case_eliminate(index)) exp_elim[ctrl_mem[index][3:0]]++;
      if (case_wr_err(index) != WrNone || case_poison_err(index)) exp_wr_err++;
      if (case_direct(index)) exp_wr_err += case_errors(index);
      exp_rd_err += case_hdr_rd_fails(index);
      if (case_sig_rd_err(index)) exp_rd_err += SIG_BEATS;
    end
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      if (saved_total[surf] != exp_saved[surf] || elim_total[surf] != exp_elim[surf])
        fail($sformatf(
             "surface %0d counts %0d saved %0d eliminated, expected %0d and %0d",
             surf,
             saved_total[surf],
             elim_total[surf],
             exp_saved[surf],
             exp_elim[surf]
             ));
    end
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      if (kept_total[surf] != longint'(kept_mem[surf]))
        fail($sformatf(
             "surface %0d kept %0d tiles in partial commits, expected %0d",
             surf,
             kept_total[surf],
             kept_mem[surf]
             ));
    end
    partial_count = 0;
    cut_count = 0;
    for (int index = num_cached; index < num_cases; index++) begin
      if (case_tile_partial(index)) partial_count++;
      if (case_cut(index)) cut_count++;
    end
    if (resets != cut_count) fail($sformatf("%0d resets for %0d cut cases", resets, cut_count));
    if (wr_err_count != exp_wr_err) fail("write error count");
    if (rd_err_count != exp_rd_err) fail("read error count");
    for (int index = 0; index < num_cases; index++) begin
      if (held[index]) held_count++;
    end
    if (held_count < 2) fail("fewer than two commits held by a reader");
    if (max_live < 3) fail("never more than two commits in flight");

    // frees, ring entry writes and pool log of the compacted cases
    compact_count = 0;
    exp_frees = 0;
    exp_logs = 0;
    exp_rings = 0;
    for (int index = 0; index < num_cases; index++) begin
      if (!case_compact(index)) continue;
      compact_count++;
      if (case_frees(index)) exp_frees++;
      if (case_logs(index)) exp_logs++;
      if (case_ring_write(index)) exp_rings++;
      if (case_frees(index) != free_seen[index])
        fail($sformatf(
             "case %0d free request %0d, expected %0d", index, free_seen[index], case_frees(index)
             ));
      if (case_logs(index) != log_seen[index]) fail($sformatf("case %0d pool log missing", index));
      if (case_ring_write(index) != ring_b_seen[index])
        fail($sformatf("case %0d ring entry write not answered", index));
    end
    if (max_free_wait < NumCommit) fail("the free queue never filled");
    if (allocs_done != num_allocs)
      fail($sformatf("%0d allocations, expected %0d", allocs_done, num_allocs));
    if (frees_taken != exp_frees || logs_taken != exp_logs || ring_writes != exp_rings ||
        ring_bs != exp_rings || ring_head != ring_tail)
      fail($sformatf(
           "%0d frees, %0d logs, %0d ring entry writes and %0d responses, expected %0d, %0d and %0d",
           frees_taken,
           logs_taken,
           ring_writes,
           ring_bs,
           exp_frees,
           exp_logs,
           exp_rings
           ));
    $display(
        "PASS tb_commit (%0d cases, %0d partial, %0d compacted, %0d reset, %0d held, up to %0d entries live, %0d allocations, %0d frees, up to %0d waiting, %0d ring entry writes, %0d pool logs, %0d cycles)",
        num_cases, partial_count, compact_count, resets, held_count, max_live, allocs_done,
        frees_taken, max_free_wait, ring_writes, logs_taken, cycle);
    $finish;
  end

endmodule

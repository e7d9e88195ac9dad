// Unit testbench of the write front with stand-ins for the encoder, decoder, engine and master.
`timescale 1ns / 100ps

module tb_wr_front;

  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int NumAb = cfg_field(Cfg, CfgNumAb);
  localparam int NumCommit = cfg_field(Cfg, CfgNumCommit);
  localparam int PartBeats = cfg_field(Cfg, CfgPtPartBeats);
  localparam int NumSurfUsed = 8;
  localparam int NumSurfPlain = 4;  // single-plane surfaces; 4 to 7 are video surfaces
  localparam int SbPerSurf = 64;
  localparam int NumKeys = NumSurfUsed * SbPerSurf;
  localparam int MemBytes = NumKeys * SB_BYTES_MAX;
  localparam int MaxBursts = 2048;
  localparam int MaxParts = 4096;
  localparam int MaxPtBeats = 16384;
  localparam int CeHold = 12;
  localparam logic [ADDR_W-1:0] PtBase = 40'h80_0000_0000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  skf_axi_slv_ax_t aw;
  logic aw_valid;
  logic aw_ready;
  skf_axi_w_t w;
  logic w_valid;
  logic w_ready;
  skf_axi_slv_b_t b;
  logic b_valid;
  logic b_ready;
  skf_desc_t [NUM_SURF-1:0] desc;
  logic hold;
  logic close_all;
  logic illegal;
  logic idle;
  skf_axi_mst_ax_t pt_aw;
  logic pt_aw_valid;
  logic pt_aw_ready;
  skf_axi_w_t pt_w;
  logic pt_w_valid;
  logic pt_w_ready;
  skf_axi_mst_b_t pt_b;
  logic pt_b_valid;
  logic pt_b_ready;
  logic [NumAb-1:0] ab_busy;
  skf_key_t [NumAb-1:0] ab_key;
  logic [NumAb-1:0] ab_free;
  skf_ab_event_t ab_alloc;
  logic ab_alloc_valid;
  // close requests of the display (0) and texture (1) read fronts
  skf_key_t [1:0] close_req;
  logic [1:0] close_req_valid;
  logic [NumCommit-1:0] ce_valid;
  skf_key_t [NumCommit-1:0] ce_key;
  skf_ab_event_t prefetch;
  logic prefetch_valid;
  skf_ab_close_t ab_close;
  logic ab_close_valid;
  skf_enc_beat_t enc_beat;
  logic enc_beat_valid;
  logic enc_beat_ready;
  skf_ab_write_t enc_write;
  logic enc_write_valid;
  skf_dec_write_t dec_write;
  logic dec_write_valid;
  skf_ab_read_t ab_read;
  logic ab_read_valid;
  logic [DATA_W-1:0] ab_read_data;
  logic [AB_IDX_W-1:0] ab_release;
  logic ab_release_valid;

  skf_wr_front #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .aw_i                  (aw),
      .aw_valid_i            (aw_valid),
      .aw_ready_o            (aw_ready),
      .w_i                   (w),
      .w_valid_i             (w_valid),
      .w_ready_o             (w_ready),
      .b_o                   (b),
      .b_valid_o             (b_valid),
      .b_ready_i             (b_ready),
      .desc_i                (desc),
      .hold_i                (hold),
      .close_all_i           (close_all),
      .illegal_o             (illegal),
      .idle_o                (idle),
      .pt_aw_o               (pt_aw),
      .pt_aw_valid_o         (pt_aw_valid),
      .pt_aw_ready_i         (pt_aw_ready),
      .pt_w_o                (pt_w),
      .pt_w_valid_o          (pt_w_valid),
      .pt_w_ready_i          (pt_w_ready),
      .pt_b_i                (pt_b),
      .pt_b_valid_i          (pt_b_valid),
      .pt_b_ready_o          (pt_b_ready),
      .ab_busy_o             (ab_busy),
      .ab_key_o              (ab_key),
      .ab_free_o             (ab_free),
      .ab_alloc_o            (ab_alloc),
      .ab_alloc_valid_o      (ab_alloc_valid),
      .close_req_i           (close_req),
      .close_req_valid_i     (close_req_valid),
      .ce_valid_i            (ce_valid),
      .ce_key_i              (ce_key),
      .prefetch_start_o      (prefetch),
      .prefetch_start_valid_o(prefetch_valid),
      .ab_close_o            (ab_close),
      .ab_close_valid_o      (ab_close_valid),
      .enc_beat_o            (enc_beat),
      .enc_beat_valid_o      (enc_beat_valid),
      .enc_beat_ready_i      (enc_beat_ready),
      .enc_write_i           (enc_write),
      .enc_write_valid_i     (enc_write_valid),
      .dec_write_i           (dec_write),
      .dec_write_valid_i     (dec_write_valid),
      .ab_read_i             (ab_read),
      .ab_read_valid_i       (ab_read_valid),
      .ab_read_data_o        (ab_read_data),
      .ab_release_i          (ab_release),
      .ab_release_valid_i    (ab_release_valid)
  );

  // ERRORS
  int errors;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL tb_wr_front too many errors");
      $fatal(1);
    end
  endtask

  // SURFACES
  skf_fmt_e surf_format[NumSurfUsed];
  logic [ADDR_W-1:0] surf_base[NumSurfUsed];
  int surf_pages[NumSurfUsed];
  int surf_plane[NumSurfUsed];

  function automatic bit is_video(input skf_fmt_e format);
    return (format == FMT_YUV420_8) || (format == FMT_YUV420_10);
  endfunction

  // SB size of a plane, from the format table of the specification
  function automatic int plane_sb_bytes(input skf_fmt_e format, input bit uv);
    case (format)
      FMT_R8: return 256;
      FMT_RG8, FMT_RGB565: return 512;
      FMT_RGBA8, FMT_RGB10A2: return 1024;
      FMT_RGBA16F: return 2048;
      FMT_YUV420_8: return uv ? 512 : 256;
      default: return uv ? 1024 : 512;
    endcase
  endfunction

  function automatic int sb_bytes(input int surf);
    return plane_sb_bytes(surf_format[surf], 1'b0);
  endfunction

  function automatic int fmt_bytes(input skf_sb_fmt_t sb_fmt);
    return plane_sb_bytes(sb_fmt.format, sb_fmt.plane);
  endfunction

  // Derived fields as the registers set them at FRAME
  function automatic skf_desc_t make_desc(input int surf);
    skf_desc_t result;
    result = '0;
    result.enable = 1'b1;
    result.format = surf_format[surf];
    result.base_page = PAGE_W'(surf_base[surf] >> PAGE_SHIFT);
    result.size_pages = SIZE_W'(surf_pages[surf]);
    result.plane_pages = SIZE_W'(surf_plane[surf]);
    result.split_page = (PAGE_W + 1)'(result.base_page) +
        (PAGE_W + 1)'(is_video(surf_format[surf]) ? surf_plane[surf] : surf_pages[surf]);
    result.uv_base_page = result.base_page - PAGE_W'(surf_plane[surf]);
    return result;
  endfunction

  // surface slot of an address, or -1 for pass-through
  function automatic int addr_surf(input logic [ADDR_W-1:0] addr);
    for (int surf = 0; surf < NumSurfUsed; surf++) begin
      if (addr >= surf_base[surf] && addr < surf_base[surf] + ADDR_W'(surf_pages[surf] * 4096))
        return surf;
    end
    return -1;
  endfunction

  // Y plane below the plane offset, UV plane from it; UV SB k has header index N0 + k
  function automatic bit offset_uv(input int surf, input int offset);
    return is_video(surf_format[surf]) && (offset >= surf_plane[surf] * 4096);
  endfunction

  function automatic int offset_sb(input int surf, input int offset);
    int y_bytes;
    int uv_bytes;
    y_bytes  = plane_sb_bytes(surf_format[surf], 1'b0);
    uv_bytes = plane_sb_bytes(surf_format[surf], 1'b1);
    if (!offset_uv(surf, offset)) return offset / y_bytes;
    return surf_plane[surf] * 4096 / y_bytes + (offset - surf_plane[surf] * 4096) / uv_bytes;
  endfunction

  function automatic int offset_in_sb(input int surf, input int offset);
    if (!offset_uv(surf, offset)) return offset % plane_sb_bytes(surf_format[surf], 1'b0);
    return (offset - surf_plane[surf] * 4096) % plane_sb_bytes(surf_format[surf], 1'b1);
  endfunction

  function automatic int mem_index(input logic [ADDR_W-1:0] addr);
    int surf;
    int offset;
    surf   = addr_surf(addr);
    offset = int'(addr - surf_base[surf]);
    return (surf * SbPerSurf + offset_sb(surf, offset)) * SB_BYTES_MAX + offset_in_sb(surf, offset);
  endfunction

  // SB format a key must carry
  function automatic skf_sb_fmt_t key_sb_fmt(input skf_key_t key);
    skf_sb_fmt_t result;
    int y_sbs;
    y_sbs = surf_plane[key.surf] * 4096 / plane_sb_bytes(surf_format[key.surf], 1'b0);
    result.format = surf_format[key.surf];
    result.plane = is_video(surf_format[key.surf]) && (int'(key.sb) >= y_sbs);
    return result;
  endfunction

  function automatic int key_index(input skf_key_t key);
    return int'(key.surf) * SbPerSurf + int'(key.sb);
  endfunction

  // MEMORY IMAGES
  // ref_mem follows every accepted byte in W order; dram_mem holds what the encode passes produced.
  logic [7:0] ref_mem[MemBytes];
  logic [7:0] dram_mem[MemBytes];

  // BURST LIST
  logic [SLV_ID_W-1:0] bl_id[MaxBursts];
  logic [ADDR_W-1:0] bl_addr[MaxBursts];
  logic [7:0] bl_len[MaxBursts];
  logic [2:0] bl_size[MaxBursts];
  logic [1:0] bl_burst[MaxBursts];
  logic bl_lock[MaxBursts];
  int bl_mode[MaxBursts];  // 0 all lanes, 1 low half, 2 high half, 3 random strobes
  logic bl_pt[MaxBursts];
  logic [1:0] bl_resp[MaxBursts];
  int bl_first_part[MaxBursts];
  int bl_w_sent[MaxBursts];
  logic bl_b_done[MaxBursts];
  int bl_mid_closes[MaxBursts];
  int burst_count;

  int part_burst[MaxParts];
  logic [ADDR_W-1:0] part_addr[MaxParts];
  int part_beats[MaxParts];
  int part_end_beat[MaxParts];
  logic [1:0] part_resp[MaxParts];
  int part_count;

  logic [DATA_W-1:0] pt_data[MaxPtBeats];
  logic [STRB_W-1:0] pt_strb[MaxPtBeats];
  logic pt_last[MaxPtBeats];
  int pt_beat_count;

  int exp_fixed;

  function automatic logic [1:0] worse(input logic [1:0] left, input logic [1:0] right);
    logic [1:0] left_plain;
    logic [1:0] right_plain;
    left_plain  = (left == RESP_EXOKAY) ? RESP_OKAY : left;
    right_plain = (right == RESP_EXOKAY) ? RESP_OKAY : right;
    return (left_plain > right_plain) ? left_plain : right_plain;
  endfunction

  task automatic add_burst(input logic [SLV_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                           input int len, input int size, input logic [1:0] kind, input logic lock,
                           input int mode, input logic [1:0] pt_fault);
    int index;
    int beats;
    int nbytes;
    index = burst_count;
    burst_count++;
    bl_id[index] = id;
    bl_addr[index] = addr;
    bl_len[index] = 8'(len);
    bl_size[index] = 3'(size);
    bl_burst[index] = kind;
    bl_lock[index] = lock;
    bl_mode[index] = mode;
    bl_pt[index] = (addr_surf(addr) < 0);
    bl_w_sent[index] = 0;
    bl_b_done[index] = 1'b0;
    bl_mid_closes[index] = 0;
    bl_first_part[index] = part_count;
    if (!bl_pt[index]) begin
      bl_resp[index] = (kind == BURST_FIXED) ? RESP_SLVERR : RESP_OKAY;
      if (kind == BURST_FIXED) exp_fixed++;
    end else begin
      bl_resp[index] = RESP_OKAY;
      beats = len + 1;
      nbytes = 1 << size;
      for (int start = 0; start < beats; start += PartBeats) begin
        part_burst[part_count] = index;
        part_beats[part_count] = (beats - start < PartBeats) ? beats - start : PartBeats;
        part_end_beat[part_count] = start + part_beats[part_count];
        if (start == 0) part_addr[part_count] = addr;
        else if (kind == BURST_FIXED) part_addr[part_count] = addr;
        else part_addr[part_count] = (addr & ~ADDR_W'(nbytes - 1)) + ADDR_W'(start * nbytes);
        part_resp[part_count] = RESP_OKAY;
        if (pt_fault != RESP_OKAY && start == PartBeats) part_resp[part_count] = pt_fault;
        if (pt_fault == RESP_EXOKAY) part_resp[part_count] = RESP_EXOKAY;
        bl_resp[index] = worse(bl_resp[index], part_resp[part_count]);
        part_count++;
      end
    end
  endtask

  // AXI beat address, from the AXI rules and not from the design
  function automatic logic [ADDR_W-1:0] beat_addr(input int index, input int beat);
    logic [ADDR_W-1:0] nbytes;
    logic [ADDR_W-1:0] total;
    logic [ADDR_W-1:0] lower;
    logic [ADDR_W-1:0] addr;
    nbytes = ADDR_W'(1) << bl_size[index];
    addr   = bl_addr[index];
    if (bl_burst[index] == BURST_FIXED || beat == 0) return addr;
    if (bl_burst[index] == BURST_INCR) return (addr & ~(nbytes - 1)) + ADDR_W'(beat) * nbytes;
    total = nbytes * (ADDR_W'(bl_len[index]) + 1);
    lower = addr & ~(total - 1);
    addr  = addr + ADDR_W'(beat) * nbytes;
    if (addr >= lower + total) addr = addr - total;
    return addr;
  endfunction

  function automatic logic [STRB_W-1:0] beat_lanes(input int index, input int beat);
    logic [ADDR_W-1:0] addr;
    int nbytes;
    int first;
    int last;
    logic [STRB_W-1:0] lanes;
    addr   = beat_addr(index, beat);
    nbytes = 1 << bl_size[index];
    first  = int'(addr % 32);
    last   = int'((addr & ~ADDR_W'(nbytes - 1)) % 32) + nbytes - 1;
    lanes  = '0;
    for (int lane = first; lane <= last; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // DRIVERS
  int rand_seed;
  int exp_head[1 << SLV_ID_W];
  int exp_tail[1 << SLV_ID_W];
  int exp_queue[1 << SLV_ID_W][256];
  int aw_gap;
  int w_gap;
  int w_busy_burst;
  logic w_in_burst;

  function automatic logic chance(input int percent);
    return (($random(rand_seed) & 32'h7fff_ffff) % 100) < percent;
  endfunction

  task automatic run_aw(input int first, input int last);
    for (int index = first; index < last; index++) begin
      aw = '0;
      aw.id = bl_id[index];
      aw.addr = bl_addr[index];
      aw.len = bl_len[index];
      aw.size = bl_size[index];
      aw.burst = bl_burst[index];
      aw.lock = bl_lock[index];
      aw.cache = 4'h3;
      aw.qos = 4'h1;
      aw_valid = 1'b1;
      @(negedge clk);
      while (!aw_ready) @(negedge clk);
      exp_queue[bl_id[index]][exp_tail[bl_id[index]]%256] = index;
      exp_tail[bl_id[index]]++;
      @(posedge clk);
      #1;
      aw_valid = 1'b0;
      while (aw_gap > 0 && chance(
          aw_gap
      )) begin
        @(posedge clk);
        #1;
      end
    end
  endtask

  task automatic run_w(input int first, input int last);
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic [STRB_W-1:0] lanes;
    logic [ADDR_W-1:0] addr;
    for (int index = first; index < last; index++) begin
      for (int beat = 0; beat <= int'(bl_len[index]); beat++) begin
        while (w_gap > 0 && chance(
            w_gap
        )) begin
          w_valid = 1'b0;
          @(posedge clk);
          #1;
        end
        for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $random(rand_seed);
        lanes = beat_lanes(index, beat);
        case (bl_mode[index])
          1: strb = lanes & 32'h0000_ffff;
          2: strb = lanes & 32'hffff_0000;
          3: strb = lanes & STRB_W'($random(rand_seed));
          default: strb = lanes;
        endcase
        w.data = data;
        w.strb = strb;
        w.last = (beat == int'(bl_len[index]));
        w_valid = 1'b1;
        w_busy_burst = index;
        @(negedge clk);
        while (!w_ready) @(negedge clk);
        w_in_burst = (beat != int'(bl_len[index]));
        bl_w_sent[index]++;
        addr = beat_addr(index, beat) & ~ADDR_W'(31);
        if (bl_pt[index]) begin
          pt_data[pt_beat_count] = data;
          pt_strb[pt_beat_count] = strb;
          pt_beat_count++;
        end else if (bl_burst[index] != BURST_FIXED) begin
          for (int lane = 0; lane < STRB_W; lane++) begin
            if (strb[lane]) ref_mem[mem_index(addr+ADDR_W'(lane))] = data[8*lane+:8];
          end
        end
        @(posedge clk);
        #1;
      end
      w_valid = 1'b0;
    end
  endtask

  // B CHECK
  int b_count;
  int b_wait_id_mask;

  always @(negedge clk) begin
    if (rst_n && b_valid && b_ready) begin
      if (exp_head[b.id] == exp_tail[b.id]) begin
        fail($sformatf("B for ID %0d with no burst outstanding", b.id));
      end else begin
        int index;
        index = exp_queue[b.id][exp_head[b.id]%256];
        exp_head[b.id]++;
        if (b.resp != bl_resp[index]) begin
          fail($sformatf(
               "burst %0d ID %0d resp %0d, expected %0d", index, b.id, b.resp, bl_resp[index]));
        end
        if (!bl_pt[index] && bl_w_sent[index] != int'(bl_len[index]) + 1) begin
          fail($sformatf("burst %0d B before its last W beat", index));
        end
        bl_b_done[index] = 1'b1;
        b_count++;
      end
    end
  end

  int b_ready_chance;

  always @(posedge clk) begin
    #1;
    b_ready = (b_ready_chance >= 100) ? 1'b1 : chance(b_ready_chance);
  end

  // PASS-THROUGH MASTER
  int pt_aw_next;
  int pt_aw_checked;
  int pt_w_next;
  int pt_w_part;
  int pt_w_part_beat;
  int pt_b_due[MaxParts];
  int pt_b_next;
  int pt_ready_chance;

  always @(posedge clk) begin
    #1;
    pt_aw_ready = chance(pt_ready_chance);
    pt_w_ready  = chance(pt_ready_chance);
  end

  always @(negedge clk) begin
    if (rst_n && pt_aw_valid && pt_aw_checked == pt_aw_next) begin
      int index;
      index = part_burst[pt_aw_next];
      if (pt_aw_next >= part_count) begin
        fail("pass-through AW with no part expected");
      end else if (bl_w_sent[index] < part_end_beat[pt_aw_next]) begin
        fail($sformatf(
             "part %0d AW with %0d of %0d W beats taken",
             pt_aw_next,
             bl_w_sent[index],
             part_end_beat[pt_aw_next]
             ));
      end
      pt_aw_checked = pt_aw_next + 1;
    end
    if (rst_n && pt_aw_valid && pt_aw_ready) begin
      int index;
      index = part_burst[pt_aw_next];
      if (pt_aw.addr != part_addr[pt_aw_next] || int'(pt_aw.len) != part_beats[pt_aw_next] - 1 ||
          pt_aw.id != mst_id(
              ID_PT, ID_INDEX_W'(bl_id[index])
          ) || pt_aw.size != bl_size[index] || pt_aw.burst != bl_burst[index] || pt_aw.lock) begin
        fail($sformatf(
             "part %0d AW addr %h len %0d id %h, expected addr %h len %0d",
             pt_aw_next,
             pt_aw.addr,
             pt_aw.len,
             pt_aw.id,
             part_addr[pt_aw_next],
             part_beats[pt_aw_next] - 1
             ));
      end
      pt_b_due[pt_aw_next] = cycle + 8 + (($random(rand_seed) & 32'h7fff_ffff) % 20);
      if (pt_aw_next > 0 && pt_b_due[pt_aw_next] < pt_b_due[pt_aw_next-1]) begin
        pt_b_due[pt_aw_next] = pt_b_due[pt_aw_next-1];
      end
      pt_aw_next++;
    end
    if (rst_n && pt_w_valid && pt_w_ready) begin
      if (pt_w_part >= pt_aw_next) fail("pass-through W ahead of its AW");
      if (pt_w.data != pt_data[pt_w_next] || pt_w.strb != pt_strb[pt_w_next]) begin
        fail($sformatf("pass-through W beat %0d data mismatch", pt_w_next));
      end
      pt_w_next++;
      pt_w_part_beat++;
      if (pt_w.last != (pt_w_part_beat == part_beats[pt_w_part])) begin
        fail($sformatf("pass-through W last wrong at beat %0d", pt_w_next - 1));
      end
      if (pt_w.last) begin
        pt_w_part++;
        pt_w_part_beat = 0;
      end
    end
  end

  // B returns in part order once the part's W is complete
  always @(posedge clk) begin
    #1;
    pt_b_valid = 1'b0;
    if (rst_n && pt_b_next < pt_w_part && cycle >= pt_b_due[pt_b_next]) begin
      pt_b_valid = 1'b1;
      pt_b.id = mst_id(ID_PT, ID_INDEX_W'(bl_id[part_burst[pt_b_next]]));
      pt_b.resp = part_resp[pt_b_next];
      pt_b_next++;
    end
  end

  always @(negedge clk) begin
    if (rst_n && pt_b_valid && !pt_b_ready) fail("pass-through B not taken");
  end

  // BUFFER EVENTS
  int tb_state[NumAb];  // 0 free, 1 filling, 2 closed
  skf_key_t tb_key[NumAb];
  skf_sb_fmt_t tb_format[NumAb];
  logic tb_pf[NumAb];
  logic tb_partial[NumAb];
  logic tb_ce_valid[NumCommit];
  skf_key_t tb_ce_key[NumCommit];
  int tb_ce_timer[NumCommit];
  int close_full_count;
  int close_partial_count;
  int pf_count;
  int illegal_count;
  // Icarus has no queues of structs, so closed keys are kept as plain vectors.
  logic [$bits(skf_key_t)-1:0] closed_keys[$];
  skf_key_t pressure_key;  // key closed under buffer pressure
  logic [$bits(skf_key_t)-1:0] alloc_keys[$];

  int merge_queue[64];
  int merge_head;
  int merge_tail;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int ab = 0; ab < NumAb; ab++) begin
        if (ab_free[ab]) begin
          if (tb_state[ab] != 2) fail($sformatf("buffer %0d freed while not closed", ab));
          tb_state[ab] = 0;
        end
      end
      if (ab_alloc_valid) begin
        if (tb_state[ab_alloc.ab] != 0) fail($sformatf("buffer %0d allocated twice", ab_alloc.ab));
        for (int ab = 0; ab < NumAb; ab++) begin
          if (tb_state[ab] == 1 && tb_key[ab] == ab_alloc.key) begin
            fail($sformatf("second filling buffer for key %h", ab_alloc.key));
          end
        end
        tb_state[ab_alloc.ab] = 1;
        tb_key[ab_alloc.ab] = ab_alloc.key;
        tb_format[ab_alloc.ab] = ab_alloc.sb_fmt;
        if (ab_alloc.sb_fmt != key_sb_fmt(ab_alloc.key)) begin
          fail($sformatf("key %h allocated with SB format %h", ab_alloc.key, ab_alloc.sb_fmt));
        end
        alloc_keys.push_back(ab_alloc.key);
        tb_pf[ab_alloc.ab] = 1'b0;
      end
      if (ab_close_valid) begin
        if (tb_state[ab_close.ab] != 1 || !tb_pf[ab_close.ab]) begin
          fail($sformatf("buffer %0d closed before its prefetch start", ab_close.ab));
        end
        tb_state[ab_close.ab]   = 2;
        tb_partial[ab_close.ab] = ab_close.partial;
        closed_keys.push_back(tb_key[ab_close.ab]);
        if (ab_close.partial) begin
          close_partial_count++;
          merge_queue[merge_tail%64] = ab_close.ab;
          merge_tail++;
        end else begin
          close_full_count++;
          if (w_in_burst) bl_mid_closes[w_busy_burst]++;
        end
      end
      if (prefetch_valid) begin
        if (tb_state[prefetch.ab] != 1 || tb_pf[prefetch.ab]) begin
          fail($sformatf("prefetch start for buffer %0d not filling or repeated", prefetch.ab));
        end
        if (prefetch.key != tb_key[prefetch.ab] || prefetch.sb_fmt != tb_format[prefetch.ab]) begin
          fail("prefetch start key or format differs from the allocation");
        end
        for (int ab = 0; ab < NumAb; ab++) begin
          if (ab != int'(prefetch.ab) && tb_state[ab] != 0 && tb_key[ab] == prefetch.key) begin
            fail($sformatf(
                 "prefetch start of buffer %0d while buffer %0d holds its key", prefetch.ab, ab));
          end
        end
        for (int entry = 0; entry < NumCommit; entry++) begin
          if (tb_ce_valid[entry] && tb_ce_key[entry] == prefetch.key) begin
            fail($sformatf("prefetch start of buffer %0d under a commit of its key", prefetch.ab));
          end
        end
        tb_pf[prefetch.ab] = 1'b1;
        pf_count++;
      end
      for (int ab = 0; ab < NumAb; ab++) begin
        if (ab_busy[ab] != (tb_state[ab] != 0)) fail($sformatf("ab_busy[%0d] wrong", ab));
        if (ab_busy[ab] && ab_key[ab] != tb_key[ab]) fail($sformatf("ab_key[%0d] wrong", ab));
      end
      if (illegal) illegal_count++;
    end
  end

  // ENCODER STAND-IN
  int enc_ready_chance;
  logic [DATA_W-1:0] pass_data[NumAb][SB_BEATS_MAX];
  int pass_beat;
  int pass_ab;
  logic pass_check;
  int pass_count;
  logic ew_pending;
  skf_ab_write_t ew_next;
  int eng_queue[64];
  int eng_ready_cycle[64];
  int eng_head;
  int eng_tail;

  always @(posedge clk) begin
    #1;
    enc_beat_ready = (enc_ready_chance >= 100) ? 1'b1 : chance(enc_ready_chance);
    enc_write_valid = ew_pending;
    enc_write = ew_next;
    ew_pending = 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n && enc_beat_valid && enc_beat_ready) begin
      int beats;
      int key;
      if (pass_beat == 0) pass_ab = enc_beat.ab;
      beats = fmt_bytes(tb_format[pass_ab]) / 32;
      if (enc_beat.ab != AB_IDX_W'(pass_ab) || int'(enc_beat.beat) != pass_beat ||
          enc_beat.first != (pass_beat == 0) || enc_beat.last != (pass_beat == beats - 1) ||
          enc_beat.sb_fmt != tb_format[pass_ab]) begin
        fail($sformatf("encode beat ab %0d beat %0d out of sequence", enc_beat.ab, enc_beat.beat));
      end
      if (tb_state[pass_ab] != 2) fail($sformatf("encode pass of unclosed buffer %0d", pass_ab));
      if (tb_partial[pass_ab] && pass_beat == 0) fail("encode pass before merge completed");
      pass_data[pass_ab][pass_beat] = enc_beat.data;
      ew_pending = 1'b1;
      ew_next.ab = AB_IDX_W'(pass_ab);
      ew_next.beat = BEAT_W'(pass_beat);
      ew_next.strb = '1;
      ew_next.data = ~enc_beat.data;
      pass_beat++;
      if (pass_beat == beats) begin
        key = key_index(tb_key[pass_ab]);
        for (int index = 0; index < beats * 32; index++) begin
          dram_mem[key*SB_BYTES_MAX+index] = pass_data[pass_ab][index/32][8*(index%32)+:8];
          if (pass_check && dram_mem[key*SB_BYTES_MAX+index] !== ref_mem[key*SB_BYTES_MAX+index])
          begin
            fail($sformatf(
                 "encode pass of key %h byte %0d: %h, expected %h",
                 tb_key[pass_ab],
                 index,
                 dram_mem[key*SB_BYTES_MAX+index],
                 ref_mem[key*SB_BYTES_MAX+index]
                 ));
          end
        end
        eng_queue[eng_tail%64] = pass_ab;
        eng_ready_cycle[eng_tail%64] = cycle + 2;
        eng_tail++;
        pass_beat = 0;
        pass_count++;
      end
    end
  end

  // merge writes are flagged as complete from the buffer's own view
  always @(negedge clk) begin
    if (rst_n && dec_write_valid && dec_write.to_ab && dec_write.last) begin
      tb_partial[AB_IDX_W'(dec_write.dest)] = 1'b0;
    end
  end

  // ENGINE STAND-IN
  int eng_delay;
  logic read_pending;
  logic [DATA_W-1:0] read_expect;
  int read_count;

  always @(negedge clk) begin
    if (rst_n && read_pending) begin
      if (ab_read_data !== read_expect) fail("body read data mismatch");
      read_count++;
    end
    read_pending = ab_read_valid;
    if (ab_read_valid) read_expect = ~pass_data[ab_read.ab][ab_read.beat];
  end

  always @(posedge clk) begin
    #0.5;
    for (int entry = 0; entry < NumCommit; entry++) begin
      if (tb_ce_valid[entry]) begin
        tb_ce_timer[entry]--;
        if (tb_ce_timer[entry] == 0) tb_ce_valid[entry] = 1'b0;
      end
      ce_valid[entry] = tb_ce_valid[entry];
      ce_key[entry]   = tb_ce_key[entry];
    end
  end

  // Reads run back to back across buffers, and each release overlaps the next buffer's first read.
  logic eng_active;
  int   eng_ab;
  int   eng_beat;
  int   eng_beats;
  int   eng_wait;

  always @(posedge clk) begin
    #1;
    ab_read_valid = 1'b0;
    ab_release_valid = 1'b0;
    if (!rst_n) begin
      eng_active = 1'b0;
    end else begin
      if (eng_active && eng_beat == eng_beats) begin
        ab_release_valid = 1'b1;
        ab_release = AB_IDX_W'(eng_ab);
        for (int entry = 0; entry < NumCommit; entry++) begin
          if (!tb_ce_valid[entry]) begin
            tb_ce_valid[entry] = 1'b1;
            tb_ce_key[entry] = tb_key[eng_ab];
            tb_ce_timer[entry] = CeHold;
            ce_valid[entry] = 1'b1;
            ce_key[entry] = tb_key[eng_ab];
            break;
          end
        end
        eng_active = 1'b0;
      end
      if (!eng_active && eng_head != eng_tail && cycle >= eng_ready_cycle[eng_head%64]) begin
        eng_ab = eng_queue[eng_head%64];
        eng_head++;
        eng_active = 1'b1;
        eng_beat   = 0;
        eng_beats  = fmt_bytes(tb_format[eng_ab]) / 32;
        eng_wait   = eng_delay;
      end
      if (eng_active && eng_wait > 0) begin
        eng_wait--;
      end else if (eng_active && eng_beat < eng_beats) begin
        ab_read_valid = 1'b1;
        ab_read.ab = AB_IDX_W'(eng_ab);
        ab_read.beat = BEAT_W'(eng_beat);
        eng_beat++;
      end
    end
  end

  // DECODER STAND-IN
  // Merge beats come from the committed image; other cycles may carry slot writes to ignore.
  int merge_delay;

  initial begin : decoder
    logic [DATA_W-1:0] merge_data;
    int ab;
    int beats;
    int key;
    dec_write_valid = 1'b0;
    dec_write = '0;
    forever begin
      @(posedge clk);
      #2;
      dec_write_valid = 1'b0;
      if (merge_head != merge_tail) begin
        ab = merge_queue[merge_head%64];
        merge_head++;
        beats = fmt_bytes(tb_format[ab]) / 32;
        key   = key_index(tb_key[ab]);
        repeat (merge_delay) @(posedge clk);
        #2;
        for (int beat = 0; beat < beats; beat++) begin
          dec_write_valid = 1'b1;
          dec_write.to_ab = 1'b1;
          dec_write.dest  = DEST_IDX_W'(ab);
          dec_write.beat  = BEAT_W'(beat);
          dec_write.last  = (beat == beats - 1);
          dec_write.err   = 1'b0;
          for (int lane = 0; lane < 32; lane++) begin
            merge_data[8*lane+:8] = dram_mem[key*SB_BYTES_MAX+beat*32+lane];
          end
          dec_write.data = merge_data;
          @(posedge clk);
          #2;
        end
        dec_write_valid = 1'b0;
      end else if (chance(10)) begin
        dec_write_valid = 1'b1;
        dec_write.to_ab = 1'b0;
        dec_write.dest  = DEST_IDX_W'($random(rand_seed));
        dec_write.beat  = BEAT_W'($random(rand_seed));
        dec_write.last  = 1'b1;
        dec_write.data  = {8{$random(rand_seed)}};
      end
    end
  end

  // PHASES
  int   first_w_cycle;
  int   last_w_cycle;
  int   w_beats;
  logic measuring;

  always @(negedge clk) begin
    if (measuring && w_valid && w_ready) begin
      if (w_beats == 0) first_w_cycle = cycle;
      last_w_cycle = cycle;
      w_beats++;
    end
  end

  task automatic run_bursts(input int first, input int last);
    @(posedge clk);
    #1;
    fork
      run_aw(first, last);
      run_w(first, last);
    join
    w_in_burst = 1'b0;
  endtask

  task automatic wait_b(input int first, input int last);
    int timeout;
    timeout = 0;
    for (int index = first; index < last; index++) begin
      while (!bl_b_done[index]) begin
        @(posedge clk);
        timeout++;
        if (timeout > 200000) begin
          $display("FAIL tb_wr_front timeout waiting for B of burst %0d", index);
          $fatal(1);
        end
      end
    end
  endtask

  task automatic drain();
    int timeout;
    @(posedge clk);
    #1;
    hold = 1'b1;
    close_all = 1'b1;
    @(posedge clk);
    #1;
    close_all = 1'b0;
    timeout   = 0;
    repeat (4) @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      timeout++;
      if (timeout > 100000) begin
        $display("FAIL tb_wr_front timeout waiting for idle");
        $fatal(1);
      end
    end
    #1;
    hold = 1'b0;
  endtask

  task automatic check_image(input string phase);
    int mismatches;
    mismatches = 0;
    for (int index = 0; index < MemBytes; index++) begin
      if (dram_mem[index] !== ref_mem[index]) begin
        if (mismatches < 4) begin
          $display("image %s: key %0d byte %0d is %h, expected %h", phase, index / SB_BYTES_MAX,
                   index % SB_BYTES_MAX, dram_mem[index], ref_mem[index]);
        end
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%s: %0d image bytes differ", phase, mismatches));
  endtask

  task automatic measure(input string name, input int first, input int last);
    real rate;
    w_beats   = 0;
    measuring = 1'b1;
    run_bursts(first, last);
    measuring = 1'b0;
    rate = 100.0 * w_beats / (last_w_cycle - first_w_cycle + 1);
    $display("accept rate %s: %0d beats in %0d cycles, %0.1f%%", name, w_beats,
             last_w_cycle - first_w_cycle + 1, rate);
    if (rate < 95.0) fail($sformatf("accept rate %s below 95%%", name));
  endtask

  int first;
  int mark;
  int full_mark;
  int hold_cycles;
  int key_seen[SbPerSurf];
  skf_key_t probe_key;
  int boundary_surf[9];
  int boundary_sb[9];

  initial begin
    rand_seed = 32'h5eed_0001;
    if ($value$plusargs("seed=%d", rand_seed)) $display("seed %0d", rand_seed);
    errors = 0;
    cycle = 0;
    burst_count = 0;
    part_count = 0;
    pt_beat_count = 0;
    exp_fixed = 0;
    b_count = 0;
    aw_gap = 0;
    w_gap = 0;
    b_ready_chance = 100;
    pt_ready_chance = 100;
    enc_ready_chance = 100;
    eng_delay = 0;
    merge_delay = 6;
    pass_check = 1'b1;
    measuring = 1'b0;
    w_in_burst = 1'b0;
    w_busy_burst = 0;
    pt_aw_next = 0;
    pt_aw_checked = 0;
    pt_w_next = 0;
    pt_w_part = 0;
    pt_w_part_beat = 0;
    pt_b_next = 0;
    merge_head = 0;
    merge_tail = 0;
    eng_head = 0;
    eng_tail = 0;
    pass_beat = 0;
    pass_ab = 0;
    pass_count = 0;
    ew_pending = 1'b0;
    ew_next = '0;
    close_full_count = 0;
    close_partial_count = 0;
    pf_count = 0;
    illegal_count = 0;
    read_count = 0;
    read_pending = 1'b0;
    for (int id = 0; id < (1 << SLV_ID_W); id++) begin
      exp_head[id] = 0;
      exp_tail[id] = 0;
    end
    for (int ab = 0; ab < NumAb; ab++) begin
      tb_state[ab] = 0;
      tb_key[ab] = '0;
      tb_format[ab] = '0;
      tb_pf[ab] = 1'b0;
      tb_partial[ab] = 1'b0;
    end
    for (int entry = 0; entry < NumCommit; entry++) begin
      tb_ce_valid[entry] = 1'b0;
      tb_ce_key[entry]   = '0;
      tb_ce_timer[entry] = 0;
    end
    for (int index = 0; index < MemBytes; index++) begin
      ref_mem[index]  = 8'(index * 7 + (index >> 11) * 13 + 1);
      dram_mem[index] = ref_mem[index];
    end

    surf_format[0] = FMT_RGBA8;
    surf_format[1] = FMT_R8;
    surf_format[2] = FMT_RGBA16F;
    surf_format[3] = FMT_RG8;
    for (int surf = 0; surf < NumSurfPlain; surf++) begin
      surf_pages[surf] = sb_bytes(surf) * SbPerSurf / 4096;
      surf_plane[surf] = 0;
    end
    // 64 SBs each: 48 Y and 16 UV, 32 and 32, UV only, Y only
    surf_format[4] = FMT_YUV420_8;
    surf_pages[4] = 5;
    surf_plane[4] = 3;
    surf_format[5] = FMT_YUV420_10;
    surf_pages[5] = 12;
    surf_plane[5] = 4;
    surf_format[6] = FMT_YUV420_8;
    surf_pages[6] = 8;
    surf_plane[6] = 0;
    surf_format[7] = FMT_YUV420_10;
    surf_pages[7] = 8;
    surf_plane[7] = 16'hffff;
    // A plane offset on a single-plane surface has no effect.
    surf_plane[1] = 2;
    desc = '0;
    for (int surf = 0; surf < NumSurfUsed; surf++) begin
      surf_base[surf] = ADDR_W'(surf + 1) << 24;
      desc[surf] = make_desc(surf);
    end

    aw = '0;
    aw_valid = 1'b0;
    w = '0;
    w_valid = 1'b0;
    hold = 1'b0;
    close_all = 1'b0;
    close_req = '0;
    close_req_valid = 1'b0;
    enc_write = '0;
    enc_write_valid = 1'b0;
    pt_b = '0;
    pt_b_valid = 1'b0;
    ce_valid = '0;
    ce_key = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    if (aw_ready || w_ready || b_valid) fail("slave port active in reset");
    if (!idle) fail("idle low in reset, where STATUS resets to IDLE set");
    rst_n = 1'b1;

    // full RGBA8 SBs in 1 KB bursts
    first = burst_count;
    for (int sb = 0; sb < SbPerSurf; sb++) begin
      add_burst(4'(sb % 4), surf_base[0] + ADDR_W'(sb * 1024), 31, 5, BURST_INCR, 1'b0, 0, 0);
    end
    measure("RGBA8 1 KB", first, burst_count);
    wait_b(first, burst_count);

    // full RGBA8 SBs in 4 KB bursts
    first = burst_count;
    for (int sb = 0; sb < SbPerSurf; sb += 4) begin
      add_burst(4'(7), surf_base[0] + ADDR_W'(sb * 1024), 127, 5, BURST_INCR, 1'b0, 0, 0);
    end
    measure("RGBA8 4 KB", first, burst_count);
    wait_b(first, burst_count);
    for (int index = first; index < burst_count; index++) begin
      if (bl_mid_closes[index] < 3) begin
        fail($sformatf(
             "4 KB burst %0d closed %0d full buffers while in progress", index, bl_mid_closes[index]
             ));
      end
    end

    // full R8, RG8 and RGBA16F SBs
    first = burst_count;
    for (int sb = 0; sb < SbPerSurf; sb += 4) begin
      add_burst(4'(2), surf_base[1] + ADDR_W'(sb * 256), 31, 5, BURST_INCR, 1'b0, 0, 0);
    end
    for (int sb = 0; sb < SbPerSurf; sb += 16) begin
      add_burst(4'(3), surf_base[1] + ADDR_W'(sb * 256), 127, 5, BURST_INCR, 1'b0, 0, 0);
    end
    for (int sb = 0; sb < 16; sb += 2) begin
      add_burst(4'(4), surf_base[3] + ADDR_W'(sb * 512), 31, 5, BURST_INCR, 1'b0, 0, 0);
    end
    for (int sb = 0; sb < 16; sb++) begin
      add_burst(4'(5), surf_base[2] + ADDR_W'(sb * 2048), 63, 5, BURST_INCR, 1'b0, 0, 0);
    end
    measure("R8, RG8 and RGBA16F", first, burst_count);
    wait_b(first, burst_count);

    // split-strobe fills: each SB written in two half-strobe passes
    first = burst_count;
    for (int sb = 0; sb < 8; sb++) begin
      add_burst(4'(1), surf_base[0] + ADDR_W'(sb * 1024), 31, 5, BURST_INCR, 1'b0, 1, 0);
      add_burst(4'(1), surf_base[0] + ADDR_W'(sb * 1024), 31, 5, BURST_INCR, 1'b0, 2, 0);
    end
    measure("split strobes", first, burst_count);
    wait_b(first, burst_count);
    drain();
    check_image("full SBs");
    $display("full SB phases: %0d full closes, %0d partial closes, %0d passes", close_full_count,
             close_partial_count, pass_count);
    if (close_partial_count != 0) fail("full-SB phases closed partial buffers");

    // WRAP bursts, R8 crossing into the neighbour SB and back, and inside larger SBs
    pass_check = 1'b0;
    first = burst_count;
    add_burst(4'(6), surf_base[1] + 40'h1120, 15, 5, BURST_WRAP, 1'b0, 0, 0);
    add_burst(4'(6), surf_base[1] + 40'h1400, 15, 5, BURST_WRAP, 1'b0, 0, 0);
    add_burst(4'(6), surf_base[1] + 40'h16e0, 7, 5, BURST_WRAP, 1'b0, 3, 0);
    add_burst(4'(8), surf_base[0] + 40'h2160, 7, 5, BURST_WRAP, 1'b0, 0, 0);
    add_burst(4'(8), surf_base[0] + 40'h2100, 15, 5, BURST_WRAP, 1'b0, 3, 0);
    add_burst(4'(8), surf_base[0] + 40'h2398, 3, 3, BURST_WRAP, 1'b0, 0, 0);
    add_burst(4'(9), surf_base[2] + 40'h4180, 15, 5, BURST_WRAP, 1'b0, 0, 0);
    add_burst(4'(9), surf_base[3] + 40'h0a20, 3, 4, BURST_WRAP, 1'b0, 0, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);

    // narrow and unaligned INCR writes
    first = burst_count;
    add_burst(4'(10), surf_base[0] + 40'h3006, 15, 2, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(10), surf_base[0] + 40'h3103, 40, 0, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(10), surf_base[0] + 40'h33f8, 9, 3, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(10), surf_base[0] + 40'h3411, 20, 4, BURST_INCR, 1'b0, 3, 0);
    add_burst(4'(11), surf_base[1] + 40'h20fe, 7, 1, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(11), surf_base[1] + 40'h2217, 3, 5, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(12), surf_base[2] + 40'h6008, 100, 3, BURST_INCR, 1'b1, 3, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);

    // a read hit closes a partial buffer
    first = burst_count;
    add_burst(4'(11), surf_base[1] + 40'h3017, 3, 5, BURST_INCR, 1'b0, 0, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    repeat (20) @(posedge clk);
    mark = close_partial_count;
    if (!ab_busy[0] && !ab_busy[1] && !ab_busy[2] && !ab_busy[3]) fail("partial SB not held open");
    #1;
    close_req[0].surf = SURF_W'(1);
    close_req[0].sb = SB_IDX_W'(40'h3017 >> 8);
    close_req_valid[0] = 1'b1;
    @(posedge clk);
    #1;
    close_req_valid = '0;
    repeat (10) @(posedge clk);
    if (close_partial_count == mark) fail("close request did not close the partial buffer");

    // the texture front closes a partial buffer, alone and in the same cycle as the display front
    drain();
    first = burst_count;
    add_burst(4'(11), surf_base[1] + 40'h3117, 3, 5, BURST_INCR, 1'b0, 0, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    repeat (20) @(posedge clk);
    mark = close_partial_count;
    #1;
    close_req[1].surf = SURF_W'(1);
    close_req[1].sb = SB_IDX_W'(40'h3117 >> 8);
    close_req_valid[1] = 1'b1;
    @(posedge clk);
    #1;
    close_req_valid = '0;
    repeat (10) @(posedge clk);
    if (close_partial_count != mark + 1) fail("texture close request did not close the buffer");

    drain();
    first = burst_count;
    add_burst(4'(11), surf_base[1] + 40'h3217, 3, 5, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(12), surf_base[1] + 40'h3317, 3, 5, BURST_INCR, 1'b0, 0, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    repeat (20) @(posedge clk);
    mark = close_partial_count;
    #1;
    close_req[0].surf = SURF_W'(1);
    close_req[0].sb   = SB_IDX_W'(40'h3217 >> 8);
    close_req[1].surf = SURF_W'(1);
    close_req[1].sb   = SB_IDX_W'(40'h3317 >> 8);
    close_req_valid   = 2'b11;
    @(posedge clk);
    #1;
    close_req_valid = '0;
    repeat (10) @(posedge clk);
    if (close_partial_count != mark + 2) begin
      fail($sformatf("%0d of 2 buffers closed by requests in one cycle", close_partial_count - mark
           ));
    end

    // buffer pressure closes the least recently written buffer
    // One INCR burst leaves R8 SBs 56 to 59 partial, oldest first, so a beat to SB 60 must close
    // SB 56, which the new burst does not write.
    drain();
    mark  = closed_keys.size();
    first = burst_count;
    add_burst(4'(5), surf_base[1] + 40'h38e0, 24, 5, BURST_INCR, 1'b0, 1, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    repeat (20) @(posedge clk);
    if (closed_keys.size() != mark) fail("partial SBs closed with buffers to spare");
    mark  = closed_keys.size();
    first = burst_count;
    add_burst(4'(5), surf_base[1] + 40'h3c00, 0, 5, BURST_INCR, 1'b0, 1, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    if (closed_keys.size() == mark) begin
      fail("no buffer closed for a write to a fifth SB");
    end else begin
      pressure_key = skf_key_t'(closed_keys[mark]);
      if (pressure_key.surf != SURF_W'(1) || pressure_key.sb != SB_IDX_W'(56)) begin
        fail($sformatf(
             "buffer pressure closed surface %0d SB %0d, expected surface 1 SB 56",
             pressure_key.surf,
             pressure_key.sb
             ));
      end
    end
    drain();

    // FIXED burst to a surface and pass-through bursts, with class changes on one ID
    first = burst_count;
    add_burst(4'(13), surf_base[0] + 40'h5000, 3, 5, BURST_FIXED, 1'b0, 0, 0);
    add_burst(4'(14), PtBase + 40'h1000, 40, 5, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(14), PtBase + 40'h2010, 255, 5, BURST_INCR, 1'b0, 0, RESP_SLVERR);
    add_burst(4'(15), PtBase + 40'h4004, 20, 2, BURST_INCR, 1'b1, 0, RESP_EXOKAY);
    add_burst(4'(15), surf_base[0] + 40'h6000, 31, 5, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(15), PtBase + 40'h5000, 3, 5, BURST_FIXED, 1'b0, 0, 0);
    add_burst(4'(14), PtBase + 40'h7000, 15, 5, BURST_WRAP, 1'b0, 3, 0);
    add_burst(4'(13), surf_base[0] + 40'h5400, 31, 5, BURST_INCR, 1'b1, 0, 0);
    add_burst(4'(15), PtBase + 40'h9000, 16, 5, BURST_INCR, 1'b0, 0, RESP_DECERR);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    if (illegal_count != exp_fixed) fail($sformatf("%0d illegal pulses", illegal_count));

    // AW held while hold is high, W of accepted bursts still taken
    first = burst_count;
    add_burst(4'(2), surf_base[0] + 40'h7000, 31, 5, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(2), surf_base[0] + 40'h7400, 31, 5, BURST_INCR, 1'b0, 0, 0);
    @(posedge clk);
    #1;
    hold = 1'b1;
    fork
      run_bursts(first, burst_count);
      begin
        hold_cycles = 0;
        repeat (40) begin
          @(negedge clk);
          if (aw_valid && aw_ready) fail("AW accepted during hold");
          hold_cycles++;
        end
        @(posedge clk);
        #1;
        hold = 1'b0;
      end
    join
    wait_b(first, burst_count);

    // random mix on a few SBs with backpressure everywhere
    aw_gap = 20;
    w_gap = 15;
    b_ready_chance = 70;
    pt_ready_chance = 60;
    enc_ready_chance = 70;
    eng_delay = 5;
    merge_delay = 12;
    first = burst_count;
    for (int index = 0; index < 300; index++) begin
      int pick;
      int surf;
      int sb;
      int offset;
      int size;
      int len;
      logic [ADDR_W-1:0] addr;
      pick = ($random(rand_seed) & 32'h7fff_ffff) % 100;
      surf = ($random(rand_seed) & 32'h7fff_ffff) % NumSurfPlain;
      sb   = 8 + ($random(rand_seed) & 32'h7fff_ffff) % 6;
      if (pick < 10) begin
        add_burst(4'($random(rand_seed)), PtBase + 40'h10_0000 + ADDR_W'(index * 4096), ($random(
                  rand_seed) & 32'h7fff_ffff) % 40, 5, BURST_INCR, 1'b0, 3, 0);
      end else if (pick < 25) begin
        size = ($random(rand_seed) & 32'h7fff_ffff) % 6;
        len = (1 << (1 + ($random(rand_seed) & 32'h7fff_ffff) % 4)) - 1;
        offset = (($random(rand_seed) & 32'h7fff_ffff) % sb_bytes(surf)) & ~((1 << size) - 1);
        addr = surf_base[surf] + ADDR_W'(sb * sb_bytes(surf) + offset);
        add_burst(4'($random(rand_seed)), addr, len, size, BURST_WRAP, 1'b0, 3, 0);
      end else begin
        size = (pick < 40) ? ($random(rand_seed) & 32'h7fff_ffff) % 6 : 5;
        offset = ($random(rand_seed) & 32'h7fff_ffff) % sb_bytes(surf);
        addr = surf_base[surf] + ADDR_W'(sb * sb_bytes(surf) + offset);
        len = ($random(rand_seed) & 32'h7fff_ffff) % 48;
        // keep the burst inside its 4 KB page
        while (len > 0 && ((addr & 40'hfff) + ADDR_W'((len + 1) << size)) > 40'h1000) len = len / 2;
        if (((addr & 40'hfff) + ADDR_W'((len + 1) << size)) > 40'h1000) addr = addr & ~ADDR_W'(31);
        add_burst(4'($random(rand_seed)), addr, len, size, BURST_INCR, 1'b0, (pick < 60) ? 3 : 0,
                  0);
      end
    end
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    drain();
    check_image("final");

    // VIDEO SURFACES
    // Every SB of the video surfaces is written whole in 1 KB bursts, so SBs of 256, 512 and 1024
    // bytes must all close full, and each header index must be allocated once.
    aw_gap = 0;
    w_gap = 0;
    b_ready_chance = 100;
    pt_ready_chance = 100;
    enc_ready_chance = 100;
    eng_delay = 0;
    merge_delay = 6;
    pass_check = 1'b1;
    mark = close_partial_count;
    full_mark = close_full_count;
    alloc_keys.delete();
    first = burst_count;
    for (int surf = NumSurfPlain; surf < NumSurfUsed; surf++) begin
      for (int block = 0; block < surf_pages[surf] * 4; block++) begin
        add_burst(4'(surf), surf_base[surf] + ADDR_W'(block * 1024), 31, 5, BURST_INCR, 1'b0, 0, 0);
      end
    end
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    drain();
    check_image("video surfaces");
    if (close_partial_count != mark) fail("whole video SBs closed as partial buffers");
    if (close_full_count - full_mark != (NumSurfUsed - NumSurfPlain) * SbPerSurf) begin
      fail($sformatf(
           "%0d full closes for %0d video SBs",
           close_full_count - full_mark,
           (NumSurfUsed - NumSurfPlain) * SbPerSurf
           ));
    end
    for (int surf = NumSurfPlain; surf < NumSurfUsed; surf++) begin
      for (int sb = 0; sb < SbPerSurf; sb++) key_seen[sb] = 0;
      foreach (alloc_keys[index]) begin
        probe_key = skf_key_t'(alloc_keys[index]);
        if (int'(probe_key.surf) == surf) begin
          if (int'(probe_key.sb) >= SbPerSurf) fail($sformatf("key %h out of range", probe_key));
          else key_seen[probe_key.sb]++;
        end
      end
      for (int sb = 0; sb < SbPerSurf; sb++) begin
        if (key_seen[sb] != 1) begin
          fail($sformatf("surface %0d SB %0d allocated %0d times", surf, sb, key_seen[sb]));
        end
      end
    end

    // single bytes on both sides of each plane boundary, header indices worked out by hand
    alloc_keys.delete();
    first = burst_count;
    add_burst(4'(1), surf_base[4] + 40'h2fff, 0, 0, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(1), surf_base[4] + 40'h3000, 0, 0, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(1), surf_base[4] + 40'h33ff, 0, 0, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(2), surf_base[5] + 40'h3ffe, 0, 1, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(2), surf_base[5] + 40'h4000, 0, 1, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(2), surf_base[5] + 40'hbffc, 0, 2, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(3), surf_base[6] + 40'h0000, 0, 0, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(3), surf_base[7] + 40'h7fff, 0, 0, BURST_INCR, 1'b0, 0, 0);
    add_burst(4'(3), surf_base[1] + 40'h2f00, 0, 0, BURST_INCR, 1'b0, 0, 0);
    run_bursts(first, burst_count);
    wait_b(first, burst_count);
    drain();
    check_image("plane boundaries");
    boundary_surf = '{4, 4, 4, 5, 5, 5, 6, 7, 1};
    boundary_sb   = '{47, 48, 49, 31, 32, 63, 0, 63, 47};
    if (alloc_keys.size() != 9) begin
      fail($sformatf("%0d allocations for 9 boundary writes", alloc_keys.size()));
    end else begin
      for (int index = 0; index < 9; index++) begin
        probe_key = skf_key_t'(alloc_keys[index]);
        if (int'(probe_key.surf) != boundary_surf[index] ||
            int'(probe_key.sb) != boundary_sb[index]) begin
          fail($sformatf(
               "boundary write %0d allocated surface %0d SB %0d, expected %0d SB %0d",
               index,
               probe_key.surf,
               probe_key.sb,
               boundary_surf[index],
               boundary_sb[index]
               ));
        end
      end
    end

    if (pt_aw_next != part_count || pt_w_part != part_count) begin
      fail($sformatf("%0d of %0d pass-through parts issued", pt_aw_next, part_count));
    end
    if (b_count != burst_count) fail($sformatf("%0d B for %0d bursts", b_count, burst_count));
    $display("totals: %0d bursts, %0d passes, %0d full and %0d partial closes, %0d parts",
             burst_count, pass_count, close_full_count, close_partial_count, part_count);
    if (errors != 0) begin
      $display("FAIL tb_wr_front %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_wr_front");
    $finish;
  end

  initial begin
    #3_000_000;
    $display("FAIL tb_wr_front global timeout");
    $fatal(1);
  end

endmodule

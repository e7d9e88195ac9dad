// Unit testbench of skf_regs: interrupts, plane offsets, tile elimination, page pool, FRAME, counters, texture port.
`timescale 1ns / 1ps
module tb_regs;
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam int unsigned FewSurf = 4;
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [31:0] BlockId = 32'h534B_4601;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegWfloor = 12'h020;
  localparam logic [11:0] RegSavedLo = 12'h400;
  localparam logic [11:0] RegSavedHi = 12'h404;
  localparam logic [11:0] RegElim = 12'h408;
  localparam logic [11:0] RegTileElim = 12'h40c;
  localparam logic [11:0] RegPoolBase = 12'h028;
  localparam logic [11:0] RegPoolPages = 12'h02c;
  localparam logic [11:0] RegPoolLeak = 12'h030;
  localparam logic [11:0] RegPoolLog = 12'h034;
  localparam logic [11:0] RegErrLog = 12'h018;
  localparam logic [11:0] RegQos = 12'h01c;
  localparam logic [11:0] RegFetchLead = 12'h024;
  localparam logic [11:0] RegTexFetchLead = 12'h038;
  localparam logic [11:0] RegTexArAge = 12'h03c;
  localparam int Watchdog = 5000;
  localparam int unsigned MaxSaved = 4095;  // largest bytes_saved of one count event
  localparam int unsigned CarryEvents = 32'((64'h1_0000_0000 / MaxSaved) - 4);  // four short of bit 32

  // IRQ_STATUS bits
  localparam logic [31:0] RdHdr = 32'h01;
  localparam logic [31:0] MergeHdr = 32'h02;
  localparam logic [31:0] MstWr = 32'h04;
  localparam logic [31:0] MstRd = 32'h08;
  localparam logic [31:0] Illegal = 32'h10;
  localparam logic [31:0] FrameDone = 32'h20;
  localparam logic [31:0] PoolEmpty = 32'h40;
  localparam logic [31:0] PoolErr = 32'h80;

  // surface registers
  localparam int SurfCfg = 'h00;
  localparam int SurfBase = 'h04;
  localparam int SurfSize = 'h08;
  localparam int SurfBody = 'h10;
  localparam int SurfEpoch = 'h18;
  localparam int SurfPlane = 'h1c;

  // ring registers
  localparam int RingBaseLo = 'h00;
  localparam int RingBaseHi = 'h04;
  localparam int RingSize = 'h08;
  localparam int RingHead = 'h0c;
  localparam int RingTail = 'h10;

  function automatic skf_cfg_t cfg_surfaces(int unsigned num_surf);
    skf_cfg_t cfg;
    cfg = SKF_CFG_DEFAULT;
    cfg.num_surf = num_surf;
    return cfg;
  endfunction

  localparam skf_cfg_t FewCfg = cfg_surfaces(FewSurf);

  logic clk;
  logic rst_n;

  // DUT PORTS
  skf_apb_req_t apb_req;
  skf_apb_rsp_t apb_rsp;
  logic irq;
  skf_desc_t [NUM_SURF-1:0] desc;
  logic hold;
  logic close_all;
  logic flush;
  logic [NUM_SURF-1:0] flush_mask;
  skf_qos_t qos;
  logic [7:0] fetch_lead;
  logic [7:0] tex_fetch_lead;
  skf_hdr_error_t hdr_err;
  logic hdr_err_valid;
  skf_hdr_error_t tex_hdr_err;
  logic tex_hdr_err_valid;
  logic wr_err;
  logic rd_err;
  logic illegal;
  skf_count_event_t count;
  logic count_valid;
  skf_pool_cfg_t pool_cfg;
  skf_pool_load_t pool_load;
  logic pool_load_valid;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] pool_head;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] pool_tail;
  skf_pool_event_t pool_event;
  skf_pool_log_t pool_log;
  logic pool_log_valid;

  skf_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq),
      .desc_o             (desc),
      .hold_o             (hold),
      .close_all_o        (close_all),
      .flush_o            (flush),
      .flush_mask_o       (flush_mask),
      .qos_o              (qos),
      .fetch_lead_o       (fetch_lead),
      .tex_fetch_lead_o   (tex_fetch_lead),
      .idle_i             (1'b1),
      .count_i            (count),
      .count_valid_i      (count_valid),
      .hdr_err_i          (hdr_err),
      .hdr_err_valid_i    (hdr_err_valid),
      .tex_hdr_err_i      (tex_hdr_err),
      .tex_hdr_err_valid_i(tex_hdr_err_valid),
      .wr_err_i           (wr_err),
      .rd_err_i           (rd_err),
      .illegal_i          (illegal),
      .pool_cfg_o         (pool_cfg),
      .pool_load_o        (pool_load),
      .pool_load_valid_o  (pool_load_valid),
      .pool_head_i        (pool_head),
      .pool_tail_i        (pool_tail),
      .pool_event_i       (pool_event),
      .pool_log_i         (pool_log),
      .pool_log_valid_i   (pool_log_valid)
  );

  // Second instance with four surfaces, for the unmapped counter offsets
  skf_apb_rsp_t few_apb_rsp;
  logic few_select;

  skf_regs #(
      .Cfg(FewCfg)
  ) few_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .apb_req_i          (few_select ? apb_req : '0),
      .apb_rsp_o          (few_apb_rsp),
      .irq_o              (),
      .desc_o             (),
      .hold_o             (),
      .close_all_o        (),
      .flush_o            (),
      .flush_mask_o       (),
      .qos_o              (),
      .fetch_lead_o       (),
      .tex_fetch_lead_o   (),
      .idle_i             (1'b1),
      .count_i            (count),
      .count_valid_i      (count_valid),
      .hdr_err_i          ('0),
      .hdr_err_valid_i    (1'b0),
      .tex_hdr_err_i      ('0),
      .tex_hdr_err_valid_i(1'b0),
      .wr_err_i           (1'b0),
      .rd_err_i           (1'b0),
      .illegal_i          (1'b0),
      .pool_cfg_o         (),
      .pool_load_o        (),
      .pool_load_valid_o  (),
      .pool_head_i        ('0),
      .pool_tail_i        ('0),
      .pool_event_i       ('0),
      .pool_log_i         ('0),
      .pool_log_valid_i   (1'b0)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // ERRORS AND WATCHDOG
  int failures;
  int cycle;
  int cycle_limit;

  task automatic fail(input string message);
    failures++;
    $display("ERROR %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "FAIL tb_regs watchdog at cycle %0d", cycle);
  end

  // APB MASTER
  // With keep_address set, PADDR, PWRITE, PWDATA and PSTRB stay as they were in idle cycles, as a
  // real master may leave them. Otherwise the idle bus is all zero.
  logic keep_address;

  task automatic apb_transfer(input logic write, input logic [11:0] address,
                              input logic [31:0] data, output logic [31:0] read_data,
                              output logic slave_error, input logic [3:0] strobe = 4'hf);
    skf_apb_rsp_t response;
    @(negedge clk);
    apb_req        = '0;
    apb_req.psel   = 1'b1;
    apb_req.pwrite = write;
    apb_req.paddr  = address;
    apb_req.pwdata = data;
    apb_req.pstrb  = strobe;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.5;
    response = few_select ? few_apb_rsp : apb_rsp;
    while (!response.pready) begin
      @(negedge clk);
      #0.5;
      response = few_select ? few_apb_rsp : apb_rsp;
    end
    read_data   = response.prdata;
    slave_error = response.pslverr;
    @(negedge clk);
    if (keep_address) begin
      apb_req.psel    = 1'b0;
      apb_req.penable = 1'b0;
    end else begin
      apb_req = '0;
    end
  endtask

  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data);
    logic slave_error;
    apb_transfer(write, address, data, read_data, slave_error);
    if (slave_error) fail($sformatf("PSLVERR at offset %h", address));
  endtask

  task automatic expect_slverr(input logic [11:0] address, input logic want, input string step);
    logic [31:0] value;
    logic slave_error;
    apb_transfer(1'b0, address, '0, value, slave_error);
    if (slave_error !== want) begin
      fail($sformatf("%s: offset %h PSLVERR %b, expected %b", step, address, slave_error, want));
    end
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    apb_access(1'b1, address, data, ignored);
  endtask

  task automatic reg_write_strobe(input logic [11:0] address, input logic [31:0] data,
                                  input logic [3:0] strobe);
    logic [31:0] ignored;
    logic slave_error;
    apb_transfer(1'b1, address, data, ignored, slave_error, strobe);
    if (slave_error) fail($sformatf("PSLVERR at offset %h", address));
  endtask

  task automatic expect_status(input logic [31:0] want, input string step);
    logic [31:0] value;
    apb_access(1'b0, RegIrqStatus, '0, value);
    if (value != want) fail($sformatf("%s: IRQ_STATUS %h, expected %h", step, value, want));
  endtask

  function automatic logic [11:0] surf_reg(input int surf, input int offset);
    return 12'('h100 + 'h20 * surf + offset);
  endfunction

  function automatic logic [11:0] count_reg(input logic [11:0] offset, input int surf);
    return 12'(offset + 'h10 * surf);
  endfunction

  // one count event per cycle
  task automatic count_event(input int surf, input logic eliminated, input int bytes_saved,
                             input int tiles_kept);
    @(negedge clk);
    count.surf = SURF_W'(surf);
    count.eliminated = eliminated;
    count.bytes_saved = (SB_OFS_W + 1)'(bytes_saved);
    count.tiles_kept = 5'(tiles_kept);
    count_valid = 1'b1;
    @(negedge clk);
    count_valid = 1'b0;
    count = '0;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] want,
                             input string step);
    logic [31:0] value;
    apb_access(1'b0, address, '0, value);
    if (value != want)
      fail($sformatf("%s: offset %h reads %h, expected %h", step, address, value, want));
  endtask

  // FRAME, then the flush that ends its drain
  task automatic frame(output logic [NUM_SURF-1:0] mask);
    int waited;
    reg_write(RegCtrl, 32'h1);
    waited = 0;
    while (!flush && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (!flush) fail("FRAME did not finish");
    mask = flush_mask;
    @(negedge clk);
  endtask

  task automatic expect_desc(input int surf, input logic [PAGE_W:0] split,
                             input logic [PAGE_W-1:0] uv_base, input logic [PAGE_W-1:0] uv_body,
                             input string step);
    if (desc[surf].split_page !== split || desc[surf].uv_base_page !== uv_base ||
        desc[surf].uv_body_page !== uv_body) begin
      fail($sformatf(
           "%s: surface %0d split %h, UV base %h, UV body %h, expected %h, %h, %h",
           step,
           surf,
           desc[surf].split_page,
           desc[surf].uv_base_page,
           desc[surf].uv_body_page,
           split,
           uv_base,
           uv_body
           ));
    end
  endtask

  // Reset released at a rising edge, as a synchronizer on clk drives it, so that the next APB
  // transfer sets up in the first cycle after reset.
  task automatic reset_release(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic pulse(ref logic cause);
    @(negedge clk);
    cause = 1'b1;
    @(negedge clk);
    cause = 1'b0;
  endtask

  function automatic logic [11:0] ring_reg(input int ring, input int offset);
    return 12'('h600 + 'h20 * ring + offset);
  endfunction

  // load pulses of the pool registers, with the values they carried
  int loads;
  skf_pool_load_t last_load;
  skf_pool_cfg_t load_cfg;

  always @(posedge clk) begin
    if (rst_n && pool_load_valid) begin
      loads <= loads + 1;
      last_load <= pool_load;
      load_cfg <= pool_cfg;
    end
  end

  logic write_in_apply;

  always @(posedge clk) begin
    if (!rst_n) write_in_apply <= 1'b0;
    else if (dut.write_access && dut.pool_apply) write_in_apply <= 1'b1;
  end

  task automatic expect_loads(input int want, input string step);
    if (loads != want) fail($sformatf("%s: %0d pool loads, expected %0d", step, loads, want));
  endtask

  task automatic pool_log_event(input int surf, input int sb, input skf_pool_cause_e cause);
    @(negedge clk);
    pool_log.key.surf = SURF_W'(surf);
    pool_log.key.sb = SB_IDX_W'(sb);
    pool_log.cause = cause;
    pool_log_valid = 1'b1;
    @(negedge clk);
    pool_log_valid = 1'b0;
    pool_log = '0;
  endtask

  task automatic leak_event(input int blocks, input logic err);
    @(negedge clk);
    pool_event.leak = LEAK_INC_W'(blocks);
    pool_event.err  = err;
    @(negedge clk);
    pool_event = '0;
  endtask

  // header errors of the display cache, the texture cache or both in one cycle
  task automatic hdr_error(input logic display, input logic texture, input int surf, input int sb,
                           input logic merge = 1'b0);
    @(negedge clk);
    hdr_err.key.surf = SURF_W'(surf);
    hdr_err.key.sb = SB_IDX_W'(sb);
    hdr_err.merge = merge;
    hdr_err.texture = 1'b0;
    hdr_err_valid = display;
    tex_hdr_err.key.surf = SURF_W'(surf + 1);
    tex_hdr_err.key.sb = SB_IDX_W'(sb + 1);
    tex_hdr_err.merge = 1'b0;
    tex_hdr_err.texture = 1'b1;
    tex_hdr_err_valid = texture;
    @(negedge clk);
    hdr_err_valid = 1'b0;
    tex_hdr_err_valid = 1'b0;
  endtask

  task automatic expect_texture_resets(input string step);
    expect_read(RegQos, 32'h0000_4c08, {"QOS ", step});
    expect_read(RegTexFetchLead, 32'h0000_0040, {"TEX_FETCH_LEAD ", step});
    expect_read(RegTexArAge, 32'h0000_0010, {"TEX_AR_AGE ", step});
    if (qos.ar_texture !== 4'd0 || qos.tex_ar_age !== 8'd16 || tex_fetch_lead !== 8'd64) begin
      fail($sformatf(
           "texture settings %0d, %0d, %0d %s", qos.ar_texture, qos.tex_ar_age, tex_fetch_lead, step
           ));
    end
  endtask

  logic [NUM_SURF-1:0] mask;
  string step;
  logic [47:0] saved;

  initial begin
    failures = 0;
    cycle = 0;
    keep_address = $test$plusargs("snapshot");
    cycle_limit = keep_address ? Watchdog + 2 * CarryEvents : Watchdog;
    apb_req = '0;
    few_select = 1'b0;
    wr_err = 1'b0;
    rd_err = 1'b0;
    illegal = 1'b0;
    hdr_err = '0;
    hdr_err_valid = 1'b0;
    tex_hdr_err = '0;
    tex_hdr_err_valid = 1'b0;
    count = '0;
    count_valid = 1'b0;
    loads = 0;
    for (int ring = 0; ring < NUM_CLASSES; ring++) begin
      pool_head[ring] = RING_PTR_W'('h100 + ring);
      pool_tail[ring] = RING_PTR_W'('h1f_0000 + 'h11 * ring);
    end
    pool_event = '0;
    pool_log = '0;
    pool_log_valid = 1'b0;
    reset_release(4);
    expect_read(RegId, BlockId, "ID read set up in the first cycle after reset");

    // SAVED SNAPSHOT ACROSS THE CARRY
    // The idle bus holds the address of SAVED_LO(3) while the counter carries into bit 32, and SAVED_HI
    // must still return bits 47:32 as they were at the SAVED_LO read.
    if (keep_address) begin
      count = '{
          surf: SURF_W'(3),
          eliminated: 1'b0,
          bytes_saved: 12'(MaxSaved),
          tiles_kept: 5'd0
      };
      count_valid = 1'b1;
      repeat (CarryEvents) @(negedge clk);
      count_valid = 1'b0;
      count = '0;
      saved = 48'(CarryEvents) * MaxSaved;
      expect_read(count_reg(RegSavedHi, 3), 32'd0, "SAVED_HI before any SAVED_LO read");
      expect_read(count_reg(RegSavedLo, 3), saved[31:0], "SAVED_LO below the carry");
      repeat (8) begin
        count_event(3, 1'b0, MaxSaved, 0);
        saved += MaxSaved;
      end
      if (apb_req.psel || apb_req.paddr !== count_reg(RegSavedLo, 3) || apb_req.pwrite) begin
        fail("idle bus did not keep the SAVED_LO address");
      end
      if (saved[47:32] != 16'd1) fail("count events did not carry into bit 32");
      expect_read(count_reg(RegSavedHi, 3), 32'd0,
                  "SAVED_HI after a carry behind the SAVED_LO read");
      expect_read(count_reg(RegSavedLo, 3), saved[31:0], "SAVED_LO above the carry");
      expect_read(count_reg(RegSavedHi, 3), 32'(saved[47:32]),
                  "SAVED_HI of the second SAVED_LO read");
    end

    // causes stay set until written with 1
    expect_status('0, "after reset");
    expect_texture_resets("after reset");
    pulse(illegal);
    repeat (20) @(posedge clk);
    expect_status(Illegal, "one ILLEGAL cycle");
    pulse(rd_err);
    repeat (20) @(posedge clk);
    expect_status(Illegal | MstRd, "ILLEGAL then MST_RD_ERR");
    reg_write(RegIrqStatus, 32'h0);
    expect_status(Illegal | MstRd, "write of zero");
    reg_write(RegIrqStatus, ~Illegal);
    expect_status(Illegal, "write of one to every other bit");
    reg_write(RegIrqStatus, Illegal);
    expect_status('0, "write of one to ILLEGAL");

    // irq_o follows the enabled status bits
    reg_write(RegIrqEnable, MstWr);
    pulse(illegal);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high for a disabled cause");
    pulse(wr_err);
    repeat (20) @(posedge clk);
    if (irq !== 1'b1) fail("irq_o low with MST_WR_ERR set and enabled");
    expect_status(Illegal | MstWr, "MST_WR_ERR enabled");
    reg_write(RegIrqStatus, MstWr);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high after MST_WR_ERR was cleared");
    expect_status(Illegal, "MST_WR_ERR cleared");
    reg_write(RegIrqStatus, Illegal);

    // SURF_PLANE: 16 bits, read from the shadow
    reg_write(surf_reg(2, SurfPlane), 32'hffff_ffff);
    expect_read(surf_reg(2, SurfPlane), 32'h0000_ffff, "SURF_PLANE upper bits");
    if (desc[2].plane_pages !== '0) fail("SURF_PLANE reached the active copy before FRAME");

    // a two-plane YUV420_8 surface and an R8 surface with a plane offset
    reg_write(surf_reg(2, SurfCfg), 32'h0000_000d);
    reg_write(surf_reg(2, SurfBase), 32'h0000_1000);
    reg_write(surf_reg(2, SurfSize), 32'h0000_0020);
    reg_write(surf_reg(2, SurfBody), 32'h0000_2000);
    reg_write(surf_reg(2, SurfPlane), 32'h0000_000c);
    reg_write(surf_reg(3, SurfCfg), 32'h0000_0001);
    reg_write(surf_reg(3, SurfBase), 32'h0000_5000);
    reg_write(surf_reg(3, SurfSize), 32'h0000_0010);
    reg_write(surf_reg(3, SurfBody), 32'h0000_0300);
    reg_write(surf_reg(3, SurfPlane), 32'h0000_0004);
    // YUV420_10 whose plane bases wrap below page 0, plane offset above the size
    reg_write(surf_reg(4, SurfCfg), 32'h0000_000f);
    reg_write(surf_reg(4, SurfBase), 32'h0000_0002);
    reg_write(surf_reg(4, SurfSize), 32'h0000_0004);
    reg_write(surf_reg(4, SurfPlane), 32'h0000_0005);
    if (desc[2].enable || desc[3].enable || desc[4].enable) fail("surface enabled before FRAME");
    frame(mask);
    if (mask[4:2] != 3'b111) fail($sformatf("first FRAME flush mask %h", mask));
    if (!desc[2].enable || !desc[4].enable) fail("video surface not enabled");
    if (desc[2].plane_pages !== 16'h000c) fail("SURF_PLANE not applied by FRAME");
    expect_desc(2, 29'h0000_100c, 28'h000_0ff4, 28'h000_1fe8, "YUV420_8");
    expect_desc(3, 29'h0000_5010, 28'h000_4ffc, 28'h000_02f8, "R8");
    expect_desc(4, 29'h0000_0007, 28'hfff_fffd, 28'hfff_fff6, "YUV420_10");
    expect_read(surf_reg(2, SurfEpoch), 32'd1, "epoch after the first FRAME");
    expect_read(surf_reg(3, SurfEpoch), 32'd1, "R8 epoch after the first FRAME");
    expect_read(RegIrqStatus, FrameDone, "FRAME_DONE");
    reg_write(RegIrqStatus, FrameDone);

    // a plane change is a descriptor change for the video surface only
    reg_write(surf_reg(2, SurfPlane), 32'h0000_0010);
    reg_write(surf_reg(3, SurfPlane), 32'h0000_0008);
    expect_read(surf_reg(2, SurfPlane), 32'h0000_0010, "video shadow");
    expect_read(surf_reg(3, SurfPlane), 32'h0000_0008, "R8 shadow");
    if (desc[2].plane_pages !== 16'h000c) fail("shadow write changed the active plane offset");
    frame(mask);
    if (mask[4:2] != 3'b001) fail($sformatf("plane change flush mask %h", mask));
    expect_read(surf_reg(2, SurfEpoch), 32'd2, "video epoch after a plane change");
    expect_read(surf_reg(3, SurfEpoch), 32'd1, "R8 epoch after a plane change");
    expect_read(surf_reg(4, SurfEpoch), 32'd1, "untouched surface epoch");
    expect_desc(2, 29'h0000_1010, 28'h000_0ff0, 28'h000_1fe0, "moved plane");
    expect_desc(3, 29'h0000_5010, 28'h000_4ffc, 28'h000_02f8, "R8 after a plane change");

    // FRAME with no change leaves every epoch, and a format change counts
    frame(mask);
    if (mask != '0) fail($sformatf("FRAME without changes flushed %h", mask));
    reg_write(surf_reg(2, SurfCfg), 32'h0000_0007);
    frame(mask);
    if (mask[4:2] != 3'b001) fail($sformatf("format change flush mask %h", mask));
    expect_read(surf_reg(2, SurfEpoch), 32'd3, "epoch after a format change");
    expect_desc(2, 29'h0000_1020, 28'h000_0ff0, 28'h000_1fe0, "RGBA8 with a plane offset");

    // SURF_EPOCH ignores writes, with no PSLVERR
    reg_write(surf_reg(2, SurfEpoch), 32'h5a5a_a5c4);
    expect_read(surf_reg(2, SurfEpoch), 32'd3, "epoch after a write to it");
    if (desc[2].epoch !== EPOCH_W'(3)) fail("write to SURF_EPOCH changed the active epoch");

    // SAVED takes the bytes of the count event as given
    @(negedge clk);
    count = '{surf: SURF_W'(2), eliminated: 1'b1, bytes_saved: 12'd512, tiles_kept: 5'd0};
    count_valid = 1'b1;
    @(negedge clk);
    count = '{surf: SURF_W'(2), eliminated: 1'b1, bytes_saved: 12'd1024, tiles_kept: 5'd0};
    @(negedge clk);
    count = '{surf: SURF_W'(2), eliminated: 1'b1, bytes_saved: 12'd256, tiles_kept: 5'd0};
    @(negedge clk);
    count_valid = 1'b0;
    expect_read(RegSavedLo + 12'h20, 32'd1792, "SAVED of three eliminations");
    expect_read(count_reg(RegTileElim, 2), 32'd0, "TILE_ELIM after whole eliminations");

    // SURF_CFG.tile_elim: bit 5, shadowed, unlisted bits read as zero
    reg_write(surf_reg(5, SurfCfg), 32'hffff_ffff);
    expect_read(surf_reg(5, SurfCfg), 32'h0000_007f, "SURF_CFG with every bit written");
    reg_write(surf_reg(5, SurfCfg), 32'h0000_003d);
    expect_read(surf_reg(5, SurfCfg), 32'h0000_003d, "YUV420_8 with tile_elim");
    reg_write(surf_reg(5, SurfBase), 32'h0000_3000);
    reg_write(surf_reg(5, SurfSize), 32'h0000_0020);
    reg_write(surf_reg(5, SurfBody), 32'h0000_2000);
    reg_write(surf_reg(5, SurfPlane), 32'h0000_000c);
    // tile_elim on a surface whose UV body page wraps below page 0
    reg_write(surf_reg(6, SurfCfg), 32'h0000_002f);
    reg_write(surf_reg(6, SurfBase), 32'h0000_0100);
    reg_write(surf_reg(6, SurfSize), 32'h0000_0008);
    reg_write(surf_reg(6, SurfBody), 32'h0000_0010);
    reg_write(surf_reg(6, SurfPlane), 32'h0000_0010);
    if (desc[5].enable || desc[5].tile_elim) fail("tile_elim reached the active copy before FRAME");
    frame(mask);
    if (mask[6:2] != 5'b11000) fail($sformatf("tile_elim FRAME flush mask %h", mask));
    if (!desc[5].tile_elim || !desc[6].tile_elim || !desc[5].elim_en || desc[6].elim_en) begin
      fail("tile_elim not applied by FRAME");
    end
    if (desc[2].tile_elim) fail("tile_elim set on a surface that did not program it");
    // UV body page is the body base less three plane offsets
    expect_desc(5, 29'h0000_300c, 28'h000_2ff4, 28'h000_1fdc, "YUV420_8 three-region");
    expect_desc(6, 29'h0000_0110, 28'h000_00f0, 28'hfff_ffe0, "YUV420_10 three-region wrap");
    expect_read(surf_reg(5, SurfEpoch), 32'd1, "epoch after tile_elim is first applied");

    // a change of tile_elim alone is a descriptor change
    reg_write(surf_reg(5, SurfCfg), 32'h0000_001d);
    expect_read(surf_reg(5, SurfCfg), 32'h0000_001d, "tile_elim cleared in the shadow");
    if (!desc[5].tile_elim) fail("shadow write cleared the active tile_elim");
    frame(mask);
    if (mask[6:2] != 5'b01000) fail($sformatf("tile_elim clear flush mask %h", mask));
    if (desc[5].tile_elim) fail("tile_elim still set after FRAME cleared it");
    expect_read(surf_reg(5, SurfEpoch), 32'd2, "epoch after tile_elim is cleared");
    expect_read(surf_reg(6, SurfEpoch), 32'd1, "epoch of a surface that kept tile_elim");
    expect_desc(5, 29'h0000_300c, 28'h000_2ff4, 28'h000_1fe8, "YUV420_8 back to two regions");
    reg_write(surf_reg(5, SurfCfg), 32'h0000_003d);
    frame(mask);
    if (mask[6:2] != 5'b01000) fail($sformatf("tile_elim set again flush mask %h", mask));
    expect_read(surf_reg(5, SurfEpoch), 32'd3, "epoch after tile_elim is set again");
    expect_desc(5, 29'h0000_300c, 28'h000_2ff4, 28'h000_1fdc, "YUV420_8 three regions again");
    expect_read(RegIrqStatus, FrameDone, "FRAME_DONE of the tile_elim changes");
    reg_write(RegIrqStatus, FrameDone);

    // TILE_ELIM: read-only, adds the tiles kept by each count event of its surface
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      step = $sformatf("TILE_ELIM(%0d) after reset", surf);
      expect_read(count_reg(RegTileElim, surf), 32'd0, step);
    end
    count_event(5, 1'b0, 224, 13);
    count_event(5, 1'b0, 192, 15);
    count_event(5, 1'b0, 0, 0);
    count_event(6, 1'b0, 448, 9);
    count_event(5, 1'b1, 512, 0);
    count_event(15, 1'b0, 32, 1);
    expect_read(count_reg(RegTileElim, 5), 32'd28, "TILE_ELIM of partial and full commits");
    expect_read(count_reg(RegTileElim, 6), 32'd9, "TILE_ELIM of another surface");
    expect_read(count_reg(RegTileElim, 15), 32'd1, "TILE_ELIM of the last surface");
    expect_read(count_reg(RegTileElim, 4), 32'd0, "TILE_ELIM of a surface without events");
    expect_read(count_reg(RegElim, 5), 32'd1, "ELIM beside partial commits");
    expect_read(count_reg(RegSavedLo, 5), 32'd928, "SAVED beside partial commits");
    reg_write(count_reg(RegTileElim, 5), 32'h1234_5678);
    expect_read(count_reg(RegTileElim, 5), 32'd28, "TILE_ELIM after a write to it");

    // counters of surfaces at or above num_surf are not mapped
    few_select = 1'b1;
    count_event(3, 1'b0, 64, 7);
    expect_slverr(count_reg(RegTileElim, FewSurf - 1), 1'b0, "last mapped TILE_ELIM");
    expect_read(count_reg(RegTileElim, FewSurf - 1), 32'd7, "TILE_ELIM with four surfaces");
    expect_slverr(count_reg(RegTileElim, FewSurf), 1'b1, "TILE_ELIM beyond num_surf");
    expect_slverr(count_reg(RegTileElim, 15), 1'b1, "TILE_ELIM of surface 15 beyond num_surf");
    expect_slverr(count_reg(RegElim, FewSurf), 1'b1, "ELIM beyond num_surf");
    expect_slverr(surf_reg(FewSurf, SurfCfg), 1'b1, "SURF_CFG beyond num_surf");
    few_select = 1'b0;

    // POOL AND RING REGISTERS
    // reset values, live pointers, unmapped offsets
    few_select = 1'b0;
    expect_read(RegPoolBase, '0, "POOL_BASE after reset");
    expect_read(RegPoolPages, '0, "POOL_PAGES after reset");
    expect_read(RegPoolLeak, '0, "POOL_LEAK after reset");
    expect_read(RegPoolLog, '0, "POOL_LOG after reset");
    if (pool_cfg !== '0) fail("active pool registers not zero after reset");
    for (int ring = 0; ring < NUM_CLASSES; ring++) begin
      step = $sformatf("class %0d after reset", ring);
      expect_read(ring_reg(ring, RingBaseLo), '0, step);
      expect_read(ring_reg(ring, RingBaseHi), '0, step);
      expect_read(ring_reg(ring, RingSize), '0, step);
      expect_read(ring_reg(ring, RingHead), 32'('h100 + ring), step);
      expect_read(ring_reg(ring, RingTail), 32'('h1f_0000 + 'h11 * ring), step);
      expect_slverr(ring_reg(ring, 'h14), 1'b1, step);
      expect_slverr(ring_reg(ring, 'h18), 1'b1, step);
      expect_slverr(ring_reg(ring, 'h1c), 1'b1, step);
    end
    expect_slverr(ring_reg(NUM_CLASSES, RingBaseLo), 1'b1, "ring registers past class 9");
    expect_slverr(12'h5fc, 1'b1, "offset below the ring registers");
    expect_slverr(12'h038, 1'b0, "TEX_FETCH_LEAD after POOL_LOG");
    expect_slverr(12'h040, 1'b1, "offset after TEX_AR_AGE");
    pool_head[4] = 21'h0a_5a5a;
    pool_tail[4] = 21'h15_a5a5;
    expect_read(ring_reg(4, RingHead), 32'h000a_5a5a, "live head");
    expect_read(ring_reg(4, RingTail), 32'h0015_a5a5, "live tail");

    // field widths, shadows read back, nothing applied before FRAME
    reg_write(RegPoolBase, 32'hffff_ffff);
    reg_write(RegPoolPages, 32'hffff_ffff);
    expect_read(RegPoolBase, 32'h0fff_ffff, "POOL_BASE field");
    expect_read(RegPoolPages, 32'h003f_ffff, "POOL_PAGES field");
    reg_write(ring_reg(9, RingBaseLo), 32'hffff_ffff);
    reg_write(ring_reg(9, RingBaseHi), 32'hffff_ffff);
    reg_write(ring_reg(9, RingSize), 32'hffff_ffff);
    reg_write(ring_reg(9, RingHead), 32'hffff_ffff);
    reg_write(ring_reg(9, RingTail), 32'hffff_ffff);
    expect_read(ring_reg(9, RingBaseLo), 32'hffff_ffe0, "RING_BASE_LO field");
    expect_read(ring_reg(9, RingBaseHi), 32'h0000_00ff, "RING_BASE_HI field");
    expect_read(ring_reg(9, RingSize), 32'h0000_001f, "RING_SIZE field");
    expect_read(ring_reg(9, RingHead), 32'('h100 + 9), "RING_HEAD reads live after a write");
    expect_read(ring_reg(9, RingTail), 32'('h1f_0000 + 'h11 * 9), "RING_TAIL reads live");
    reg_write(RegPoolLeak, 32'h1234_5678);
    reg_write(RegPoolLog, 32'h8765_4321);
    expect_read(RegPoolLeak, '0, "POOL_LEAK after a write to it");
    expect_read(RegPoolLog, '0, "POOL_LOG after a write to it");
    repeat (4) @(posedge clk);
    if (pool_cfg !== '0) fail("pool registers reached the active copy before FRAME");
    expect_loads(0, "before the first pool FRAME");

    // a pool of 0x400 pages at page 0x8_0000, classes 0 and 5 with rings
    reg_write(RegPoolBase, 32'h0008_0000);
    reg_write(RegPoolPages, 32'h0000_0400);
    reg_write(ring_reg(0, RingBaseLo), 32'h1234_5660);
    reg_write(ring_reg(0, RingBaseHi), 32'h0000_0012);
    reg_write(ring_reg(0, RingSize), 32'h0000_000a);
    reg_write(ring_reg(0, RingHead), 32'h0000_0000);
    reg_write(ring_reg(0, RingTail), 32'h0000_0400);
    reg_write(ring_reg(5, RingBaseLo), 32'h0000_2000);
    reg_write(ring_reg(5, RingSize), 32'h0000_0003);
    reg_write(ring_reg(5, RingTail), 32'h0000_0008);
    // class 9 back to off, with a head of 0x1f_ffff
    reg_write(ring_reg(9, RingBaseLo), 32'h0000_0000);
    reg_write(ring_reg(9, RingBaseHi), 32'h0000_0000);
    reg_write(ring_reg(9, RingSize), 32'h0000_0000);
    frame(mask);
    @(negedge clk);
    expect_loads(1, "first pool FRAME");
    if (load_cfg.base_page !== 28'h008_0000 || load_cfg.pages !== 22'h00_0400) begin
      fail($sformatf("pool base %h, pages %h at the load", load_cfg.base_page, load_cfg.pages));
    end
    if (load_cfg.ring[0].base !== 35'(40'h12_1234_5660 >> 5) || load_cfg.ring[0].size_log !== 5'd10) begin
      fail($sformatf("class 0 ring %h, size %0d", load_cfg.ring[0].base, load_cfg.ring[0].size_log
           ));
    end
    if (load_cfg.ring[5].base !== 35'(40'h2000 >> 5) || load_cfg.ring[5].size_log !== 5'd3) begin
      fail($sformatf("class 5 ring %h, size %0d", load_cfg.ring[5].base, load_cfg.ring[5].size_log
           ));
    end
    if (load_cfg.ring[9] !== '0) fail("class 9 not off after FRAME");
    if (last_load.ring !== 10'b10_0010_0001 || last_load.head !== 10'b10_0000_0001 ||
        last_load.tail !== 10'b10_0010_0001) begin
      fail($sformatf(
           "load masks ring %b, head %b, tail %b", last_load.ring, last_load.head, last_load.tail));
    end
    if (last_load.head_value[0] !== '0 || last_load.tail_value[0] !== 21'h400 ||
        last_load.tail_value[5] !== 21'h8 || last_load.head_value[9] !== 21'h1f_ffff ||
        last_load.tail_value[9] !== 21'h1f_ffff) begin
      fail("ring pointers of the load differ from those written");
    end
    if (pool_cfg !== load_cfg) fail("active pool registers changed after the load");
    if (mask != '0) fail($sformatf("pool FRAME without compacted surfaces flushed %h", mask));
    reg_write(RegIrqStatus, FrameDone);

    // FRAME with no pool write, and INVALIDATE with one, load nothing
    frame(mask);
    expect_loads(1, "FRAME without pool writes");
    reg_write(ring_reg(3, RingHead), 32'h0000_0010);
    reg_write(RegCtrl, 32'h2);
    repeat (40) @(posedge clk);
    expect_loads(1, "INVALIDATE after a ring write");
    if (pool_cfg !== load_cfg) fail("INVALIDATE changed the active pool registers");

    // only the written registers apply: the head of class 3, and a size written with its value
    reg_write(ring_reg(5, RingSize), 32'h0000_0003);
    frame(mask);
    @(negedge clk);
    expect_loads(2, "FRAME after the head write");
    if (last_load.ring !== 10'b00_0010_1000 || last_load.head !== 10'b00_0000_1000 ||
        last_load.tail !== '0 || last_load.head_value[3] !== 21'h10) begin
      fail($sformatf(
           "load masks ring %b, head %b, tail %b", last_load.ring, last_load.head, last_load.tail));
    end
    if (pool_cfg !== load_cfg || pool_cfg.ring[0].size_log !== 5'd10) begin
      fail("registers that were not written changed");
    end
    if (mask != '0) fail($sformatf("ring write flushed surfaces %h", mask));
    reg_write(RegIrqStatus, FrameDone);

    // SURF_CFG.compact: shadowed, a descriptor change, and tile_elim masked in the active copy
    reg_write(surf_reg(7, SurfCfg), 32'h0000_0057);
    reg_write(surf_reg(7, SurfBase), 32'h0000_7000);
    reg_write(surf_reg(7, SurfSize), 32'h0000_0010);
    reg_write(surf_reg(8, SurfCfg), 32'h0000_0017);
    reg_write(surf_reg(8, SurfBase), 32'h0000_8000);
    reg_write(surf_reg(8, SurfSize), 32'h0000_0010);
    expect_read(surf_reg(7, SurfCfg), 32'h0000_0057, "SURF_CFG with compact");
    if (desc[7].compact) fail("compact reached the active copy before FRAME");
    frame(mask);
    if (mask[8:7] != 2'b11) fail($sformatf("compact FRAME flush mask %h", mask));
    if (!desc[7].compact || desc[7].tile_elim || desc[8].compact) fail("compact not applied");
    expect_read(surf_reg(7, SurfEpoch), 32'd1, "epoch after compact is applied");
    // tile_elim with compact: read back as written, clear in the active copy
    reg_write(surf_reg(7, SurfCfg), 32'h0000_0077);
    expect_read(surf_reg(7, SurfCfg), 32'h0000_0077, "SURF_CFG with compact and tile_elim");
    frame(mask);
    if (mask[8:7] != 2'b01) fail($sformatf("tile_elim under compact flush mask %h", mask));
    if (desc[7].tile_elim || !desc[7].compact) fail("tile_elim not masked by compact");
    expect_read(surf_reg(7, SurfEpoch), 32'd2, "epoch after tile_elim under compact");
    frame(mask);
    if (mask != '0) fail($sformatf("FRAME after tile_elim under compact flushed %h", mask));
    // compact cleared: tile_elim takes effect, a descriptor change
    reg_write(surf_reg(7, SurfCfg), 32'h0000_0037);
    frame(mask);
    if (mask[8:7] != 2'b01) fail($sformatf("compact clear flush mask %h", mask));
    if (!desc[7].tile_elim || desc[7].compact) fail("tile_elim not active after compact cleared");
    expect_read(surf_reg(7, SurfEpoch), 32'd3, "epoch after compact is cleared");
    reg_write(surf_reg(7, SurfCfg), 32'h0000_0077);
    frame(mask);
    if (desc[7].tile_elim || !desc[7].compact) fail("compact set again");
    expect_read(surf_reg(7, SurfEpoch), 32'd4, "epoch after compact is set again");

    // a video surface with compact and tile_elim: UV body page of two regions
    reg_write(surf_reg(10, SurfCfg), 32'h0000_006d);
    reg_write(surf_reg(10, SurfBase), 32'h0000_3000);
    reg_write(surf_reg(10, SurfSize), 32'h0000_0020);
    reg_write(surf_reg(10, SurfBody), 32'h0000_2000);
    reg_write(surf_reg(10, SurfPlane), 32'h0000_000c);
    frame(mask);
    if (desc[10].tile_elim || !desc[10].compact) fail("video surface compact");
    expect_desc(10, 29'h0000_300c, 28'h000_2ff4, 28'h000_1fe8, "YUV420_8 compacted");

    // POOL_BASE and POOL_PAGES change the descriptors of compacted surfaces only
    reg_write(RegPoolBase, 32'h0008_0000);
    frame(mask);
    @(negedge clk);
    expect_loads(3, "POOL_BASE written with its value");
    if (mask[10:7] != 4'b1001) fail($sformatf("POOL_BASE flush mask %h", mask));
    expect_read(surf_reg(7, SurfEpoch), 32'd5, "compacted epoch after POOL_BASE");
    expect_read(surf_reg(8, SurfEpoch), 32'd1, "plain epoch after POOL_BASE");
    if (last_load.ring !== '0) fail("POOL_BASE reprogrammed a class");
    reg_write(RegPoolPages, 32'h0000_0800);
    frame(mask);
    @(negedge clk);
    expect_loads(4, "POOL_PAGES write");
    if (mask[10:7] != 4'b1001) fail($sformatf("POOL_PAGES flush mask %h", mask));
    if (pool_cfg.pages !== 22'h800 || pool_cfg.base_page !== 28'h008_0000) fail("POOL_PAGES apply");
    expect_read(surf_reg(10, SurfEpoch), 32'd3, "compacted video epoch after POOL_PAGES");
    reg_write(ring_reg(2, RingTail), 32'h0000_0020);
    frame(mask);
    if (mask != '0) fail($sformatf("ring write flushed compacted surfaces %h", mask));
    // a surface that sets compact at the same FRAME is changed once
    reg_write(surf_reg(8, SurfCfg), 32'h0000_0057);
    reg_write(RegPoolBase, 32'h0009_0000);
    frame(mask);
    if (mask[10:7] != 4'b1011) fail($sformatf("compact and POOL_BASE flush mask %h", mask));
    expect_read(surf_reg(8, SurfEpoch), 32'd2, "epoch of a surface compacted with a new pool");
    reg_write(RegIrqStatus, FrameDone);

    // a write in the cycle of the apply waits for the next FRAME
    reg_write(RegCtrl, 32'h1);
    @(negedge clk);
    while (dut.drain_state_q != 2'd1 || dut.idle_count_q != 2'd2) @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = ring_reg(6, RingSize);
    apb_req.pwdata = 32'h0000_0004;
    apb_req.pstrb = 4'hf;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(negedge clk);
    apb_req = '0;
    if (!write_in_apply) fail("ring write did not meet the apply cycle");
    while (hold) @(posedge clk);
    @(negedge clk);
    if (pool_cfg.ring[6].size_log !== 5'd0) fail("write in the apply cycle applied at once");
    frame(mask);
    @(negedge clk);
    if (pool_cfg.ring[6].size_log !== 5'd4 || !last_load.ring[6])
      fail("write in the apply cycle lost");
    reg_write(RegIrqStatus, FrameDone);

    // POOL_EMPTY, POOL_ERR and POOL_LOG
    expect_status('0, "before pool events");
    reg_write(RegIrqEnable, PoolErr);
    pool_log_event(7, 'h1_2345, POOL_CAUSE_EMPTY);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o for POOL_EMPTY while only POOL_ERR is enabled");
    expect_status(PoolEmpty, "allocation failure");
    expect_read(RegPoolLog, 32'h8701_2345, "POOL_LOG of an allocation failure");
    pool_log_event(3, 'h0_0042, POOL_CAUSE_OLD);
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) fail("irq_o low with POOL_ERR set and enabled");
    expect_status(PoolEmpty | PoolErr, "old block not freed");
    expect_read(RegPoolLog, 32'h8701_2345, "POOL_LOG keeps the first event");
    reg_write(RegIrqStatus, PoolEmpty);
    expect_status(PoolErr, "POOL_EMPTY cleared");
    expect_read(RegPoolLog, '0, "POOL_LOG cleared with POOL_EMPTY");
    pool_log_event(15, 'hf_ffff, POOL_CAUSE_OLD);
    expect_read(RegPoolLog, 32'h9f0f_ffff, "POOL_LOG of an old block");
    expect_status(PoolErr, "second old block");
    reg_write(RegIrqStatus, PoolErr);
    expect_read(RegPoolLog, '0, "POOL_LOG cleared with POOL_ERR");
    expect_status('0, "POOL_ERR cleared");
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high after POOL_ERR was cleared");
    // POOL_ERR without a log entry
    leak_event(0, 1'b1);
    expect_status(PoolErr, "bad entry");
    expect_read(RegPoolLog, '0, "POOL_ERR event is not logged");
    reg_write(RegIrqStatus, PoolErr);

    // POOL_LEAK adds every increment, one event per cycle
    leak_event(1, 1'b0);
    leak_event(15, 1'b1);
    @(negedge clk);
    pool_event.leak = 4'd3;
    @(negedge clk);
    pool_event.leak = 4'd5;
    @(negedge clk);
    pool_event = '0;
    expect_read(RegPoolLeak, 32'd24, "POOL_LEAK after four increments");
    expect_status(PoolErr, "leak with POOL_ERR");
    reg_write(RegIrqStatus, PoolErr);
    reg_write(RegIrqEnable, '0);

    // PARTIAL STROBES
    // A byte with its strobe low keeps the value last written.
    reg_write(RegWfloor, 32'h1234_5678);
    reg_write_strobe(RegWfloor, 32'ha5a5_a5a5, 4'b0101);
    expect_read(RegWfloor, 32'h12a5_56a5, "WFLOOR with bytes 0 and 2 written");
    reg_write_strobe(RegWfloor, 32'h5a5a_5a5a, 4'b1010);
    expect_read(RegWfloor, 32'h5aa5_5aa5, "WFLOOR with bytes 1 and 3 written");
    reg_write(surf_reg(12, SurfBase), 32'h0765_4321);
    reg_write_strobe(surf_reg(12, SurfBase), 32'h0000_ab00, 4'b0010);
    expect_read(surf_reg(12, SurfBase), 32'h0765_ab21, "SURF_BASE with byte 1 written");
    reg_write(RegPoolBase, 32'h0abc_def0);
    reg_write_strobe(RegPoolBase, 32'h0000_0012, 4'b0001);
    expect_read(RegPoolBase, 32'h0abc_de12, "POOL_BASE with byte 0 written");
    // the tail merges into the value last written, not into the live tail of 0x15_a5a5
    reg_write(ring_reg(4, RingTail), 32'h0003_1234);
    reg_write_strobe(ring_reg(4, RingTail), 32'h0000_5600, 4'b0010);
    expect_read(ring_reg(4, RingTail), 32'h0015_a5a5, "RING_TAIL reads live after a partial write");
    frame(mask);
    @(negedge clk);
    if (!last_load.tail[4] || last_load.tail_value[4] !== 21'h03_5634) begin
      fail($sformatf(
           "class 4 tail %h after a partial write, expected 035634", last_load.tail_value[4]));
    end
    reg_write(RegIrqStatus, FrameDone);

    // TEXTURE PORT REGISTERS
    // QOS[19:16] is the texture ARQOS, and WFLOOR keeps its bits.
    expect_read(RegWfloor, 32'h5aa5_5aa5, "WFLOOR before QOS writes");
    reg_write(RegQos, 32'hffff_ffff);
    expect_read(RegQos, 32'h000f_ffff, "QOS with every bit written");
    if (qos.ar_texture !== 4'hf || qos.ar_display !== 4'hf) fail("QOS fields after all ones");
    reg_write(RegQos, 32'h0000_4c08);
    reg_write_strobe(RegQos, 32'hff05_ffff, 4'b0100);
    expect_read(RegQos, 32'h0005_4c08, "QOS with byte 2 written");
    if (qos.ar_texture !== 4'h5) fail($sformatf("texture ARQOS %0d, expected 5", qos.ar_texture));
    expect_read(RegWfloor, 32'h5aa5_5aa5, "WFLOOR after QOS writes");
    reg_write(RegTexFetchLead, 32'h0000_1234);
    expect_read(RegTexFetchLead, 32'h0000_0034, "TEX_FETCH_LEAD upper bits");
    expect_read(RegFetchLead, 32'h0000_0040, "FETCH_LEAD after a TEX_FETCH_LEAD write");
    if (tex_fetch_lead !== 8'h34 || fetch_lead !== 8'h40) fail("fetch leads after TEX_FETCH_LEAD");
    reg_write(RegTexArAge, 32'hffff_ff00);
    expect_read(RegTexArAge, 32'h0000_0000, "TEX_AR_AGE of zero");
    reg_write_strobe(RegTexArAge, 32'h0000_00ab, 4'b0001);
    expect_read(RegTexArAge, 32'h0000_00ab, "TEX_AR_AGE");
    if (qos.tex_ar_age !== 8'hab) fail($sformatf("texture AR age %h, expected ab", qos.tex_ar_age));
    expect_read(RegQos, 32'h0005_4c08, "QOS after a TEX_AR_AGE write");

    // Read header errors of both caches raise RD_HDR_ERR, and ERR_LOG bit 28 names the port.
    reg_write(RegIrqEnable, RdHdr);
    hdr_error(1'b0, 1'b1, 6, 'h1234);
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) fail("irq_o low after a texture header error");
    expect_status(RdHdr, "texture header error");
    expect_read(RegErrLog, 32'h9700_1235, "ERR_LOG of a texture header error");
    // a later display error leaves the log alone
    hdr_error(1'b1, 1'b0, 2, 'h0042);
    expect_read(RegErrLog, 32'h9700_1235, "ERR_LOG keeps the first error");
    reg_write(RegIrqStatus, RdHdr);
    expect_read(RegErrLog, '0, "ERR_LOG cleared");
    hdr_error(1'b1, 1'b0, 2, 'h0042);
    expect_read(RegErrLog, 32'h8200_0042, "ERR_LOG of a display header error");
    reg_write(RegIrqStatus, RdHdr);
    // both in one cycle: one interrupt, the display error logged
    hdr_error(1'b1, 1'b1, 9, 'hf_fff0);
    expect_status(RdHdr, "header errors on both ports");
    expect_read(RegErrLog, 32'h890f_fff0, "ERR_LOG with both ports in one cycle");
    reg_write(RegIrqStatus, RdHdr);
    // a display merge error with a texture error: both causes, the texture error logged
    hdr_error(1'b1, 1'b1, 4, 'h0777, 1'b1);
    expect_status(RdHdr | MergeHdr, "merge and texture header errors");
    expect_read(RegErrLog, 32'h9500_0778, "ERR_LOG with a merge error beside");
    reg_write(RegIrqStatus, RdHdr | MergeHdr);
    expect_read(RegErrLog, '0, "ERR_LOG cleared again");
    reg_write(RegIrqEnable, '0);

    // reset clears the pool registers, the counter and the log
    pool_log_event(1, 1, POOL_CAUSE_EMPTY);
    @(negedge clk);
    reset_release(2);
    expect_slverr(12'h040, 1'b1, "offset after TEX_AR_AGE set up in the first cycle after reset");
    expect_read(RegPoolBase, '0, "POOL_BASE after a second reset");
    expect_read(RegPoolPages, '0, "POOL_PAGES after a second reset");
    expect_read(RegPoolLeak, '0, "POOL_LEAK after a second reset");
    expect_read(RegPoolLog, '0, "POOL_LOG after a second reset");
    expect_read(ring_reg(0, RingSize), '0, "RING_SIZE after a second reset");
    expect_read(surf_reg(7, SurfCfg), '0, "SURF_CFG after a second reset");
    if (pool_cfg !== '0 || desc[7].compact) fail("active pool registers after a second reset");
    expect_texture_resets("after a second reset");

    // a write set up in the first cycle after reset
    @(negedge clk);
    reset_release(2);
    reg_write(RegFetchLead, 32'h0000_0021);
    expect_read(RegFetchLead, 32'h0000_0021, "FETCH_LEAD written from the first cycle after reset");
    if (fetch_lead !== 8'h21) fail("FETCH_LEAD output after a write in the first cycle");

    if (failures != 0) $fatal(1, "FAIL tb_regs %0d errors", failures);
    $display("PASS tb_regs (%0d cycles)", cycle);
    $finish;
  end

endmodule

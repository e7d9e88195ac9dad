// Unit testbench of skf_pool: allocation, fallback, discards, frees in flight, free errors, hold and FRAME loads.
`timescale 1ns / 1ps
module tb_pool #(
    parameter int unsigned PoolQueue = skf_pkg::cfg_field(skf_pkg::SKF_CFG_DEFAULT, skf_pkg::CfgPoolQueue)
);
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = cfg_set(SKF_CFG_DEFAULT, CfgPoolQueue, PoolQueue);
  localparam int Watchdog = 20000;  // cycles without progress
  // idle_o may rise while bad entries already in a queue are still being discarded, one a cycle, so rest is
  // idle_o high and nothing open for longer than a full queue takes.
  localparam int IdleCycles = PoolQueue + 8;
  localparam logic [MST_ID_W-1:0] RefillId = {ID_WRP, REFILL_READ_INDEX};
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic clk;
  logic rst_n;

  // DUT PORTS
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
  skf_alloc_req_t alloc;
  logic alloc_valid;
  logic alloc_ready;
  skf_alloc_rsp_t alloc_rsp;
  skf_free_req_t free_req;
  logic free_valid;
  logic free_ready;
  skf_free_write_t free_wr;
  logic free_wr_valid;
  logic free_wr_ready;
  logic [1:0] free_b_resp;
  logic free_b_valid;
  skf_axi_mst_ax_t refill_ar;
  logic refill_ar_valid;
  logic refill_ar_ready;
  skf_axi_mst_r_t refill_r;
  logic refill_r_valid;

  skf_pool #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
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
      .alloc_i          (alloc),
      .alloc_valid_i    (alloc_valid),
      .alloc_ready_o    (alloc_ready),
      .alloc_rsp_o      (alloc_rsp),
      .free_i           (free_req),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_wr_o        (free_wr),
      .free_wr_valid_o  (free_wr_valid),
      .free_wr_ready_i  (free_wr_ready),
      .free_b_resp_i    (free_b_resp),
      .free_b_valid_i   (free_b_valid),
      .refill_ar_o      (refill_ar),
      .refill_ar_valid_o(refill_ar_valid),
      .refill_ar_ready_i(refill_ar_ready),
      .refill_r_i       (refill_r),
      .refill_r_valid_i (refill_r_valid)
  );

  // CLOCK AND BOOKKEEPING
  int cycle = 0;
  int last_progress = 0;
  int failures = 0;
  int ops_done = 0;
  string current_op = "start";
  int seed = 1;
  int backpressure = 0;  // percent of cycles with a ready low
  logic trace = 1'b0;  // list every operation as it starts

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > Watchdog) begin
      $fatal(1, "FAIL tb_pool watchdog at cycle %0d in '%s'", cycle, current_op);
    end
  end

  task automatic error(input string text);
    failures++;
    $display("ERROR cycle %0d, '%s': %s", cycle, current_op, text);
  endtask

  // RING MEMORY
  logic [31:0] ring_mem[logic [ADDR_W-1:0]];
  int rd_errors[logic [ADDR_W-1:0]];  // refill reads of a row still to answer with SLVERR
  int wr_errors[logic [ADDR_W-1:0]];  // free writes of an entry still to answer with SLVERR
  int r_latency = 8;
  int b_latency = 8;

  function automatic logic [31:0] mem_word(input logic [ADDR_W-1:0] addr);
    return ring_mem.exists(addr) ? ring_mem[addr] : 32'h0;
  endfunction

  function automatic logic in_ring(input logic [ADDR_W-1:0] addr, input int unsigned bytes);
    logic [ADDR_W-1:0] base;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cfg.ring[c].size_log >= RING_LOG_MIN && cfg.ring[c].size_log <= RING_LOG_MAX) begin
        base = {cfg.ring[c].base, 5'b0};
        if (addr >= base && addr + bytes <= base + (ADDR_W'(RING_ENTRY_BYTES) << cfg.ring[c].size_log)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // REFILL READS
  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [1:0] resp;
    int due;
  } pending_t;

  pending_t r_queue[$];
  pending_t b_queue[$];
  logic refill_forbidden = 1'b0;

  always @(posedge clk) begin
    refill_ar_ready <= ($urandom_range(99) >= backpressure);
    free_wr_ready   <= ($urandom_range(99) >= backpressure);
  end

  always @(posedge clk) begin
    pending_t read;
    if (rst_n && refill_ar_valid && refill_ar_ready) begin
      last_progress = cycle;
      if (refill_ar.id != RefillId || refill_ar.len != 8'd0 || refill_ar.size != 3'd5 ||
          refill_ar.burst != 2'b01 || refill_ar.addr[4:0] != 5'd0) begin
        error($sformatf("refill AR id %h len %0d size %0d burst %0d addr %h", refill_ar.id, refill_ar.len,
                        refill_ar.size, refill_ar.burst, refill_ar.addr));
      end
      if (!in_ring(refill_ar.addr, BEAT_BYTES)) error($sformatf("refill read at %h outside every ring", refill_ar.addr));
      if (refill_forbidden) error($sformatf("refill read at %h while hold is high and no allocation waits",
                                            refill_ar.addr));
      read.addr = refill_ar.addr;
      read.resp = RespOkay;
      if (rd_errors.exists(refill_ar.addr) && rd_errors[refill_ar.addr] > 0) begin
        rd_errors[refill_ar.addr]--;
        read.resp = RespSlverr;
      end
      read.due = cycle + r_latency;
      r_queue.push_back(read);
    end
  end

  always @(negedge clk) begin
    pending_t read;
    refill_r_valid <= 1'b0;
    refill_r <= '0;
    if (rst_n && r_queue.size() != 0 && r_queue[0].due <= cycle) begin
      read = r_queue.pop_front();
      refill_r_valid <= 1'b1;
      refill_r.id <= RefillId;
      refill_r.resp <= read.resp;
      refill_r.last <= 1'b1;
      for (int k = 0; k < RING_BEAT_ENTRIES; k++) begin
        refill_r.data[32*k+:32] <= (read.resp == RespOkay) ? mem_word(read.addr + ADDR_W'(4 * k)) : 32'h0;
      end
    end
  end

  // FREE WRITES
  always @(posedge clk) begin
    pending_t write;
    if (rst_n && free_wr_valid && free_wr_ready) begin
      last_progress = cycle;
      if (free_wr.addr[1:0] != 2'b0 || !in_ring(free_wr.addr, RING_ENTRY_BYTES)) begin
        error($sformatf("free write at %h outside every ring", free_wr.addr));
      end
      write.addr = free_wr.addr;
      write.resp = RespOkay;
      if (wr_errors.exists(free_wr.addr) && wr_errors[free_wr.addr] > 0) begin
        wr_errors[free_wr.addr]--;
        write.resp = RespSlverr;
      end else begin
        ring_mem[free_wr.addr] = {4'b0, free_wr.offset};
      end
      write.due = cycle + b_latency;
      b_queue.push_back(write);
    end
  end

  always @(negedge clk) begin
    pending_t write;
    free_b_valid <= 1'b0;
    free_b_resp <= RespOkay;
    if (rst_n && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
      write = b_queue.pop_front();
      free_b_valid <= 1'b1;
      free_b_resp <= write.resp;
    end
  end

  // EVENTS AND POINTER LIMITS
  logic err_seen = 1'b0;
  logic rd_seen = 1'b0;
  logic wr_seen = 1'b0;
  longint leak_total = 0;

  always @(posedge clk) begin
    logic [RING_PTR_W:0] span;
    if (rst_n) begin
      err_seen <= err_seen | pool_event.err;
      rd_seen <= rd_seen | rd_err;
      wr_seen <= wr_seen | wr_err;
      leak_total <= leak_total + longint'(pool_event.leak);
      if (trace && (pool_event.err || pool_event.leak != '0 || rd_err || wr_err)) begin
        $display("cycle %0d: event err %0b leak %0d rd_err %0b wr_err %0b", cycle, pool_event.err, pool_event.leak,
                 rd_err, wr_err);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (cfg.ring[c].size_log >= RING_LOG_MIN && cfg.ring[c].size_log <= RING_LOG_MAX && !load_valid) begin
          span = ((RING_PTR_W + 1)'(tail[c]) - (RING_PTR_W + 1)'(head[c])) &
              (((RING_PTR_W + 1)'(2) << cfg.ring[c].size_log) - 1);
          if (span > ((RING_PTR_W + 1)'(1) << cfg.ring[c].size_log)) begin
            error($sformatf("class %0d holds %0d entries between head %h and tail %h", c, span, head[c], tail[c]));
          end
        end
      end
    end
  end

  // OPERATIONS
  skf_pool_cfg_t cfg_next;
  skf_pool_load_t load_next;
  logic hold_level = 1'b0;

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    free_valid = 1'b0;
    load_valid = 1'b0;
    hold = 1'b0;
    hold_level = 1'b0;
    repeat (4) @(negedge clk);
    r_queue.delete();
    b_queue.delete();
    rd_errors.delete();
    wr_errors.delete();
    cfg = '0;
    cfg_next = '0;
    load_next = '0;
    r_latency = 8;
    b_latency = 8;
    err_seen = 1'b0;
    rd_seen = 1'b0;
    wr_seen = 1'b0;
    leak_total = 0;
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  task automatic do_load(input logic [NUM_CLASSES-1:0] ring, input logic [NUM_CLASSES-1:0] heads,
                         input logic [NUM_CLASSES-1:0] tails, input logic pool);
    @(negedge clk);
    hold = 1'b1;
    repeat (2) @(negedge clk);
    cfg = cfg_next;
    load = load_next;
    load.ring = ring;
    load.head = heads;
    load.tail = tails;
    load.pool = pool;
    load_valid = 1'b1;
    @(negedge clk);
    // The top holds the pool through the load cycle only, so HOLD drops in the next one.
    load_valid = 1'b0;
    hold = hold_level;
    last_progress = cycle;
  endtask

  // The response is sampled just before the clock edge that takes the request.
  task automatic do_alloc(input int min_class, input logic ok, input int block_class, input longint offset);
    @(negedge clk);
    alloc.min_class = skf_class_t'(min_class);
    alloc_valid = 1'b1;
    forever begin
      #4;
      if (alloc_ready) break;
      @(negedge clk);
    end
    if (alloc_rsp.ok != ok || (ok && (alloc_rsp.block.block_class != skf_class_t'(block_class) ||
                                      alloc_rsp.block.offset != BLOCK_OFS_W'(offset)))) begin
      error($sformatf("allocation from class %0d gave ok %0b class %0d offset %h, the model ok %0b class %0d offset %0h",
                      min_class, alloc_rsp.ok, alloc_rsp.block.block_class, alloc_rsp.block.offset, ok, block_class,
                      offset));
    end
    @(negedge clk);
    alloc_valid = 1'b0;
    last_progress = cycle;
  endtask

  task automatic do_free(input int kind, input int block_class, input longint offset);
    @(negedge clk);
    free_req.kind = skf_free_kind_e'(kind);
    free_req.block.block_class = skf_class_t'(block_class);
    free_req.block.offset = BLOCK_OFS_W'(offset);
    free_valid = 1'b1;
    forever begin
      #4;
      if (free_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    free_valid = 1'b0;
    last_progress = cycle;
  endtask

  task automatic do_idle();
    int quiet;
    quiet = 0;
    while (quiet < IdleCycles) begin
      @(negedge clk);
      if (idle && r_queue.size() == 0 && b_queue.size() == 0 && !free_wr_valid && !refill_ar_valid) quiet++;
      else quiet = 0;
    end
    last_progress = cycle;
  endtask

  function automatic int count_tokens(input string line);
    int count;
    logic blank;
    count = 0;
    blank = 1'b1;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
        blank = 1'b1;
      end else if (blank) begin
        count++;
        blank = 1'b0;
      end
    end
    return count;
  endfunction

  task automatic play(input string path);
    int fd;
    int fields;
    string line;
    string op;
    longint v[5];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL tb_pool cannot open %s", path);
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#" || count_tokens(line) == 0) continue;
      current_op = line.substr(0, line.len() - 2);
      // The format follows the line, because $sscanf gives -1 in Verilator when the line ends first.
      case (count_tokens(line))
        1: fields = $sscanf(line, "%s", op);
        2: fields = $sscanf(line, "%s %h", op, v[0]);
        3: fields = $sscanf(line, "%s %h %h", op, v[0], v[1]);
        4: fields = $sscanf(line, "%s %h %h %h", op, v[0], v[1], v[2]);
        5: fields = $sscanf(line, "%s %h %h %h %h", op, v[0], v[1], v[2], v[3]);
        default: fields = -1;
      endcase
      if (fields != count_tokens(line)) $fatal(1, "FAIL tb_pool unparsed line: %s", line);
      if (trace) $display("cycle %0d: %s", cycle, current_op);
      ops_done++;
      case (op)
        "reset": do_reset();
        "cfg": begin
          cfg_next.base_page = PAGE_W'(v[0]);
          cfg_next.pages = POOL_PAGES_W'(v[1]);
        end
        "ring": begin
          cfg_next.ring[v[0]].base = v[1][ADDR_W-1:BEAT_SHIFT];
          cfg_next.ring[v[0]].size_log = RING_LOG_W'(v[2]);
        end
        "ptr": begin
          load_next.head_value[v[0]] = RING_PTR_W'(v[1]);
          load_next.tail_value[v[0]] = RING_PTR_W'(v[2]);
        end
        "load": do_load(NUM_CLASSES'(v[0]), NUM_CLASSES'(v[1]), NUM_CLASSES'(v[2]), v[3][0]);
        "mem": ring_mem[v[0][ADDR_W-1:0]] = v[1][31:0];
        "alloc": do_alloc(int'(v[0]), v[1][0], int'(v[2]), v[3]);
        "free": do_free(int'(v[0]), int'(v[1]), v[2]);
        "idle": do_idle();
        "expect_ptr": begin
          if (head[v[0]] != RING_PTR_W'(v[1]) || tail[v[0]] != RING_PTR_W'(v[2])) begin
            error($sformatf("class %0d head %0h tail %0h, the model %0h %0h", v[0], head[v[0]], tail[v[0]], v[1], v[2]));
          end
        end
        "expect_word": begin
          if (mem_word(v[0][ADDR_W-1:0]) != v[1][31:0]) begin
            error($sformatf("ring word at %0h is %0h, the model %0h", v[0], mem_word(v[0][ADDR_W-1:0]), v[1]));
          end
        end
        "expect_events": begin
          if (err_seen != v[0][0] || leak_total != v[1] || rd_seen != v[2][0] || wr_seen != v[3][0]) begin
            error($sformatf("POOL_ERR %0b leak %0d rd_err %0b wr_err %0b, the model %0d %0d %0d %0d", err_seen,
                            leak_total, rd_seen, wr_seen, v[0], v[1], v[2], v[3]));
          end
          err_seen = 1'b0;
          rd_seen = 1'b0;
          wr_seen = 1'b0;
          leak_total = 0;
        end
        "rd_error": rd_errors[v[0][ADDR_W-1:0]] = int'(v[1]);
        "wr_error": wr_errors[v[0][ADDR_W-1:0]] = int'(v[1]);
        "latency": begin
          r_latency = int'(v[0]);
          b_latency = int'(v[1]);
        end
        "hold": begin
          @(negedge clk);
          hold_level = v[0][0];
          hold = v[0][0];
        end
        "hold_after": hold_level = v[0][0];
        "no_refill": begin
          refill_forbidden = 1'b1;
          repeat (int'(v[0])) @(negedge clk);
          refill_forbidden = 1'b0;
          last_progress = cycle;
        end
        default: $fatal(1, "FAIL tb_pool unknown operation: %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    string path;
    rst_n = 1'b0;
    cfg = '0;
    load = '0;
    load_valid = 1'b0;
    hold = 1'b0;
    alloc = '0;
    alloc_valid = 1'b0;
    free_req = '0;
    free_valid = 1'b0;
    refill_r = '0;
    refill_r_valid = 1'b0;
    free_b_valid = 1'b0;
    free_b_resp = RespOkay;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("bp=%d", backpressure));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    if (!$value$plusargs("vec=%s", path)) $fatal(1, "FAIL tb_pool no +vec=FILE given");
    play(path);
    current_op = "end";
    if (ops_done == 0) $fatal(1, "FAIL tb_pool no operation in %s", path);
    if (failures != 0) $fatal(1, "FAIL tb_pool %0d errors", failures);
    $display("PASS tb_pool (%0d operations, %0d cycles)", ops_done, cycle);
    $finish;
  end

endmodule

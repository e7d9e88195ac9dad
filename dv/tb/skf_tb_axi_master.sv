module skf_tb_axi_master
  import skf_pkg::*;
  import skf_tb_pkg::*;
#(
  parameter type req_t = skf_pkg::skf_axi_slv_req_t,
  parameter type rsp_t = skf_pkg::skf_axi_slv_rsp_t,
  parameter int unsigned IdWidth = skf_pkg::SLV_ID_W,
  parameter int unsigned Salt = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [63:0] cycle_i,
  output req_t        req_o,
  input  rsp_t        rsp_i
);

  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned AxDepth = 64;
  localparam int unsigned WDepth = 4096;
  localparam int unsigned NumTags = 256;
  localparam int unsigned BufBeats = 65536;

  // SETTINGS
  int unsigned seed;
  int unsigned rready_low = 0;  // percent of cycles RREADY is low
  int unsigned bready_low = 0;
  int unsigned valid_gap = 0;  // percent of cycles AW, W or AR is withheld
  bit gate = 1'b1;  // pushes are dropped while clear
  logic [3:0] aw_qos = '0;
  logic [3:0] ar_qos = '0;

  // FAILURE REPORT
  bit failed = 1'b0;
  string fail_msg = "";

  // AW AND AR QUEUES
  logic [IdWidth-1:0] aw_q_id[0:AxDepth-1];
  logic [ADDR_W-1:0] aw_q_addr[0:AxDepth-1];
  logic [7:0] aw_q_len[0:AxDepth-1];
  logic [2:0] aw_q_size[0:AxDepth-1];
  logic [1:0] aw_q_burst[0:AxDepth-1];
  int aw_q_tag[0:AxDepth-1];
  int aw_q_head;
  int aw_q_count;

  logic [IdWidth-1:0] ar_q_id[0:AxDepth-1];
  logic [ADDR_W-1:0] ar_q_addr[0:AxDepth-1];
  logic [7:0] ar_q_len[0:AxDepth-1];
  logic [2:0] ar_q_size[0:AxDepth-1];
  logic [1:0] ar_q_burst[0:AxDepth-1];
  int ar_q_tag[0:AxDepth-1];
  int ar_q_head;
  int ar_q_count;

  // W QUEUE
  logic [DATA_W-1:0] w_q_data[0:WDepth-1];
  logic [STRB_W-1:0] w_q_strb[0:WDepth-1];
  bit w_q_last[0:WDepth-1];
  int w_q_head;
  int w_q_count;

  // WRITE TAGS
  bit wt_busy[0:NumTags-1];
  bit wt_done[0:NumTags-1];
  bit wt_abandoned[0:NumTags-1];
  logic [1:0] wt_resp[0:NumTags-1];
  longint unsigned wt_cycle[0:NumTags-1];
  int wt_next;
  int wt_fifo[0:NumIds*NumTags-1];
  int wt_fifo_head[0:NumIds-1];
  int wt_fifo_count[0:NumIds-1];

  // READ TAGS
  bit rt_busy[0:NumTags-1];
  bit rt_done[0:NumTags-1];
  bit rt_abandoned[0:NumTags-1];
  logic [1:0] rt_resp[0:NumTags-1];  // worst beat response
  logic [7:0] rt_len[0:NumTags-1];
  int rt_buf[0:NumTags-1];
  int rt_beat[0:NumTags-1];
  int rt_next;
  int rt_fifo[0:NumIds*NumTags-1];
  int rt_fifo_head[0:NumIds-1];
  int rt_fifo_count[0:NumIds-1];

  // READ BEATS
  logic [DATA_W-1:0] rdata[0:BufBeats-1];
  logic [1:0] rresp[0:BufBeats-1];
  longint unsigned rtime[0:BufBeats-1];

  // MEASUREMENTS
  longint signed first_aw_cycle = -1;  // first cycle an AW was offered
  longint signed last_w_cycle = -1;
  longint unsigned w_beats = 0;
  longint signed first_r_cycle = -1;
  longint signed last_r_cycle = -1;
  longint unsigned r_beats = 0;
  longint unsigned wtime[0:BufBeats-1];  // W handshakes, by beat count modulo the buffer
  longint unsigned writes_open = 0;
  longint unsigned reads_open = 0;

  bit seeded = 1'b0;
  bit in_reset = 1'b0;

  req_t req_q;
  req_t req_n;

  assign req_o = req_q;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    for (int i = 0; i < NumTags; i++) begin
      wt_busy[i] = 1'b0;
      rt_busy[i] = 1'b0;
    end
    wt_next = 0;
    rt_next = 0;
    clear_channels();
  end

  function automatic void fail(input string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
    end
    $display("%m: cycle %0d: %s", cycle_i, msg);
  endfunction

  // CHANNEL STATE
  // Open transactions are abandoned at reset, as the link reset requires.
  function automatic void clear_channels();
    for (int i = 0; i < NumTags; i++) begin
      if (wt_busy[i] && !wt_done[i]) begin
        wt_done[i] = 1'b1;
        wt_abandoned[i] = 1'b1;
      end
      if (rt_busy[i] && !rt_done[i]) begin
        rt_done[i] = 1'b1;
        rt_abandoned[i] = 1'b1;
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      wt_fifo_head[i]  = 0;
      wt_fifo_count[i] = 0;
      rt_fifo_head[i]  = 0;
      rt_fifo_count[i] = 0;
    end
    aw_q_head = 0;
    aw_q_count = 0;
    ar_q_head = 0;
    ar_q_count = 0;
    w_q_head = 0;
    w_q_count = 0;
    writes_open = 0;
    reads_open = 0;
  endfunction

  function automatic void measure_reset();
    first_aw_cycle = -1;
    last_w_cycle = -1;
    w_beats = 0;
    first_r_cycle = -1;
    last_r_cycle = -1;
    r_beats = 0;
  endfunction

  function automatic void set_backpressure(input int unsigned ready_low, input int unsigned gap);
    rready_low = ready_low;
    bready_low = ready_low;
    valid_gap  = gap;
  endfunction

  // WRITE TASKS
  task automatic write_burst(input logic [IdWidth-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                             input logic [2:0] size, input logic [1:0] burst, output int tag);
    tag = -1;
    while (gate && (aw_q_count == AxDepth || wt_busy[wt_next])) @(posedge clk_i);
    if (!gate) return;
    tag = wt_next;
    wt_next = (wt_next + 1) % NumTags;
    wt_busy[tag] = 1'b1;
    wt_done[tag] = 1'b0;
    wt_abandoned[tag] = 1'b0;
    wt_resp[tag] = RESP_OKAY;
    aw_q_id[(aw_q_head+aw_q_count)%AxDepth] = id;
    aw_q_addr[(aw_q_head+aw_q_count)%AxDepth] = addr;
    aw_q_len[(aw_q_head+aw_q_count)%AxDepth] = len;
    aw_q_size[(aw_q_head+aw_q_count)%AxDepth] = size;
    aw_q_burst[(aw_q_head+aw_q_count)%AxDepth] = burst;
    aw_q_tag[(aw_q_head+aw_q_count)%AxDepth] = tag;
    aw_q_count++;
    writes_open++;
  endtask

  task automatic write_beat(input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb, input bit last);
    while (gate && w_q_count == WDepth) @(posedge clk_i);
    if (!gate) return;
    w_q_data[(w_q_head+w_q_count)%WDepth] = data;
    w_q_strb[(w_q_head+w_q_count)%WDepth] = strb;
    w_q_last[(w_q_head+w_q_count)%WDepth] = last;
    w_q_count++;
  endtask

  task automatic wait_write(input int tag, output logic [1:0] resp, output bit abandoned);
    resp = RESP_OKAY;
    abandoned = 1'b1;
    if (tag < 0) return;
    while (!wt_done[tag]) @(posedge clk_i);
    resp = wt_resp[tag];
    abandoned = wt_abandoned[tag];
    wt_busy[tag] = 1'b0;
  endtask

  // READ TASKS
  // Beats land in rdata from index buf_index on.
  task automatic read_burst(input logic [IdWidth-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                            input logic [2:0] size, input logic [1:0] burst, input int buf_index, output int tag);
    tag = -1;
    while (gate && (ar_q_count == AxDepth || rt_busy[rt_next])) @(posedge clk_i);
    if (!gate) return;
    if (buf_index + int'(len) >= BufBeats) begin
      fail($sformatf("read buffer index %0d out of range", buf_index));
      return;
    end
    tag = rt_next;
    rt_next = (rt_next + 1) % NumTags;
    rt_busy[tag] = 1'b1;
    rt_done[tag] = 1'b0;
    rt_abandoned[tag] = 1'b0;
    rt_resp[tag] = RESP_OKAY;
    rt_len[tag] = len;
    rt_buf[tag] = buf_index;
    rt_beat[tag] = 0;
    ar_q_id[(ar_q_head+ar_q_count)%AxDepth] = id;
    ar_q_addr[(ar_q_head+ar_q_count)%AxDepth] = addr;
    ar_q_len[(ar_q_head+ar_q_count)%AxDepth] = len;
    ar_q_size[(ar_q_head+ar_q_count)%AxDepth] = size;
    ar_q_burst[(ar_q_head+ar_q_count)%AxDepth] = burst;
    ar_q_tag[(ar_q_head+ar_q_count)%AxDepth] = tag;
    ar_q_count++;
    reads_open++;
  endtask

  task automatic wait_read(input int tag, output logic [1:0] resp, output bit abandoned);
    resp = RESP_OKAY;
    abandoned = 1'b1;
    if (tag < 0) return;
    while (!rt_done[tag]) @(posedge clk_i);
    resp = rt_resp[tag];
    abandoned = rt_abandoned[tag];
    rt_busy[tag] = 1'b0;
  endtask

  task automatic wait_idle();
    while (writes_open != 0 || reads_open != 0) @(posedge clk_i);
  endtask

  // CHANNELS
  always @(posedge clk_i or negedge rst_ni) begin
    int tag;
    int id;
    int index;
    if (!rst_ni) begin
      if (!in_reset) clear_channels();
      in_reset = 1'b1;
      req_q <= '0;
    end else begin
      in_reset = 1'b0;
      if (!seeded) begin
        seed = seed * 7919 + Salt;
        void'($urandom(seed));
        seeded = 1'b1;
      end
      req_n = req_q;

      // AW
      if (req_q.aw_valid && rsp_i.aw_ready) begin
        id = int'(req_q.aw.id);
        wt_fifo[id*NumTags+(wt_fifo_head[id]+wt_fifo_count[id])%NumTags] = aw_q_tag[aw_q_head];
        wt_fifo_count[id]++;
        aw_q_head = (aw_q_head + 1) % AxDepth;
        aw_q_count--;
        req_n.aw_valid = 1'b0;
      end
      if (!req_n.aw_valid && aw_q_count > 0 && !chance(valid_gap)) begin
        req_n.aw_valid = 1'b1;
        req_n.aw = '0;
        req_n.aw.id = aw_q_id[aw_q_head];
        req_n.aw.addr = aw_q_addr[aw_q_head];
        req_n.aw.len = aw_q_len[aw_q_head];
        req_n.aw.size = aw_q_size[aw_q_head];
        req_n.aw.burst = aw_q_burst[aw_q_head];
        req_n.aw.qos = aw_qos;
        if (first_aw_cycle < 0) first_aw_cycle = longint'(cycle_i) + 1;
      end

      // W
      if (req_q.w_valid && rsp_i.w_ready) begin
        wtime[w_beats%BufBeats] = cycle_i;
        w_beats++;
        last_w_cycle = longint'(cycle_i);
        w_q_head = (w_q_head + 1) % WDepth;
        w_q_count--;
        req_n.w_valid = 1'b0;
      end
      if (!req_n.w_valid && w_q_count > 0 && !chance(valid_gap)) begin
        req_n.w_valid = 1'b1;
        req_n.w.data = w_q_data[w_q_head];
        req_n.w.strb = w_q_strb[w_q_head];
        req_n.w.last = w_q_last[w_q_head];
      end

      // B
      if (req_q.b_ready && rsp_i.b_valid) begin
        id = int'(rsp_i.b.id);
        if (wt_fifo_count[id] == 0) begin
          fail($sformatf("B with ID %0d and no write open", id));
        end else begin
          tag = wt_fifo[id*NumTags+wt_fifo_head[id]];
          wt_fifo_head[id] = (wt_fifo_head[id] + 1) % NumTags;
          wt_fifo_count[id]--;
          wt_resp[tag] = rsp_i.b.resp;
          wt_cycle[tag] = cycle_i;
          wt_done[tag] = 1'b1;
          writes_open--;
        end
      end
      req_n.b_ready = !chance(bready_low);

      // AR
      if (req_q.ar_valid && rsp_i.ar_ready) begin
        id = int'(req_q.ar.id);
        rt_fifo[id*NumTags+(rt_fifo_head[id]+rt_fifo_count[id])%NumTags] = ar_q_tag[ar_q_head];
        rt_fifo_count[id]++;
        ar_q_head = (ar_q_head + 1) % AxDepth;
        ar_q_count--;
        req_n.ar_valid = 1'b0;
      end
      if (!req_n.ar_valid && ar_q_count > 0 && !chance(valid_gap)) begin
        req_n.ar_valid = 1'b1;
        req_n.ar = '0;
        req_n.ar.id = ar_q_id[ar_q_head];
        req_n.ar.addr = ar_q_addr[ar_q_head];
        req_n.ar.len = ar_q_len[ar_q_head];
        req_n.ar.size = ar_q_size[ar_q_head];
        req_n.ar.burst = ar_q_burst[ar_q_head];
        req_n.ar.qos = ar_qos;
      end

      // R
      if (req_q.r_ready && rsp_i.r_valid) begin
        id = int'(rsp_i.r.id);
        if (first_r_cycle < 0) first_r_cycle = longint'(cycle_i);
        last_r_cycle = longint'(cycle_i);
        r_beats++;
        if (rt_fifo_count[id] == 0) begin
          fail($sformatf("R with ID %0d and no read open", id));
        end else begin
          tag = rt_fifo[id*NumTags+rt_fifo_head[id]];
          index = rt_buf[tag] + rt_beat[tag];
          rdata[index] = rsp_i.r.data;
          rresp[index] = rsp_i.r.resp;
          rtime[index] = cycle_i;
          if (rsp_i.r.resp > rt_resp[tag]) rt_resp[tag] = rsp_i.r.resp;
          if (rsp_i.r.last != (rt_beat[tag] == int'(rt_len[tag]))) begin
            fail($sformatf("RLAST %0d on beat %0d of a %0d-beat read with ID %0d", rsp_i.r.last, rt_beat[tag],
                           rt_len[tag] + 1, id));
          end
          if (rsp_i.r.last || rt_beat[tag] == int'(rt_len[tag])) begin
            rt_fifo_head[id] = (rt_fifo_head[id] + 1) % NumTags;
            rt_fifo_count[id]--;
            rt_done[tag] = 1'b1;
            reads_open--;
          end else begin
            rt_beat[tag]++;
          end
        end
      end
      req_n.r_ready = !chance(rready_low);

      req_q <= req_n;
    end
  end

  // Responses must hold while valid waits for ready.
  logic [$bits(rsp_i.b)-1:0] b_hold;
  logic [$bits(rsp_i.r)-1:0] r_hold;
  bit b_wait = 1'b0;
  bit r_wait = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (b_wait && (!rsp_i.b_valid || rsp_i.b !== b_hold)) fail("B changed before its handshake");
      if (r_wait && (!rsp_i.r_valid || rsp_i.r !== r_hold)) fail("R changed before its handshake");
      b_wait = rsp_i.b_valid && !req_q.b_ready;
      r_wait = rsp_i.r_valid && !req_q.r_ready;
      b_hold = rsp_i.b;
      r_hold = rsp_i.r;
    end else begin
      b_wait = 1'b0;
      r_wait = 1'b0;
    end
  end

endmodule

// Order of the commit table's writes: entry queue, write-after-read wait and the next AW.
module skf_wr_engine_issue #(
    parameter  int unsigned NumCommit = 8,
    localparam int unsigned EntryW    = (NumCommit > 1) ? $clog2(NumCommit) : 1,
    localparam int unsigned CountW    = $clog2(NumCommit + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // accepted entries
    input logic accept_i,
    input logic [EntryW-1:0] accept_entry_i,
    // write after read
    input skf_pkg::skf_key_t [NumCommit-1:0] key_i,
    output skf_pkg::skf_key_t war_key_o,
    output logic war_key_valid_o,
    input logic war_busy_i,
    output logic [NumCommit-1:0] war_pass_hit_o,
    // entry state
    input logic [NumCommit-1:0] war_ok_i,
    input logic [NumCommit-1:0] has_body_i,
    input logic [NumCommit-1:0] body_aw_i,
    input logic [NumCommit-1:0] poison_i,
    input logic [NumCommit-1:0] poison_aw_i,
    input logic [NumCommit-1:0] poison_b_i,
    input logic [NumCommit-1:0] hdr_req_i,
    input logic poison_fail_i,
    // next AW
    output logic [EntryW-1:0] head_entry_o,
    output logic [CountW-1:0] queued_o,
    output logic [EntryW-1:0] aw_entry_o,
    output skf_pkg::skf_wr_kind_e aw_kind_o,
    input logic aw_ready_i,
    output logic aw_load_o,
    output logic aw_load_hdr_o,
    output logic aw_load_data_o,
    // ring entry writes
    input logic free_wr_valid_i,
    output logic free_wr_ready_o,
    output logic free_load_o
);

  import skf_pkg::*;

  localparam int unsigned WarSettle = 2;  // busy low for WarSettle + 1 cycles with one key

  typedef logic [EntryW-1:0] entry_t;

  function automatic entry_t next_entry(entry_t ptr);
    return (ptr == entry_t'(NumCommit - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ENTRY ORDER
  entry_t order_q[NumCommit];
  entry_t head_q;
  entry_t war_q;
  entry_t tail_q;
  logic [CountW-1:0] queued_q;
  logic [CountW-1:0] war_pending_q;
  entry_t head_entry;
  entry_t war_entry;
  logic order_pop;

  // WRITE AFTER READ
  logic [1:0] war_low_q;
  logic war_pass;

  // AW ISSUE
  logic data_req;
  logic poison_wait;
  skf_wr_kind_e data_kind;
  logic hdr_grant_valid;
  entry_t hdr_entry;
  logic aw_load_hdr;
  logic aw_load_data;

  // ENTRY ORDER
  // Entries are queued in allocation order. The write-after-read pointer runs ahead of the head.
  assign head_entry = order_q[head_q];
  assign war_entry  = order_q[war_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      war_q         <= '0;
      tail_q        <= '0;
      queued_q      <= '0;
      war_pending_q <= '0;
    end else begin
      if (accept_i) begin
        tail_q <= next_entry(tail_q);
      end
      if (order_pop) begin
        head_q <= next_entry(head_q);
      end
      if (war_pass) begin
        war_q <= next_entry(war_q);
      end
      if (accept_i && !order_pop) begin
        queued_q <= queued_q + 1'b1;
      end else if (order_pop && !accept_i) begin
        queued_q <= queued_q - 1'b1;
      end
      if (accept_i && !war_pass) begin
        war_pending_q <= war_pending_q + 1'b1;
      end else if (war_pass && !accept_i) begin
        war_pending_q <= war_pending_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      order_q[tail_q] <= accept_entry_i;
    end
  end

  assign head_entry_o = head_entry;
  assign queued_o = queued_q;

  // WRITE AFTER READ
  // Busy may answer for a key up to two cycles late, so the first write of an entry waits until
  // busy has been low for three cycles with that key presented.
  assign war_key_valid_o = (war_pending_q != '0);
  assign war_key_o = key_i[war_entry];
  assign war_pass = war_key_valid_o && !war_busy_i && (war_low_q == 2'(WarSettle));
  assign war_pass_hit_o = war_pass ? (NumCommit'(1) << war_entry) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      war_low_q <= '0;
    end else if (!war_key_valid_o || war_pass || war_busy_i) begin
      war_low_q <= '0;
    end else if (war_low_q != 2'(WarSettle)) begin
      war_low_q <= war_low_q + 1'b1;
    end
  end

  // AW ISSUE
  // Headers go first because each one retires an entry. Data writes follow in entry order, and a
  // poisoned entry holds the head from its poisoned header AW until that B returns.
  assign poison_wait = poison_aw_i[head_entry] && !poison_b_i[head_entry];
  assign data_req = (queued_q != '0) && war_ok_i[head_entry] && !poison_wait;

  always_comb begin
    data_kind = WR_SIG;
    if (has_body_i[head_entry] && !body_aw_i[head_entry]) begin
      data_kind = WR_BODY;
    end
    if (poison_i[head_entry] && !poison_aw_i[head_entry]) begin
      data_kind = WR_POISON;
    end
  end

  skf_rr_arb #(
      .NumReq(NumCommit)
  ) u_hdr_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (hdr_req_i),
      .accept_i     (aw_load_hdr),
      .grant_o      (),
      .grant_index_o(hdr_entry),
      .valid_o      (hdr_grant_valid)
  );

  // Ring entry writes go after headers and ahead of data writes. They are single beats, about one
  // per commit, so data writes lose little.
  assign aw_load_hdr = aw_ready_i && hdr_grant_valid;
  assign free_load_o = aw_ready_i && !hdr_grant_valid && free_wr_valid_i;
  assign aw_load_data = aw_ready_i && !hdr_grant_valid && !free_wr_valid_i && data_req;
  assign free_wr_ready_o = aw_ready_i && !hdr_grant_valid;
  assign aw_load_o = aw_load_hdr || aw_load_data;
  assign aw_load_hdr_o = aw_load_hdr;
  assign aw_load_data_o = aw_load_data;
  assign aw_entry_o = aw_load_hdr ? hdr_entry : head_entry;

  always_comb begin
    if (aw_load_hdr) begin
      aw_kind_o = WR_HDR;
    end else begin
      aw_kind_o = data_kind;
    end
  end

  // A failed poisoned header retires the head entry, which leaves the queue with it.
  assign order_pop = (aw_load_data && (data_kind == WR_SIG)) || poison_fail_i;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_queue_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queued_q <= CountW'(NumCommit) && war_pending_q <= queued_q);
  a_war_key_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   war_key_valid_o && !war_pass |=> war_key_valid_o && $stable(
      war_key_o
  ));
`endif

endmodule

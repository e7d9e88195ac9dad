// Decoder body FIFO, the merge of fetched run beats into packed beats, and the eight-beat window.
module skf_dec_body #(
    parameter int unsigned FifoBeats = 128,
    parameter int unsigned WindowBeats = 8,
    parameter int unsigned CountW = 8,
    localparam int unsigned SlotW = $clog2(WindowBeats),
    localparam int unsigned FaultW = skf_pkg::BEAT_SHIFT + 1
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The job's beat count marks the end of its body, so the last flag is not needed.
    input  skf_pkg::skf_body_beat_t                                             body_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                                body_valid_i,
    output logic                                                                body_pop_o,
    // bytes that the next fetched beat supplies, and whether it completes a packed beat
    input  logic                                                                gather_ready_i,
    input  logic                    [ skf_pkg::STRB_W-1:0]                      gather_mask_i,
    input  logic                                                                gather_emit_i,
    input  logic                                                                gather_job_last_i,
    // fetched beats owed by accepted jobs
    input  logic                                                                assign_valid_i,
    input  logic                    [skf_pkg::BEATS_W-1:0]                      assign_beats_i,
    // oldest packed beat still needed, and packed beats loaded so far
    input  logic                    [          CountW-1:0]                      head_i,
    output logic                    [          CountW-1:0]                      tail_o,
    output logic                    [     WindowBeats-1:0][skf_pkg::DATA_W-1:0] window_o,
    // lowest byte of each packed beat that a failed fetched beat supplied, or 32 when none
    output logic                    [     WindowBeats-1:0][         FaultW-1:0] window_fault_o,
    output logic                                                                empty_o
);

  import skf_pkg::*;

  localparam int unsigned PointerW = $clog2(FifoBeats);
  localparam int unsigned FillW = $clog2(FifoBeats + 1);
  localparam int unsigned OwedW = 10;
  localparam logic [FaultW-1:0] NoFault = FaultW'(STRB_W);

  // FIFO STATE
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [FillW-1:0] fill_q;
  logic [FifoBeats-1:0] error_q;  // error flag per stored beat
  logic read_pending_q;  // RAM read issued last cycle
  logic read_error_q;
  logic [DATA_W-1:0] read_data;
  logic [OwedW-1:0] owed_q;  // fetched beats of accepted jobs not yet taken
  logic [CountW-1:0] tail_q;
  logic [STRB_W-1:0] read_mask_q;  // gather control of the beat being read
  logic read_emit_q;

  logic window_room;
  logic take_ok;
  logic fifo_write;
  logic fifo_read;
  logic bypass;
  logic load;
  logic [CountW-1:0] in_window;
  logic [STRB_W-1:0] load_mask;
  logic [BEAT_SHIFT-1:0] load_low;
  logic load_emit;
  logic [DATA_W-1:0] load_data;
  logic load_error;
  logic [DATA_W-1:0] partial_q;  // packed beat merged so far
  logic [FaultW-1:0] partial_fault_q;
  logic [DATA_W-1:0] merged;
  logic [FaultW-1:0] merged_fault;

  // The window may take a beat while fewer than WindowBeats beats at or above head are loaded or
  // on their way. Beats below head are dead and their slots are free.
  assign in_window = tail_q + CountW'(read_pending_q && read_emit_q) - head_i;
  assign window_room = $signed(in_window) < $signed(CountW'(WindowBeats));
  assign take_ok = (owed_q != '0) && gather_ready_i && window_room;

  assign bypass = body_valid_i && (fill_q == '0) && !read_pending_q && take_ok;
  assign fifo_write = body_valid_i && !bypass;
  assign fifo_read = (fill_q != '0) && take_ok;
  assign load = read_pending_q || bypass;

  assign body_pop_o = bypass || fifo_read;
  assign empty_o = (fill_q == '0) && !read_pending_q;
  assign tail_o = tail_q;

  // BODY RAM
  skf_ram_1r1w #(
      .Depth(FifoBeats),
      .Width(DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (fifo_write),
      .wr_addr_i(write_pointer_q),
      .wr_data_i(body_i.data),
      .wr_strb_i({STRB_W{1'b1}}),
      .rd_en_i  (fifo_read),
      .rd_addr_i(read_pointer_q),
      .rd_data_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      fill_q <= '0;
      read_pending_q <= 1'b0;
      read_emit_q <= 1'b0;
      owed_q <= '0;
      tail_q <= '0;
    end else begin
      if (fifo_write) write_pointer_q <= write_pointer_q + 1'b1;
      if (fifo_read) read_pointer_q <= read_pointer_q + 1'b1;
      fill_q <= fill_q + FillW'(fifo_write) - FillW'(fifo_read);
      read_pending_q <= fifo_read;
      if (fifo_read) read_emit_q <= gather_emit_i;
      owed_q <= owed_q + (assign_valid_i ? OwedW'(assign_beats_i) : '0) - OwedW'(body_pop_o);
      if (load && load_emit) tail_q <= tail_q + 1'b1;
    end
  end

  // ERROR FLAGS
  always_ff @(posedge clk_i) begin
    if (fifo_write) error_q[write_pointer_q] <= body_i.err;
    if (fifo_read) begin
      read_error_q <= error_q[read_pointer_q];
      read_mask_q  <= gather_mask_i;
    end
  end

  // RUN MERGE
  // Fetched beats of one packed beat index arrive one after another, one per run that has bytes
  // in it. Each supplies its own byte range, and the last of them completes the packed beat.
  // An error marks only the bytes from the failed copy on, because the tiles of earlier runs in
  // that beat read their own good copies. The copies come in byte order, so the first failed one
  // gives the lowest byte.
  assign load_mask  = read_pending_q ? read_mask_q : gather_mask_i;
  assign load_emit  = read_pending_q ? read_emit_q : gather_emit_i;
  assign load_data  = read_pending_q ? read_data : body_i.data;
  assign load_error = read_pending_q ? read_error_q : body_i.err;

  always_comb begin
    for (int unsigned index = 0; index < STRB_W; index++) begin
      merged[8*index+:8] = load_mask[index] ? load_data[8*index+:8] : partial_q[8*index+:8];
    end
    load_low = '0;
    for (int index = STRB_W - 1; index >= 0; index--) begin
      if (load_mask[index]) load_low = BEAT_SHIFT'(index);
    end
    merged_fault = partial_fault_q;
    if (partial_fault_q == NoFault && load_error) merged_fault = FaultW'(load_low);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
      partial_fault_q <= NoFault;
    end else if (load) begin
      partial_q <= load_emit ? '0 : merged;
      partial_fault_q <= load_emit ? NoFault : merged_fault;
    end
  end

  // WINDOW
  // Packed beat b of the body stream lands in slot b mod WindowBeats.
  always_ff @(posedge clk_i) begin
    if (load && load_emit) begin
      window_o[tail_q[SlotW-1:0]] <= merged;
      window_fault_o[tail_q[SlotW-1:0]] <= merged_fault;
    end
  end

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fifo_write |-> fill_q != FillW'(FifoBeats));
  a_pop_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_pop_o |-> owed_q != '0);
  a_owed_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   assign_valid_i |-> owed_q <= OwedW'(2 ** OwedW - 1 - SB_BEATS_MAX));
  a_load_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> $signed(
      tail_q - head_i
  ) < $signed(
      CountW'(WindowBeats)
  ));
  a_body_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_valid_i |-> !$isunknown(body_i.err));
  a_window_pow2 :
  assert property (@(posedge clk_i) (2 ** SlotW) == WindowBeats);

  // bytes of the partial packed beat supplied so far
  logic read_job_last_q;
  logic load_job_last;
  logic [STRB_W-1:0] covered_q;
  logic [STRB_W-1:0] covered;

  always_ff @(posedge clk_i) begin
    if (fifo_read) read_job_last_q <= gather_job_last_i;
  end

  assign load_job_last = read_pending_q ? read_job_last_q : gather_job_last_i;
  assign covered = covered_q | load_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) covered_q <= '0;
    else if (load) covered_q <= load_emit ? '0 : covered;
  end

  a_take_gathered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) body_pop_o |-> gather_ready_i);
  a_merge_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> (covered_q & load_mask) == '0);
  a_emit_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load && load_emit && !load_job_last |-> covered == '1);
  a_merge_ascending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> (covered_q >> load_low) == '0);
  a_fault_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load |-> (merged_fault == NoFault) || covered[merged_fault[BEAT_SHIFT-1:0]]);
  a_emit_from_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load && load_emit |-> (covered & (covered + 1'b1)) == '0);
  a_job_last_emits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && load_job_last |-> load_emit);
`endif

endmodule

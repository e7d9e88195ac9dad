// Decoder body FIFO and the eight-beat window that the record aligner reads.
module skf_dec_body #(
    parameter int unsigned FifoBeats = 128,
    parameter int unsigned WindowBeats = 8,
    parameter int unsigned CountW = 8,
    localparam int unsigned SlotW = $clog2(WindowBeats)
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The job's beat count marks the end of its body, so the last flag is not needed.
    input  skf_pkg::skf_body_beat_t                                             body_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                                body_valid_i,
    output logic                                                                body_pop_o,
    // beats owed by accepted jobs
    input  logic                                                                assign_valid_i,
    input  logic                    [skf_pkg::BEATS_W-1:0]                      assign_beats_i,
    // oldest beat still needed, and beats loaded so far
    input  logic                    [          CountW-1:0]                      head_i,
    output logic                    [          CountW-1:0]                      tail_o,
    output logic                    [     WindowBeats-1:0][skf_pkg::DATA_W-1:0] window_o,
    output logic                    [     WindowBeats-1:0]                      window_error_o,
    output logic                                                                empty_o
);

  import skf_pkg::*;

  localparam int unsigned PointerW = $clog2(FifoBeats);
  localparam int unsigned FillW = $clog2(FifoBeats + 1);
  localparam int unsigned OwedW = 10;

  // FIFO STATE
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [FillW-1:0] fill_q;
  logic [FifoBeats-1:0] error_q;  // error flag per stored beat
  logic read_pending_q;  // RAM read issued last cycle
  logic read_error_q;
  logic [DATA_W-1:0] read_data;
  logic [OwedW-1:0] owed_q;  // beats of accepted jobs not yet taken
  logic [CountW-1:0] tail_q;

  logic window_room;
  logic fifo_write;
  logic fifo_read;
  logic bypass;
  logic load;
  logic [CountW-1:0] in_window;

  // The window may take a beat while fewer than WindowBeats beats at or above head are loaded or
  // on their way. Beats below head are dead and their slots are free.
  assign in_window = tail_q + CountW'(read_pending_q) - head_i;
  assign window_room = $signed(in_window) < $signed(CountW'(WindowBeats));

  assign bypass = body_valid_i && (fill_q == '0) && !read_pending_q && (owed_q != '0) &&
      window_room;
  assign fifo_write = body_valid_i && !bypass;
  assign fifo_read = (fill_q != '0) && (owed_q != '0) && window_room;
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
      owed_q <= '0;
      tail_q <= '0;
    end else begin
      if (fifo_write) write_pointer_q <= write_pointer_q + 1'b1;
      if (fifo_read) read_pointer_q <= read_pointer_q + 1'b1;
      fill_q <= fill_q + FillW'(fifo_write) - FillW'(fifo_read);
      read_pending_q <= fifo_read;
      owed_q <= owed_q + (assign_valid_i ? OwedW'(assign_beats_i) : '0) - OwedW'(body_pop_o);
      if (load) tail_q <= tail_q + 1'b1;
    end
  end

  // ERROR FLAGS
  always_ff @(posedge clk_i) begin
    if (fifo_write) error_q[write_pointer_q] <= body_i.err;
    if (fifo_read) read_error_q <= error_q[read_pointer_q];
  end

  // WINDOW
  // Beat b of the body stream lands in slot b mod WindowBeats.
  always_ff @(posedge clk_i) begin
    if (load) begin
      window_o[tail_q[SlotW-1:0]] <= read_pending_q ? read_data : body_i.data;
      window_error_o[tail_q[SlotW-1:0]] <= read_pending_q ? read_error_q : body_i.err;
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
`endif

endmodule

package skf_tb_pkg;
  import skf_pkg::*;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegInvalMask = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegErrLog = 12'h018;
  localparam logic [11:0] RegQos = 12'h01C;
  localparam logic [11:0] RegWfloor = 12'h020;
  localparam logic [11:0] RegFetchLead = 12'h024;
  localparam logic [11:0] RegPoolBase = 12'h028;
  localparam logic [11:0] RegPoolPages = 12'h02C;
  localparam logic [11:0] RegPoolLeak = 12'h030;
  localparam logic [11:0] RegPoolLog = 12'h034;
  localparam logic [11:0] RegTexFetchLead = 12'h038;
  localparam logic [11:0] RegTexArAge = 12'h03C;
  localparam logic [11:0] RegSurf = 12'h100;
  localparam logic [11:0] RegCount = 12'h400;
  localparam logic [11:0] RegRing = 12'h600;  // five registers per class, 32 bytes apart
  localparam logic [11:0] RegRingEnd = 12'h740;
  localparam logic [31:0] IrqIllegal = 32'h10;
  localparam logic [31:0] IrqFrameDone = 32'h20;
  localparam logic [31:0] IrqErrors = 32'h1F;
  localparam logic [31:0] IrqPoolEmpty = 32'h40;
  localparam logic [31:0] IrqPoolErr = 32'h80;

  // Ring registers of a class: base low and high, size, head and tail
  function automatic logic [11:0] ring_reg(input int block_class, input int index);
    return RegRing + 12'(32 * block_class + 4 * index);
  endfunction

  // BURST
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } skf_tb_burst_t;

  // RANDOM DRAWS
  function automatic bit chance(input int unsigned percent);
    return percent != 0 && $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] noise();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  // AXI ADDRESS HELPERS
  function automatic logic [ADDR_W-1:0] beat_addr(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                                  input logic [2:0] size, input logic [1:0] burst,
                                                  input int beat);
    logic [ADDR_W-1:0] bytes;
    logic [ADDR_W-1:0] total;
    logic [ADDR_W-1:0] low;
    bytes = ADDR_W'(1) << size;
    if (burst == BURST_FIXED || beat == 0) return addr;
    if (burst == BURST_WRAP) begin
      total = bytes * (ADDR_W'(len) + 1);
      low   = addr & ~(total - 1);
      return low + ((addr - low + ADDR_W'(beat) * bytes) & (total - 1));
    end
    return (addr & ~(bytes - 1)) + ADDR_W'(beat) * bytes;
  endfunction

  // Last byte of the last beat of a burst, for tests of the bytes a burst covers
  function automatic logic [ADDR_W-1:0] last_byte(input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                                  input logic [2:0] size, input logic [1:0] burst);
    logic [ADDR_W-1:0] bytes;
    bytes = ADDR_W'(1) << size;
    return (beat_addr(addr, len, size, burst, int'(len)) & ~(bytes - 1)) + bytes - 1;
  endfunction

  // Byte lanes that a beat at this address carries.
  function automatic logic [STRB_W-1:0] lane_mask(input logic [ADDR_W-1:0] addr, input logic [2:0] size);
    logic [STRB_W-1:0] mask;
    int unsigned first;
    int unsigned last;
    first = addr[BEAT_SHIFT-1:0];
    last  = (first & ~((1 << size) - 1)) + (1 << size) - 1;
    mask  = '0;
    for (int unsigned b = first; b <= last; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] strobe_bits(input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] bits;
    for (int b = 0; b < STRB_W; b++) bits[8*b+:8] = {8{strb[b]}};
    return bits;
  endfunction

  // A legal burst inside [lo, hi) of at most max_beats beats that crosses no 4 KB boundary.
  // kind 0: INCR full width, 1: INCR narrow, 2: INCR unaligned, 3: WRAP
  function automatic skf_tb_burst_t pick_burst(input logic [ADDR_W-1:0] lo, input logic [ADDR_W-1:0] hi,
                                               input int kind, input int max_beats);
    skf_tb_burst_t pick;
    logic [ADDR_W-1:0] span;
    logic [ADDR_W-1:0] bytes;
    logic [ADDR_W-1:0] total;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] aligned;
    logic [ADDR_W-1:0] room;
    int wraps;
    span = hi - lo;
    pick.size = kind == 0 ? 3'd5 : 3'($urandom_range(kind == 1 ? 4 : 5, 0));
    bytes = ADDR_W'(1) << pick.size;
    if (kind == 3) begin
      pick.burst = BURST_WRAP;
      wraps = $urandom_range(3, 0);
      pick.len = 8'((2 << wraps) - 1);
      while (bytes * (ADDR_W'(pick.len) + 1) > span && pick.len > 1) pick.len = 8'((int'(pick.len) + 1) / 2 - 1);
      total = bytes * (ADDR_W'(pick.len) + 1);
      base = (lo + total - 1) & ~(total - 1);
      base = base + total * ADDR_W'($urandom_range(int'((hi - base) / total) - 1, 0));
      pick.addr = base + bytes * ADDR_W'($urandom_range(int'(pick.len), 0));
      return pick;
    end
    pick.burst = BURST_INCR;
    if (kind == 2) pick.addr = lo + ADDR_W'($urandom_range(int'(span) - 1, 0));
    else pick.addr = lo + bytes * ADDR_W'($urandom_range(int'(span / bytes) - 1, 0));
    aligned = pick.addr & ~(bytes - 1);
    room = hi - aligned;
    if (room > ADDR_W'(4096) - ADDR_W'(aligned[11:0])) room = ADDR_W'(4096) - ADDR_W'(aligned[11:0]);
    room = room / bytes;
    if (room > ADDR_W'(max_beats)) room = ADDR_W'(max_beats);
    pick.len = 8'($urandom_range(int'(room) - 1, 0));
    return pick;
  endfunction

endpackage

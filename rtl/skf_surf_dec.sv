// Two-stage surface decode of a request address against the active descriptors.
module skf_surf_dec #(
    parameter type payload_t = logic
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  skf_pkg::skf_desc_t   [skf_pkg::NUM_SURF-1:0] desc_i,
    input  logic                                         in_valid_i,
    output logic                                         in_ready_o,
    input  logic                 [  skf_pkg::ADDR_W-1:0] in_addr_i,
    input  payload_t                                     in_data_i,
    output logic                                         out_valid_o,
    input  logic                                         out_ready_i,
    output payload_t                                     out_data_o,
    output logic                 [  skf_pkg::ADDR_W-1:0] out_addr_o,
    output logic                                         out_hit_o,
    output logic                 [  skf_pkg::SURF_W-1:0] out_surf_o,
    output skf_pkg::skf_sb_fmt_t                         out_sb_fmt_o,
    output logic                 [skf_pkg::SB_IDX_W-1:0] out_sb_o,
    output logic                 [skf_pkg::SB_OFS_W-1:0] out_offset_o
);

  import skf_pkg::*;

  // STAGE 1: RANGE AND PLANE COMPARES
  logic stage1_valid_q;
  logic stage1_ready;
  payload_t stage1_data_q;
  logic [ADDR_W-1:0] stage1_addr_q;
  logic [NUM_SURF-1:0] stage1_match_q;
  logic [NUM_SURF-1:0] stage1_plane_q;
  logic [NUM_SURF-1:0] match;
  logic [NUM_SURF-1:0] plane;
  logic [PAGE_W-1:0] addr_page;

  assign addr_page = in_addr_i[ADDR_W-1:PAGE_SHIFT];

  // The end page and the split page come from descriptor flops only, so the address meets three
  // plain compares.
  logic [NUM_SURF-1:0][PAGE_W:0] end_page;

  // Only the range and plane fields of each descriptor are compared here.
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    skf_desc_t desc;
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      desc = desc_i[surf];
      end_page[surf] = {1'b0, desc.base_page} + (PAGE_W + 1)'(desc.size_pages);
      match[surf] = desc.enable && (addr_page >= desc.base_page) &&
          ({1'b0, addr_page} < end_page[surf]);
      plane[surf] = match[surf] && fmt_video(desc.format) && ({1'b0, addr_page} >= desc.split_page);
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign in_ready_o = !stage1_valid_q || stage1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      stage1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      stage1_data_q  <= in_data_i;
      stage1_addr_q  <= in_addr_i;
      stage1_match_q <= match;
      stage1_plane_q <= plane;
    end
  end

  // STAGE 2: PRIORITY PICK AND SB INDEX
  // The lowest matching surface wins when software programs overlapping ranges.
  logic pick_hit;
  logic [SURF_W-1:0] pick_surf;
  // The picked descriptor is read for its plane bases and format only.
  // verilator lint_off UNUSEDSIGNAL
  skf_desc_t pick_desc;
  // verilator lint_on UNUSEDSIGNAL
  skf_sb_fmt_t pick_sb_fmt;
  logic [PAGE_W-1:0] plane_base_page;
  logic [ADDR_W-1:0] plane_offset;
  logic [3:0] shift;

  always_comb begin
    pick_hit  = 1'b0;
    pick_surf = '0;
    for (int surf = NUM_SURF - 1; surf >= 0; surf--) begin
      if (stage1_match_q[surf]) begin
        pick_hit  = 1'b1;
        pick_surf = SURF_W'(surf);
      end
    end
    pick_desc          = desc_i[pick_surf];
    pick_sb_fmt.plane  = stage1_plane_q[pick_surf];
    pick_sb_fmt.format = pick_desc.format;
    plane_base_page    = pick_sb_fmt.plane ? pick_desc.uv_base_page : pick_desc.base_page;
    shift              = sb_shift(pick_sb_fmt);
    plane_offset       = stage1_addr_q - page_addr(plane_base_page);
  end

  // Results wait in a two-entry queue, so the consumer's ready reaches only its count and not the
  // load enables of the decode registers.
  typedef struct packed {
    payload_t data;
    logic [ADDR_W-1:0] addr;
    logic hit;
    logic [SURF_W-1:0] surf;
    skf_sb_fmt_t sb_fmt;
    logic [SB_IDX_W-1:0] sb;
    logic [SB_OFS_W-1:0] offset;
  } result_t;

  result_t result;
  result_t result_out;

  always_comb begin
    result.data   = stage1_data_q;
    result.addr   = stage1_addr_q;
    result.hit    = pick_hit;
    result.surf   = pick_surf;
    result.sb_fmt = pick_sb_fmt;
    result.sb     = SB_IDX_W'(plane_offset >> shift);
    result.offset = SB_OFS_W'(plane_offset) & ((SB_OFS_W'(1) << shift) - 1'b1);
  end

  skf_fifo #(
      .data_t(result_t),
      .Depth (2)
  ) u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_data_i  (result),
      .in_valid_i (stage1_valid_q),
      .in_ready_o (stage1_ready),
      .out_data_o (result_out),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    ()
  );

  assign out_data_o   = result_out.data;
  assign out_addr_o   = result_out.addr;
  assign out_hit_o    = result_out.hit;
  assign out_surf_o   = result_out.surf;
  assign out_sb_fmt_o = result_out.sb_fmt;
  assign out_sb_o     = result_out.sb;
  assign out_offset_o = result_out.offset;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_surf_o
  ));
  a_plane_video :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && out_sb_fmt_o.plane |-> out_hit_o && fmt_video(
      out_sb_fmt_o.format
  ));
  a_plane_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage1_valid_q |-> (stage1_plane_q & ~stage1_match_q) == '0);
`endif

endmodule

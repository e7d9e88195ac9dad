// APB4 registers: descriptor and pool shadows, FRAME and INVALIDATE drain, counters and interrupts.
module skf_regs #(
    parameter skf_pkg::skf_cfg_t Cfg = skf_pkg::SKF_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input skf_pkg::skf_apb_req_t apb_req_i,
    output skf_pkg::skf_apb_rsp_t apb_rsp_o,
    output logic irq_o,
    // descriptors and commands
    output skf_pkg::skf_desc_t [skf_pkg::NUM_SURF-1:0] desc_o,
    output logic hold_o,
    output logic close_all_o,
    output logic flush_o,
    output logic [skf_pkg::NUM_SURF-1:0] flush_mask_o,
    output skf_pkg::skf_qos_t qos_o,
    output logic [7:0] fetch_lead_o,
    output logic [7:0] tex_fetch_lead_o,
    // status and events
    input logic idle_i,
    input skf_pkg::skf_count_event_t count_i,
    input logic count_valid_i,
    input skf_pkg::skf_hdr_error_t hdr_err_i,
    input logic hdr_err_valid_i,
    input skf_pkg::skf_hdr_error_t tex_hdr_err_i,
    input logic tex_hdr_err_valid_i,
    input logic wr_err_i,
    input logic rd_err_i,
    input logic illegal_i,
    // page pool
    output skf_pkg::skf_pool_cfg_t pool_cfg_o,
    output skf_pkg::skf_pool_load_t pool_load_o,
    output logic pool_load_valid_o,
    input logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] pool_head_i,
    input logic [skf_pkg::NUM_CLASSES-1:0][skf_pkg::RING_PTR_W-1:0] pool_tail_i,
    input skf_pkg::skf_pool_event_t pool_event_i,
    input skf_pkg::skf_pool_log_t pool_log_i,
    input logic pool_log_valid_i
);

  import skf_pkg::*;

  localparam int unsigned NumSurf = cfg_field(Cfg, CfgNumSurf);
  localparam logic [31:0] BlockId = 32'h534B_4601;
  localparam int unsigned SavedW = 48;
  localparam int unsigned IrqW = 8;

  // register offsets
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
  localparam logic [11:0] SurfBlock = 12'h100;  // 0x20 per surface
  localparam logic [11:0] CountBlock = 12'h400;  // 0x10 per surface
  localparam logic [11:0] RingBlock = 12'h600;  // 0x20 per block class
  localparam logic [2:0] RingRegs = 3'd5;  // base low, base high, size, head, tail

  // interrupt causes
  localparam int unsigned IrqRdHdr = 0;
  localparam int unsigned IrqMergeHdr = 1;
  localparam int unsigned IrqMstWr = 2;
  localparam int unsigned IrqMstRd = 3;
  localparam int unsigned IrqIllegal = 4;
  localparam int unsigned IrqFrameDone = 5;
  localparam int unsigned IrqPoolEmpty = 6;
  localparam int unsigned IrqPoolErr = 7;

  // reset values
  // display ARQOS 8, commit AWQOS 0, urgent AWQOS 12, write-side ARQOS 4, window 1024, floor 0,
  // texture ARQOS 0, texture AR age 16
  localparam skf_qos_t QosReset = {8'd16, 4'd0, 16'd0, 16'd1024, 4'd4, 4'd12, 4'd0, 4'd8};
  localparam logic [7:0] FetchLeadReset = 8'd64;
  localparam logic [7:0] TexFetchLeadReset = 8'd64;

  typedef enum logic [1:0] {
    DrainIdle,
    DrainWait,
    DrainApply
  } drain_state_e;

  // APB ACCESS
  logic ready_q;
  logic access;
  logic setup;
  logic write_access;
  logic [11:0] address;
  logic [31:0] write_data;
  logic [31:0] read_data;
  logic address_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // Byte address bits, protection and the upper command bits are not decoded.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.pprot, apb_req_i.paddr[1:0], write_data[31:IrqW]};
  // verilator lint_on UNUSEDSIGNAL

  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign write_access = access && apb_req_i.pwrite;
  assign address = {apb_req_i.paddr[11:2], 2'b00};

  always_comb begin
    logic [APB_STRB_W-1:0] strobe;
    logic [APB_DATA_W-1:0] data;
    strobe = apb_req_i.pstrb;
    data   = apb_req_i.pwdata;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      write_data[8*byte_index+:8] = strobe[byte_index] ? data[8*byte_index+:8] : 8'h00;
    end
  end

  // surface register decode
  logic surf_hit;
  // Only the surface number bits of the offsets are decoded.
  // verilator lint_off UNUSEDSIGNAL
  logic [11:0] surf_offset;
  logic [11:0] count_offset;
  // verilator lint_on UNUSEDSIGNAL
  logic [SURF_W-1:0] surf_sel;
  logic [2:0] surf_reg;
  logic count_hit;
  logic [SURF_W-1:0] count_sel;
  logic [1:0] count_reg;

  assign surf_hit = (address >= SurfBlock) && (address < SurfBlock + 12'(NumSurf * 32));
  assign surf_offset = address - SurfBlock;
  assign surf_sel = surf_offset[5+:SURF_W];
  assign surf_reg = address[4:2];
  assign count_hit = (address >= CountBlock) && (address < CountBlock + 12'(NumSurf * 16));
  assign count_offset = address - CountBlock;
  assign count_sel = count_offset[4+:SURF_W];
  assign count_reg = address[3:2];

  // ring register decode, offsets 0x14 to 0x1C of each class unmapped
  logic ring_hit;
  // verilator lint_off UNUSEDSIGNAL
  logic [11:0] ring_offset;
  // verilator lint_on UNUSEDSIGNAL
  logic [CLASS_W-1:0] ring_sel;
  logic [2:0] ring_reg;

  assign ring_offset = address - RingBlock;
  assign ring_sel = ring_offset[5+:CLASS_W];
  assign ring_reg = address[4:2];
  assign ring_hit = (address >= RingBlock) && (address < RingBlock + 12'(NUM_CLASSES * 32)) &&
      (ring_reg < RingRegs);

  // WRITABLE STATE
  skf_desc_t [NUM_SURF-1:0] shadow_q;
  skf_desc_t [NUM_SURF-1:0] active_q;
  logic [NUM_SURF-1:0] inval_mask_q;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  skf_qos_t qos_q;
  logic [7:0] fetch_lead_q;
  logic [7:0] tex_fetch_lead_q;
  logic ctrl_frame;
  logic ctrl_invalidate;
  logic [IrqW-1:0] irq_clear;

  assign ctrl_frame = write_access && (address == RegCtrl) && write_data[0];
  assign ctrl_invalidate = write_access && (address == RegCtrl) && write_data[1];
  assign irq_clear = (write_access && (address == RegIrqStatus)) ? write_data[IrqW-1:0] : '0;

  // Register images are wider than some fields, and the epoch is read from the active copy.
  // verilator lint_off UNUSEDSIGNAL
  // partial-strobe write of a 32-bit register
  function automatic logic [31:0] merge_write(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8] :
          old_value[8*byte_index+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] surf_read(skf_desc_t desc, logic [2:0] reg_index,
                                            logic [EPOCH_W-1:0] epoch);
    unique case (reg_index)
      3'd0: return {25'd0, desc.compact, desc.tile_elim, desc.elim_en, desc.format, desc.enable};
      3'd1: return {4'd0, desc.base_page};
      3'd2: return {16'd0, desc.size_pages};
      3'd3: return {4'd0, desc.hdr_page};
      3'd4: return {4'd0, desc.body_page};
      3'd5: return {4'd0, desc.sig_page};
      3'd6: return {24'd0, epoch};
      3'd7: return {16'd0, desc.plane_pages};
      default: return '0;
    endcase
  endfunction

  function automatic skf_desc_t surf_write(skf_desc_t desc, logic [2:0] reg_index,
                                           logic [31:0] value, logic [3:0] strobe);
    skf_desc_t updated;
    logic [31:0] merged;
    updated = desc;
    merged  = merge_write(surf_read(desc, reg_index, '0), value, strobe);
    unique case (reg_index)
      3'd0: begin
        updated.enable = merged[0];
        updated.format = skf_fmt_e'(merged[3:1]);
        updated.elim_en = merged[4];
        updated.tile_elim = merged[5];
        updated.compact = merged[6];
      end
      3'd1: updated.base_page = merged[PAGE_W-1:0];
      3'd2: updated.size_pages = merged[SIZE_W-1:0];
      3'd3: updated.hdr_page = merged[PAGE_W-1:0];
      3'd4: updated.body_page = merged[PAGE_W-1:0];
      3'd5: updated.sig_page = merged[PAGE_W-1:0];
      3'd7: updated.plane_pages = merged[SIZE_W-1:0];
      default: ;
    endcase
    return updated;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // DRAIN CONTROL
  // A command waits until the whole block has been idle for two cycles, so that a request
  // accepted in the cycle HOLD rose has reached a unit's idle flag.
  drain_state_e drain_state_q;
  logic pending_frame_q;
  logic pending_invalidate_q;
  logic [NUM_SURF-1:0] pending_mask_q;
  logic drain_frame_q;
  logic [NUM_SURF-1:0] drain_mask_q;
  logic [1:0] idle_count_q;
  logic [NUM_SURF-1:0] changed;
  logic apply;

  assign apply = (drain_state_q == DrainApply);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q        <= DrainIdle;
      pending_frame_q      <= 1'b0;
      pending_invalidate_q <= 1'b0;
      pending_mask_q       <= '0;
      drain_frame_q        <= 1'b0;
      drain_mask_q         <= '0;
      idle_count_q         <= '0;
      hold_o               <= 1'b0;
      close_all_o          <= 1'b0;
      flush_o              <= 1'b0;
      flush_mask_o         <= '0;
    end else begin
      close_all_o <= 1'b0;
      flush_o     <= 1'b0;
      if (ctrl_frame) pending_frame_q <= 1'b1;
      if (ctrl_invalidate) begin
        pending_invalidate_q <= 1'b1;
        pending_mask_q <= pending_mask_q | inval_mask_q;
      end

      unique case (drain_state_q)
        DrainIdle: begin
          idle_count_q <= '0;
          // Both commands close the FILL buffers, or a partial buffer would keep the drain open.
          if (pending_frame_q || pending_invalidate_q || ctrl_frame || ctrl_invalidate) begin
            drain_state_q        <= DrainWait;
            hold_o               <= 1'b1;
            drain_frame_q        <= pending_frame_q || ctrl_frame;
            drain_mask_q         <= pending_mask_q | (ctrl_invalidate ? inval_mask_q : '0);
            close_all_o          <= 1'b1;
            pending_frame_q      <= 1'b0;
            pending_invalidate_q <= 1'b0;
            pending_mask_q       <= '0;
          end
        end
        DrainWait: begin
          if (!idle_i) idle_count_q <= '0;
          else if (idle_count_q != 2'd2) idle_count_q <= idle_count_q + 1'b1;
          if (idle_i && (idle_count_q == 2'd2)) drain_state_q <= DrainApply;
        end
        DrainApply: begin
          drain_state_q <= DrainIdle;
          hold_o        <= 1'b0;
          flush_o       <= 1'b1;
          flush_mask_o  <= drain_mask_q | (drain_frame_q ? changed : '0);
        end
        default: drain_state_q <= DrainIdle;
      endcase
    end
  end

  // POOL REGISTERS
  typedef struct packed {
    logic [ADDR_W-1:BEAT_SHIFT] base;
    logic [RING_LOG_W-1:0] size_log;
    logic [RING_PTR_W-1:0] head;
    logic [RING_PTR_W-1:0] tail;
  } ring_shadow_t;

  logic [PAGE_W-1:0] pool_base_q;
  logic [POOL_PAGES_W-1:0] pool_pages_q;
  ring_shadow_t [NUM_CLASSES-1:0] ring_shadow_q;
  logic pool_base_written_q;
  logic pool_pages_written_q;
  logic [NUM_CLASSES-1:0] ring_written_q;
  logic [NUM_CLASSES-1:0] head_written_q;
  logic [NUM_CLASSES-1:0] tail_written_q;
  logic pool_apply;
  logic pool_moved;
  logic pool_base_write;
  logic pool_pages_write;
  logic [NUM_CLASSES-1:0] ring_write;
  logic [NUM_CLASSES-1:0] head_write;
  logic [NUM_CLASSES-1:0] tail_write;

  // Pointer reads come from the pool, not from the shadow.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [31:0] ring_read(ring_shadow_t ring, logic [2:0] reg_index,
                                            logic [RING_PTR_W-1:0] head,
                                            logic [RING_PTR_W-1:0] tail);
    unique case (reg_index)
      3'd0: return {ring.base[31:BEAT_SHIFT], BEAT_SHIFT'(0)};
      3'd1: return {24'd0, ring.base[ADDR_W-1:32]};
      3'd2: return {27'd0, ring.size_log};
      3'd3: return {11'd0, head};
      3'd4: return {11'd0, tail};
      default: return '0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Strobes merge into the values last written, also for the pointers, which read live.
  function automatic ring_shadow_t ring_write_value(ring_shadow_t ring, logic [2:0] reg_index,
                                                    logic [31:0] value, logic [3:0] strobe);
    ring_shadow_t updated;
    logic [31:0] merged;
    updated = ring;
    merged  = merge_write(ring_read(ring, reg_index, ring.head, ring.tail), value, strobe);
    unique case (reg_index)
      3'd0: updated.base[31:BEAT_SHIFT] = merged[31:BEAT_SHIFT];
      3'd1: updated.base[ADDR_W-1:32] = merged[ADDR_W-33:0];
      3'd2: updated.size_log = merged[RING_LOG_W-1:0];
      3'd3: updated.head = merged[RING_PTR_W-1:0];
      3'd4: updated.tail = merged[RING_PTR_W-1:0];
      default: ;
    endcase
    return updated;
  endfunction

  assign pool_base_write  = write_access && (address == RegPoolBase);
  assign pool_pages_write = write_access && (address == RegPoolPages);

  always_comb begin
    for (int ring = 0; ring < NUM_CLASSES; ring++) begin
      ring_write[ring] = write_access && ring_hit && (ring_sel == CLASS_W'(ring));
      head_write[ring] = ring_write[ring] && (ring_reg == 3'd3);
      tail_write[ring] = ring_write[ring] && (ring_reg == 3'd4);
    end
  end

  // A FRAME applies only the registers written since the last one. A write in the cycle of the
  // apply keeps its flag, so the next FRAME applies it.
  assign pool_apply = apply && drain_frame_q;
  assign pool_moved = pool_base_written_q || pool_pages_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_base_q          <= '0;
      pool_pages_q         <= '0;
      ring_shadow_q        <= '0;
      pool_base_written_q  <= 1'b0;
      pool_pages_written_q <= 1'b0;
      ring_written_q       <= '0;
      head_written_q       <= '0;
      tail_written_q       <= '0;
    end else begin
      if (pool_base_write) begin
        pool_base_q <= PAGE_W'(merge_write(32'(pool_base_q), apb_req_i.pwdata, apb_req_i.pstrb));
      end
      if (pool_pages_write) begin
        pool_pages_q <=
            POOL_PAGES_W'(merge_write(32'(pool_pages_q), apb_req_i.pwdata, apb_req_i.pstrb));
      end
      if (write_access && ring_hit) begin
        ring_shadow_q[ring_sel] <=
            ring_write_value(ring_shadow_q[ring_sel], ring_reg, apb_req_i.pwdata, apb_req_i.pstrb);
      end

      pool_base_written_q  <= (pool_base_written_q && !pool_apply) || pool_base_write;
      pool_pages_written_q <= (pool_pages_written_q && !pool_apply) || pool_pages_write;
      ring_written_q       <= (pool_apply ? '0 : ring_written_q) | ring_write;
      head_written_q       <= (pool_apply ? '0 : head_written_q) | head_write;
      tail_written_q       <= (pool_apply ? '0 : tail_written_q) | tail_write;
    end
  end

  // active copy and the load pulse, in the cycle in which the descriptors change
  skf_pool_cfg_t pool_cfg_q;
  skf_pool_load_t pool_load_q;
  logic pool_load_valid_q;

  // Icarus Verilog takes no variable index into a struct member on the left, so the per-class
  // values are formed by generate loops.
  skf_ring_cfg_t [NUM_CLASSES-1:0] ring_cfg_next;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] head_values;
  logic [NUM_CLASSES-1:0][RING_PTR_W-1:0] tail_values;

  for (genvar ring = 0; ring < NUM_CLASSES; ring++) begin : g_ring_apply
    assign ring_cfg_next[ring] = ring_written_q[ring] ?
        {ring_shadow_q[ring].base, ring_shadow_q[ring].size_log} : pool_cfg_q.ring[ring];
    assign head_values[ring] = ring_shadow_q[ring].head;
    assign tail_values[ring] = ring_shadow_q[ring].tail;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_cfg_q        <= '0;
      pool_load_q       <= '0;
      pool_load_valid_q <= 1'b0;
    end else begin
      pool_load_valid_q <= pool_apply && (pool_moved || (ring_written_q != '0));
      if (pool_apply) begin
        if (pool_base_written_q) pool_cfg_q.base_page <= pool_base_q;
        if (pool_pages_written_q) pool_cfg_q.pages <= pool_pages_q;
        pool_cfg_q.ring <= ring_cfg_next;
        pool_load_q.head_value <= head_values;
        pool_load_q.tail_value <= tail_values;
        pool_load_q.pool <= pool_moved;
        pool_load_q.ring <= ring_written_q;
        pool_load_q.head <= head_written_q;
        pool_load_q.tail <= tail_written_q;
      end
    end
  end

  assign pool_cfg_o = pool_cfg_q;
  assign pool_load_o = pool_load_q;
  assign pool_load_valid_o = pool_load_valid_q;

  // DESCRIPTORS
  skf_desc_t [NUM_SURF-1:0] applied;
  logic [NUM_SURF-1:0][EPOCH_W-1:0] active_epoch;

  // Fields that software programs. The plane offset of a single-plane surface has no effect, so it
  // is left out with the epoch and the derived fields.
  function automatic skf_desc_t programmed(skf_desc_t desc);
    skf_desc_t fields;
    fields = desc;
    fields.epoch = '0;
    fields.split_page = '0;
    fields.uv_base_page = '0;
    fields.uv_body_page = '0;
    if (!fmt_video(desc.format)) fields.plane_pages = '0;
    return fields;
  endfunction

  // Plane bases of the active copy. A single-plane surface splits at its end page, so no address
  // of it reaches the UV plane.
  function automatic skf_desc_t derive(skf_desc_t desc);
    skf_desc_t result;
    logic [PAGE_W-1:0] plane_offset;
    result = desc;
    plane_offset = PAGE_W'(desc.plane_pages);
    result.split_page = {1'b0, desc.base_page} +
        (PAGE_W + 1)'(fmt_video(desc.format) ? desc.plane_pages : desc.size_pages);
    result.uv_base_page = desc.base_page - plane_offset;
    result.uv_body_page = desc.body_page - (plane_offset << 1) -
        (desc.tile_elim ? plane_offset : '0);
    return result;
  endfunction

  // A surface has changed when its programmed fields differ from those of the active copy, with
  // tile_elim as software wrote it, or when a compacted surface sees a new pool.
  logic [NUM_SURF-1:0] active_tile_elim_q;  // tile_elim as written, before compact masks it

  always_comb begin
    skf_desc_t shadow;
    skf_desc_t active;
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      shadow = shadow_q[surf];
      active = active_q[surf];
      active.tile_elim = active_tile_elim_q[surf];
      active_epoch[surf] = active_q[surf].epoch;
      changed[surf] = (programmed(shadow) != programmed(active)) ||
          (pool_moved && active_q[surf].compact);
      shadow.epoch = active_q[surf].epoch + 1'b1;
      shadow.tile_elim = shadow.tile_elim && !shadow.compact;
      applied[surf] = derive(shadow);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      active_q <= '0;
      active_tile_elim_q <= '0;
    end else begin
      if (write_access && surf_hit) begin
        shadow_q[surf_sel] <=
            surf_write(shadow_q[surf_sel], surf_reg, apb_req_i.pwdata, apb_req_i.pstrb);
      end
      if (apply && drain_frame_q) begin
        for (int surf = 0; surf < NUM_SURF; surf++) begin
          if (changed[surf]) begin
            active_q[surf] <= applied[surf];
            active_tile_elim_q[surf] <= shadow_q[surf].tile_elim;
          end
        end
      end
    end
  end

  always_comb begin
    skf_desc_t desc;
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      desc = active_q[surf];
      desc.enable = desc.enable && (surf < NumSurf);
      desc_o[surf] = desc;
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_mask_q     <= '0;
      irq_enable_q     <= '0;
      qos_q            <= QosReset;
      fetch_lead_q     <= FetchLeadReset;
      tex_fetch_lead_q <= TexFetchLeadReset;
    end else if (write_access) begin
      unique case (address)
        RegInvalMask:
        inval_mask_q <= NUM_SURF'(merge_write(
            32'(inval_mask_q), apb_req_i.pwdata, apb_req_i.pstrb
        ));
        RegIrqEnable:
        irq_enable_q <= IrqW'(merge_write(32'(irq_enable_q), apb_req_i.pwdata, apb_req_i.pstrb));
        RegQos: begin
          {qos_q.ar_texture, qos_q[15:0]} <= 20'(
              merge_write(32'({qos_q.ar_texture, qos_q[15:0]}), apb_req_i.pwdata, apb_req_i.pstrb));
        end
        RegWfloor: qos_q[47:16] <= merge_write(qos_q[47:16], apb_req_i.pwdata, apb_req_i.pstrb);
        RegFetchLead:
        fetch_lead_q <= 8'(merge_write(32'(fetch_lead_q), apb_req_i.pwdata, apb_req_i.pstrb));
        RegTexFetchLead:
        tex_fetch_lead_q <= 8'(merge_write(
            32'(tex_fetch_lead_q), apb_req_i.pwdata, apb_req_i.pstrb
        ));
        RegTexArAge:
        qos_q.tex_ar_age <= 8'(merge_write(
            32'(qos_q.tex_ar_age), apb_req_i.pwdata, apb_req_i.pstrb
        ));
        default: ;
      endcase
    end
  end

  assign qos_o = qos_q;
  assign fetch_lead_o = fetch_lead_q;
  assign tex_fetch_lead_o = tex_fetch_lead_q;

  // INTERRUPTS AND ERROR LOG
  logic [IrqW-1:0] irq_set;
  logic [31:0] err_log_q;
  logic [31:0] pool_log_q;
  logic pool_log_clear;
  logic display_rd_hdr;
  logic texture_rd_hdr;
  skf_key_t logged_key;
  logic logged_texture;

  assign pool_log_clear = irq_clear[IrqPoolEmpty] || irq_clear[IrqPoolErr];

  // Both header caches may report in one cycle. The display error is logged then, as the log
  // keeps a single error until software clears it.
  assign display_rd_hdr = hdr_err_valid_i && !hdr_err_i.merge;
  assign texture_rd_hdr = tex_hdr_err_valid_i && !tex_hdr_err_i.merge;
  assign logged_key = display_rd_hdr ? hdr_err_i.key : tex_hdr_err_i.key;
  assign logged_texture = display_rd_hdr ? hdr_err_i.texture : tex_hdr_err_i.texture;

  assign irq_set[IrqRdHdr] = display_rd_hdr || texture_rd_hdr;
  assign irq_set[IrqMergeHdr] = (hdr_err_valid_i && hdr_err_i.merge) ||
      (tex_hdr_err_valid_i && tex_hdr_err_i.merge);
  assign irq_set[IrqMstWr] = wr_err_i;
  assign irq_set[IrqMstRd] = rd_err_i;
  assign irq_set[IrqIllegal] = illegal_i;
  assign irq_set[IrqFrameDone] = apply;
  assign irq_set[IrqPoolEmpty] = pool_log_valid_i && (pool_log_i.cause == POOL_CAUSE_EMPTY);
  assign irq_set[IrqPoolErr] = pool_event_i.err ||
      (pool_log_valid_i && (pool_log_i.cause == POOL_CAUSE_OLD));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      err_log_q    <= '0;
      pool_log_q   <= '0;
      irq_o        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_o        <= |(irq_status_q & irq_enable_q);
      if (irq_clear[IrqRdHdr]) begin
        err_log_q <= '0;
      end else if (irq_set[IrqRdHdr] && !err_log_q[31]) begin
        err_log_q <= {1'b1, 2'd0, logged_texture, logged_key.surf, 4'd0, logged_key.sb};
      end
      if (pool_log_clear) begin
        pool_log_q <= '0;
      end else if (pool_log_valid_i && !pool_log_q[31]) begin
        pool_log_q <= {1'b1, 1'b0, pool_log_i.cause, pool_log_i.key.surf, 4'd0, pool_log_i.key.sb};
      end
    end
  end

  // COUNTERS
  logic [31:0] pool_leak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pool_leak_q <= '0;
    else pool_leak_q <= pool_leak_q + 32'(pool_event_i.leak);
  end

  logic [SavedW-1:0] saved_q[NUM_SURF];
  logic [31:0] elim_q[NUM_SURF];
  logic [31:0] tile_elim_q[NUM_SURF];
  logic [15:0] saved_snapshot_q[NUM_SURF];

  logic saved_lo_read;

  assign saved_lo_read = setup && !apb_req_i.pwrite && count_hit && (count_reg == 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int surf = 0; surf < NUM_SURF; surf++) begin
        saved_q[surf]          <= '0;
        elim_q[surf]           <= '0;
        tile_elim_q[surf]      <= '0;
        saved_snapshot_q[surf] <= '0;
      end
    end else begin
      // One adder per surface keeps the surface select off the 48-bit carry chain.
      for (int surf = 0; surf < NUM_SURF; surf++) begin
        if (count_valid_i && count_i.surf == SURF_W'(surf)) begin
          saved_q[surf] <= saved_q[surf] + SavedW'(count_i.bytes_saved);
          if (count_i.eliminated) elim_q[surf] <= elim_q[surf] + 1'b1;
          tile_elim_q[surf] <= tile_elim_q[surf] + 32'(count_i.tiles_kept);
        end
      end
      if (saved_lo_read) saved_snapshot_q[count_sel] <= saved_q[count_sel][47:32];
    end
  end

  // READ MUX
  always_comb begin
    read_data  = '0;
    address_ok = 1'b1;
    unique case (address)
      RegId: read_data = BlockId;
      RegCtrl: read_data = '0;
      RegInvalMask: read_data = 32'(inval_mask_q);
      RegStatus: read_data = {30'd0, hold_o, idle_i};
      RegIrqStatus: read_data = 32'(irq_status_q);
      RegIrqEnable: read_data = 32'(irq_enable_q);
      RegErrLog: read_data = err_log_q;
      RegQos: read_data = {12'd0, qos_q.ar_texture, qos_q[15:0]};
      RegWfloor: read_data = qos_q[47:16];
      RegFetchLead: read_data = {24'd0, fetch_lead_q};
      RegPoolBase: read_data = 32'(pool_base_q);
      RegPoolPages: read_data = 32'(pool_pages_q);
      RegPoolLeak: read_data = pool_leak_q;
      RegPoolLog: read_data = pool_log_q;
      RegTexFetchLead: read_data = {24'd0, tex_fetch_lead_q};
      RegTexArAge: read_data = {24'd0, qos_q.tex_ar_age};
      default: begin
        if (surf_hit) begin
          read_data = surf_read(shadow_q[surf_sel], surf_reg, active_epoch[surf_sel]);
        end else if (count_hit) begin
          unique case (count_reg)
            2'd0: read_data = saved_q[count_sel][31:0];
            2'd1: read_data = {16'd0, saved_snapshot_q[count_sel]};
            2'd2: read_data = elim_q[count_sel];
            default: read_data = tile_elim_q[count_sel];
          endcase
        end else if (ring_hit) begin
          read_data = ring_read(ring_shadow_q[ring_sel], ring_reg, pool_head_i[ring_sel],
                                pool_tail_i[ring_sel]);
        end else begin
          address_ok = 1'b0;
        end
      end
    endcase
  end

  // Read data and the error flag are registered in the setup phase, so the access phase drives
  // them from flops. The low counter word and its snapshot are taken in the same cycle.
  logic [31:0] read_data_q;
  logic slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
      slverr_q    <= 1'b0;
    end else if (setup) begin
      read_data_q <= (!apb_req_i.pwrite && address_ok) ? read_data : '0;
      slverr_q    <= !address_ok;
    end
  end

  assign apb_rsp_o.pready  = ready_q;
  assign apb_rsp_o.prdata  = read_data_q;
  assign apb_rsp_o.pslverr = slverr_q && access;

`ifndef SKF_NO_ASSERT
  // ASSERTIONS
  a_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |-> !$past(
      hold_o
  ) || $past(
      idle_i
  ));
  a_apply_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply |-> hold_o);
  a_apb_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.psel |-> !$isunknown(
      {apb_req_i.paddr, apb_req_i.pwrite}
  ));
  a_tiles_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_valid_i |-> (count_i.tiles_kept < 5'(NUM_TILES)) &&
                   (!count_i.eliminated || (count_i.tiles_kept == '0)));
  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_pool_load_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_load_valid_o |-> $past(pool_apply));
  a_pool_load_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pool_load_valid_o |->
                   ((pool_load_o.head | pool_load_o.tail) & ~pool_load_o.ring) == '0);
  a_pool_cfg_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      pool_cfg_o
  ) |-> pool_load_valid_o);
  a_pool_log_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pool_log_valid_i |-> pool_log_i.cause inside {POOL_CAUSE_EMPTY, POOL_CAUSE_OLD});
  a_hdr_err_display :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_err_valid_i |-> !hdr_err_i.texture);
  a_hdr_err_texture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tex_hdr_err_valid_i |-> tex_hdr_err_i.texture && !tex_hdr_err_i.merge);
  a_pool_event_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pool_event_i, pool_log_valid_i}
  ));

  logic [NUM_SURF-1:0] active_derived;
  logic [NUM_SURF-1:0] shadow_plain;
  logic [NUM_SURF-1:0] active_effective;

  always_comb begin
    for (int surf = 0; surf < NUM_SURF; surf++) begin
      active_derived[surf] = (active_q[surf] == derive(active_q[surf]));
      active_effective[surf] = !(active_q[surf].tile_elim && active_q[surf].compact) &&
          (active_q[surf].tile_elim == (active_tile_elim_q[surf] && !active_q[surf].compact));
      shadow_plain[surf] = (shadow_q[surf].split_page == '0) &&
          (shadow_q[surf].uv_base_page == '0) && (shadow_q[surf].uv_body_page == '0);
    end
  end

  a_active_derived :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_derived == '1);
  a_shadow_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_plain == '1);
  a_active_effective :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_effective == '1);
  a_ring_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && ring_hit |-> ring_sel < CLASS_W'(NUM_CLASSES));
`endif

endmodule

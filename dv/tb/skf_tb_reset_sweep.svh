  // TEST: RESET SWEEP
  // The checks of reset_ports over other reset lengths and fall times, and an access to every kind of register set
  // up in the first cycle after reset. Expected values are the reset values and field widths of the register map.
  // reset_status plays only the STATUS reads from the first cycle after reset, so that a fault there does not hide
  // the rest of the sweep.
  // The cases are collected in a table and played through one call of port_case_run, because Verilator copies a
  // task with timing controls into every place that calls it, and the top-level build would grow by a copy a case.
  localparam int unsigned SweepLateFall = 8;  // rst_ni falls two time units before the next rising edge
  localparam logic [31:0] SweepPattern = 32'hFFFF_FFFF;

  int unsigned sweep_lengths[$] = '{1, 2, 3, 9};  // rising edges with rst_ni low

  // case table
  string sweep_name[$];
  int unsigned sweep_edges[$];
  int unsigned sweep_delay[$];
  bit sweep_axi[$];
  bit sweep_early[$];
  int sweep_first[$];  // first access of the case
  int sweep_count[$];

  // APB accesses of every case, in order
  bit sweep_write_bit[$];
  logic [11:0] sweep_addr[$];
  logic [31:0] sweep_data[$];
  bit sweep_slverr[$];
  int sweep_open = 0;  // first access not yet in a case

  function automatic void sweep_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                                       input bit slverr);
    sweep_write_bit.push_back(write);
    sweep_addr.push_back(addr);
    sweep_data.push_back(data);
    sweep_slverr.push_back(slverr);
  endfunction

  function automatic void sweep_read(input logic [11:0] addr, input logic [31:0] value);
    sweep_access(1'b0, addr, value, 1'b0);
  endfunction

  // A case of the accesses added since the last one
  function automatic void sweep_case(input string name, input int unsigned edges, input int unsigned delay,
                                     input bit axi, input bit early);
    if (sweep_addr.size() - sweep_open > PortApbMax) fail({"reset sweep: too many APB accesses in ", name});
    sweep_name.push_back(name);
    sweep_edges.push_back(edges);
    sweep_delay.push_back(delay);
    sweep_axi.push_back(axi);
    sweep_early.push_back(early);
    sweep_first.push_back(sweep_open);
    sweep_count.push_back(sweep_addr.size() - sweep_open);
    sweep_open = sweep_addr.size();
  endfunction

  function automatic void sweep_release(input string name);
    sweep_case(name, PortResetEdges, 2, 1'b0, 1'b0);
  endfunction

  function automatic void sweep_reads(input string name, input logic [11:0] first, input logic [31:0] first_value,
                                      input logic [11:0] second, input logic [31:0] second_value,
                                      input logic [11:0] third, input logic [31:0] third_value,
                                      input logic [11:0] fourth, input logic [31:0] fourth_value);
    sweep_read(first, first_value);
    sweep_read(second, second_value);
    sweep_read(third, third_value);
    sweep_read(fourth, fourth_value);
    sweep_release(name);
  endfunction

  // A write of all ones at the release, then a read of the same register
  function automatic void sweep_write(input string name, input logic [11:0] addr, input logic [31:0] seen);
    sweep_access(1'b1, addr, SweepPattern, 1'b0);
    sweep_read(addr, seen);
    sweep_release(name);
  endfunction

  function automatic void sweep_table();
    logic [11:0] surf;
    logic [11:0] count;
    logic [11:0] ring;

    // STATUS from the first cycle after reset
    if (test_name == "reset_status") begin
      for (int i = 0; i < 4; i++) sweep_read(RegStatus, 32'h1);
      sweep_release("STATUS read four times from the first cycle after reset");
      for (int i = 0; i < 4; i++) sweep_read(RegStatus, 32'h1);
      sweep_case("STATUS read four times after one reset edge", 1, 2, 1'b0, 1'b0);
      return;
    end

    // reset lengths and fall times
    foreach (sweep_lengths[i]) begin
      sweep_read(RegId, IdValue);
      sweep_case($sformatf("requests held from inside reset, %0d reset edges", sweep_lengths[i]), sweep_lengths[i], 2,
                 1'b1, 1'b0);
      sweep_read(RegId, IdValue);
      sweep_read(RegIrqStatus, 32'h0);
      sweep_case($sformatf("requests held from before a late fall, %0d reset edges", sweep_lengths[i]),
                 sweep_lengths[i], SweepLateFall, 1'b1, 1'b1);
      sweep_read(RegCount + 12'h020, 32'h0);
      sweep_read(RegCount + 12'h024, 32'h0);
      sweep_read(RegStatus, 32'h1);
      sweep_read(RegId, IdValue);
      sweep_case($sformatf("SAVED_LO, SAVED_HI, STATUS and ID after a late fall, %0d reset edges", sweep_lengths[i]),
                 sweep_lengths[i], SweepLateFall, 1'b0, 1'b0);
    end

    // global registers
    sweep_reads("interrupt registers and CTRL", RegIrqStatus, 32'h0, RegIrqEnable, 32'h0, RegErrLog, 32'h0, RegCtrl,
                32'h0);
    sweep_reads("fetch and age registers", RegFetchLead, 32'h40, RegTexFetchLead, 32'h40, RegTexArAge, 32'h10,
                RegInvalMask, 32'h0);
    sweep_reads("pool registers", RegPoolBase, 32'h0, RegPoolPages, 32'h0, RegPoolLeak, 32'h0, RegPoolLog, 32'h0);
    sweep_reads("QOS, WFLOOR, ID and STATUS", RegQos, QosReset, RegWfloor, WfloorReset, RegId, IdValue, RegStatus,
                32'h1);

    // descriptors and counters of every surface
    for (int s = 0; s < NUM_SURF; s++) begin
      surf  = RegSurf + 12'(32 * s);
      count = RegCount + 12'(16 * s);
      sweep_reads($sformatf("SURF_CFG to SURF_HDR of %0d", s), surf, 32'h0, surf + 12'h004, 32'h0, surf + 12'h008,
                  32'h0, surf + 12'h00C, 32'h0);
      sweep_reads($sformatf("SURF_BODY to SURF_PLANE of %0d", s), surf + 12'h010, 32'h0, surf + 12'h014, 32'h0,
                  surf + 12'h018, 32'h0, surf + 12'h01C, 32'h0);
      sweep_reads($sformatf("counters of %0d", s), count, 32'h0, count + 12'h004, 32'h0, count + 12'h008, 32'h0,
                  count + 12'h00C, 32'h0);
    end

    // ring registers of every class, and the unmapped offset after them
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ring = ring_reg(c, 0);
      sweep_reads($sformatf("ring %0d base, size and head", c), ring, 32'h0, ring + 12'h004, 32'h0, ring + 12'h008,
                  32'h0, ring + 12'h00C, 32'h0);
      sweep_read(ring + 12'h010, 32'h0);
      sweep_access(1'b0, ring + 12'h014, 32'h0, 1'b1);
      sweep_read(ring + 12'h010, 32'h0);
      sweep_release($sformatf("ring %0d tail and the unmapped offset after it", c));
    end

    // writes at the release
    sweep_write("IRQ_ENABLE write", RegIrqEnable, 32'h0000_00FF);
    sweep_write("IRQ_STATUS write", RegIrqStatus, 32'h0);
    sweep_write("INVAL_MASK write", RegInvalMask, 32'h0000_FFFF);
    sweep_write("QOS write", RegQos, 32'h000F_FFFF);
    sweep_write("WFLOOR write", RegWfloor, SweepPattern);
    sweep_write("FETCH_LEAD write", RegFetchLead, 32'h0000_00FF);
    sweep_write("TEX_FETCH_LEAD write", RegTexFetchLead, 32'h0000_00FF);
    sweep_write("TEX_AR_AGE write", RegTexArAge, 32'h0000_00FF);
    sweep_write("POOL_BASE write", RegPoolBase, 32'h0FFF_FFFF);
    sweep_write("POOL_PAGES write", RegPoolPages, 32'h003F_FFFF);
    sweep_write("POOL_LEAK write", RegPoolLeak, 32'h0);
    sweep_write("SURF_CFG write", RegSurf + 12'h060, 32'h0000_007F);
    sweep_write("SURF_BASE write", RegSurf + 12'h064, 32'h0FFF_FFFF);
    sweep_write("SURF_SIZE write", RegSurf + 12'h1E8, 32'h0000_FFFF);
    sweep_write("SURF_EPOCH write", RegSurf + 12'h1F8, 32'h0);
    sweep_write("SURF_PLANE write", RegSurf + 12'h1FC, 32'h0000_FFFF);
    sweep_write("SAVED_LO write", RegCount + 12'h050, 32'h0);
    sweep_write("RING_BASE_LO write", ring_reg(2, 0), 32'hFFFF_FFE0);
    sweep_write("RING_BASE_HI write", ring_reg(2, 1), 32'h0000_00FF);
    sweep_write("RING_SIZE write", ring_reg(9, 2), 32'h0000_001F);
    sweep_write("RING_HEAD write", ring_reg(9, 3), 32'h0);
  endfunction

  task automatic test_reset_sweep();
    int index;
    sweep_table();
    port_drive = 1'b1;
    foreach (sweep_name[i]) begin
      for (int a = 0; a < sweep_count[i]; a++) begin
        index = sweep_first[i] + a;
        port_apb_add(sweep_write_bit[index], sweep_addr[index], sweep_data[index], sweep_slverr[index]);
      end
      port_reset_edges = sweep_edges[i];
      port_reset_delay = sweep_delay[i];
      port_requests_early = sweep_early[i];
      port_case_run(sweep_name[i], sweep_axi[i]);
    end
    port_reset_edges = PortResetEdges;
    port_reset_delay = 2;
    port_requests_early = 1'b0;

    port_drive = 1'b0;
    if (port_errors != 0) fail($sformatf("%0d mismatches at the ports around reset", port_errors));
    $display("%s: %0d cases, every ready low through reset and the first cycle after it", test_name, sweep_name.size());
  endtask

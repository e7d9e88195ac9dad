// Unit testbench of skf_regs: interrupt status, enable and the irq_o output.
`timescale 1ns / 1ps
module tb_regs;
  import skf_pkg::*;

  localparam skf_cfg_t Cfg = SKF_CFG_DEFAULT;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam int Watchdog = 5000;

  // IRQ_STATUS bits
  localparam logic [31:0] MstWr = 32'h04;
  localparam logic [31:0] MstRd = 32'h08;
  localparam logic [31:0] Illegal = 32'h10;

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
  logic wr_err;
  logic rd_err;
  logic illegal;

  skf_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .irq_o          (irq),
      .desc_o         (desc),
      .hold_o         (hold),
      .close_all_o    (close_all),
      .flush_o        (flush),
      .flush_mask_o   (flush_mask),
      .qos_o          (qos),
      .fetch_lead_o   (fetch_lead),
      .idle_i         (1'b1),
      .count_i        ('0),
      .count_valid_i  (1'b0),
      .hdr_err_i      ('0),
      .hdr_err_valid_i(1'b0),
      .wr_err_i       (wr_err),
      .rd_err_i       (rd_err),
      .illegal_i      (illegal)
  );

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // ERRORS AND WATCHDOG
  int failures;
  int cycle;

  task automatic fail(input string message);
    failures++;
    $display("ERROR %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "FAIL tb_regs watchdog at cycle %0d", cycle);
  end

  // APB MASTER
  task automatic apb_access(input logic write, input logic [11:0] address,
                            input logic [31:0] data, output logic [31:0] read_data);
    @(negedge clk);
    apb_req         = '0;
    apb_req.psel    = 1'b1;
    apb_req.pwrite  = write;
    apb_req.paddr   = address;
    apb_req.pwdata  = data;
    apb_req.pstrb   = 4'hf;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #0.5;
    while (!apb_rsp.pready) begin
      @(negedge clk);
      #0.5;
    end
    read_data = apb_rsp.prdata;
    if (apb_rsp.pslverr) fail($sformatf("PSLVERR at offset %h", address));
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] ignored;
    apb_access(1'b1, address, data, ignored);
  endtask

  task automatic expect_status(input logic [31:0] want, input string step);
    logic [31:0] value;
    apb_access(1'b0, RegIrqStatus, '0, value);
    if (value != want) fail($sformatf("%s: IRQ_STATUS %h, expected %h", step, value, want));
  endtask

  task automatic pulse(ref logic cause);
    @(negedge clk);
    cause = 1'b1;
    @(negedge clk);
    cause = 1'b0;
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    apb_req = '0;
    wr_err = 1'b0;
    rd_err = 1'b0;
    illegal = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // causes stay set until written with 1
    expect_status('0, "after reset");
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

    if (failures != 0) $fatal(1, "FAIL tb_regs %0d errors", failures);
    $display("PASS tb_regs (%0d cycles)", cycle);
    $finish;
  end

endmodule

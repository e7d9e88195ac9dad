// Included inside a testbench module that declares u_apb and fail().
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    bit slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of %h to %h", data, addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of %h", addr));
  endtask

  task automatic wait_frame_done();
    logic [31:0] status;
    status = '0;
    while ((status & IrqFrameDone) == 0) reg_read(RegIrqStatus, status);
    reg_write(RegIrqStatus, IrqFrameDone);
  endtask

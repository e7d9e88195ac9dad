dv/tb/skf_tb_pkg.sv
dv/tb/skf_tb_axi_master.sv
dv/tb/skf_tb_dram.sv
dv/tb/skf_tb_apb_master.sv
dv/tb/tb_hazard.sv

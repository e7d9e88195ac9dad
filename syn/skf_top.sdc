# CLOCKS
# The SoC registers behind the ports hang on the same clock tree as ours, so they see the clock as late as our
# registers at the ports do. Two virtual clocks carry that edge as source latency, which stays once the tree is
# built: 423 ps at WC for the -max delays, because setup is signed off there, and 246 ps at BC for the -min
# delays, because hold is. The release 1.1 layout (make pnr) measures the tree at 423 to 489 ps at WC and 246 to
# 296 ps at BC.
# The figures are the early end of each range, because the registers at the ports sit at the early end of the
# tree and the register files at its late end. The cost is 177 ps of extra hold on the inputs at WC.
# Before the tree clk_i is ideal, and the WC figure as its network latency gives setup the relation that the
# tree will give. Hold is repaired only on the built tree.
# Each -min delay names the other SoC clock, with -add_delay so that the port keeps its -max delay.
set soc_latency_late 423
set soc_latency_early 246
create_clock -name clk_i -period 3000 [get_ports clk_i]
set_clock_latency $soc_latency_late [get_clocks clk_i]
create_clock -name clk_soc_late -period 3000
set_clock_latency -source $soc_latency_late [get_clocks clk_soc_late]
create_clock -name clk_soc_early -period 3000
set_clock_latency -source $soc_latency_early [get_clocks clk_soc_early]

# PORT GROUPS
# A unit built alone has only some of these ports; its other ports get the unit budget below.
set slave_inputs [get_ports -quiet {slv_req_i* tex_req_i*}]
set slave_outputs [get_ports -quiet {slv_rsp_o* tex_rsp_o*}]
set master_inputs [get_ports -quiet mst_rsp_i*]
set master_outputs [get_ports -quiet mst_req_o*]
set apb_inputs [get_ports -quiet apb_req_i*]
set apb_outputs [get_ports -quiet apb_rsp_o*]
set irq_output [get_ports -quiet irq_o]
set reset_input [get_ports -quiet rst_ni]

set unit_inputs [delete_from_list [all_inputs] \
  [concat [get_ports clk_i] $slave_inputs $master_inputs $apb_inputs $reset_input]]
set unit_outputs [delete_from_list [all_outputs] \
  [concat $slave_outputs $master_outputs $apb_outputs $irq_output]]

# AXI SLAVES
# The GPU, display and texture requests come from the interconnect's register slice through its crossbar, which takes
# 30% of the period (900 ps). The earliest change is that slice's clock-to-q (50 ps).
set_input_delay -clock clk_soc_late -max 900 $slave_inputs
set_input_delay -clock clk_soc_early -add_delay -min 50 $slave_inputs
# The responses go back through the crossbar to a register slice, 900 ps with its setup. Its hold time of 20 ps
# is a -min delay of -20 ps, because no minimum delay of the crossbar is counted on.
set_output_delay -clock clk_soc_late -max 900 $slave_outputs
set_output_delay -clock clk_soc_early -add_delay -min -20 $slave_outputs

# AXI MASTER
# The memory responses come from the interconnect's register slice towards DRAM, 900 ps through its
# crossbar, earliest at its clock-to-q (50 ps).
set_input_delay -clock clk_soc_late -max 900 $master_inputs
set_input_delay -clock clk_soc_early -add_delay -min 50 $master_inputs
# The requests cross the interconnect to its input slice, 900 ps with setup, and hold 20 ps (-min -20).
set_output_delay -clock clk_soc_late -max 900 $master_outputs
set_output_delay -clock clk_soc_early -add_delay -min -20 $master_outputs

# APB
# The bridge decodes the peripheral select after its own registers, 900 ps, earliest at clock-to-q (50 ps).
set_input_delay -clock clk_soc_late -max 900 $apb_inputs
set_input_delay -clock clk_soc_early -add_delay -min 50 $apb_inputs
# PRDATA, PREADY and PSLVERR go through the bridge's read multiplexer, 900 ps with setup, and hold 20 ps
# (-min -20).
set_output_delay -clock clk_soc_late -max 900 $apb_outputs
set_output_delay -clock clk_soc_early -add_delay -min -20 $apb_outputs

# INTERRUPT
# The interrupt controller samples irq_o in this clock domain after its wire across the SoC (900 ps), with a
# hold time of 20 ps (-min -20).
set_output_delay -clock clk_soc_late -max 900 $irq_output
set_output_delay -clock clk_soc_early -add_delay -min -20 $irq_output

# RESET
# The deasserting edge comes from the SoC's reset synchronizer on this clock and its distribution (900 ps),
# earliest at the synchronizer's clock-to-q (50 ps).
set_input_delay -clock clk_soc_late -max 900 $reset_input
set_input_delay -clock clk_soc_early -add_delay -min 50 $reset_input

# UNIT PORTS
# A unit built alone meets its neighbours through their registers and some logic, and is given the same 30%
# budget on every other port.
set_input_delay -clock clk_soc_late -max 900 $unit_inputs
set_input_delay -clock clk_soc_early -add_delay -min 50 $unit_inputs
set_output_delay -clock clk_soc_late -max 900 $unit_outputs
set_output_delay -clock clk_soc_early -add_delay -min -20 $unit_outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 4 [all_outputs]

# RESET TIMING
# Recovery and removal on rst_ni are not timed before the clock tree, because the reset has no buffer tree yet
# and its fan-out of some 20,000 registers would swamp the reports. From clock tree synthesis on they are timed
# on the buffered tree: the layout reads this file again at that step with skf_time_reset set to 1, which
# takes the exception back. The layout writes its constraints out between steps, so the later steps keep it.
if {[info exists ::skf_time_reset] && $::skf_time_reset} {
  unset_path_exceptions -from $reset_input
} else {
  set_false_path -from $reset_input
}

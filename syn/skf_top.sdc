# CLOCK
create_clock -name clk_i -period 3000 [get_ports clk_i]

# PORT BUDGET
# The interconnect and the APB bridge are given 30% of the 3000 ps period (900 ps) on every input and output,
# so 70% is left inside the block. The minimum input delay is the far register's clock-to-q (50 ps) and the
# minimum output delay its hold time (20 ps).
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk_i -max 900 $data_inputs
set_input_delay -clock clk_i -min 50 $data_inputs
set_output_delay -clock clk_i -max 900 [all_outputs]
set_output_delay -clock clk_i -min 20 [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# The asynchronous reset is not timed before placement, because it has no buffer tree yet and its fan-out of
# some 20,000 registers would swamp the report. Drop this exception for timing after clock tree synthesis, where
# recovery and removal are checked on the buffered tree.
set_false_path -from [get_ports rst_ni]

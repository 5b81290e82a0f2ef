# CLOCK
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# PORT DELAYS
# Inputs are launched and outputs captured by flops of the same clock outside
# the block. The budget leaves 60 percent of the clock to logic inside.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set_input_delay -clock core_clock -max [expr {0.4 * $clock_period}] $inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $inputs
set_output_delay -clock core_clock -max [expr {0.4 * $clock_period}] $outputs
set_output_delay -clock core_clock -min 0 $outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

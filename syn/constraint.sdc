# 575 MHz core clock
current_design uv_swa_top

set clk_period 1739
set io_fraction 0.2

create_clock -name core_clk -period $clk_period [get_ports clk_i]

set_input_delay [expr {$clk_period * $io_fraction}] -clock core_clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock core_clk [all_outputs]

# The reset input only reaches the synchronizer's asynchronous pins; its
# synchronous release inside is timed as usual.
set_false_path -from [get_ports rst_ni]

# mq_decoder_mem at 533 MHz, times in ps
set clock_period 1876
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports clk]

# Ports
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max $input_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $output_max -clock core_clock $outputs
set_output_delay -min $output_min -clock core_clock $outputs

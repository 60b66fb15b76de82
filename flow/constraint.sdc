# elver-seq timing of every block: one 49.152 MHz core clock, delays on
# every other port.
current_design $::env(DESIGN_NAME)

set clk_period 20.345
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# The pins of elver_top leave flops and every input but adc_data_i enters a
# synchronizer or a flop; the companion tops' ports meet other blocks on the
# chip, and the system top's APB response is an AND-OR of flops. 20% of the
# period on each side is left for the pad, board or neighbouring block, the
# remaining 60% bounds the paths inside.
set io_delay [expr {$clk_period * 0.2}]
set_input_delay $io_delay -clock core_clock [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay $io_delay -clock core_clock [all_outputs]

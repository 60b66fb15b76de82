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
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_delay -clock core_clock $data_inputs
set_output_delay -max $io_delay -clock core_clock [all_outputs]

# Minimum delays, for hold. Every input may change as early as the clock
# edge itself: rst_ni comes from the integrator's reset synchronizer on
# clk_i (specification, section 14) and the APB and AHB inputs from flops of
# neighbouring blocks, whose clock-to-Q after their own clock arrival can be
# as short as this block's clock insertion delay or shorter; 0 ns takes both
# as zero, so hold repair sees every input path, the reset gate in front of
# each flop included. An output's load takes it on the next edge and is
# given no hold time of its own beyond that edge: 0 ns.
set_input_delay -min 0.0 -clock core_clock $data_inputs
set_output_delay -min 0.0 -clock core_clock [all_outputs]

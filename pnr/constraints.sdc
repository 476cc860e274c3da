# times in picoseconds, the unit of the cell libraries
set clock_period 1876
set clock_port clk
set reset_port rst

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

# The ports face neighbouring units of the engine on the same clock. The late delays leave each side three quarters
# of the period, as in the full-size synthesis. The early input delay is below the fastest clock to output of the
# kit's flip-flops (about 34 ps at the fast corner), and the early output delay holds data 10 ps past the edge,
# above their hold time (under 6 ps). Both count the neighbour's clock latency as zero, the pessimistic side for hold.
set_input_delay -max [expr {0.25 * $clock_period}] -clock core_clock $inputs
set_input_delay -min 20 -clock core_clock $inputs
set_output_delay -max [expr {0.25 * $clock_period}] -clock core_clock [all_outputs]
set_output_delay -min -10 -clock core_clock [all_outputs]

# The reset is untimed until placement has buffered its tree, because its unbuffered fanout of several thousand
# registers would set every slack before that. The layout drops this exception ahead of the clock tree.
set_false_path -from [get_ports $reset_port]

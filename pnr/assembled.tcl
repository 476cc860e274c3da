# Timing of the engine assembled from the routed units. Each unit brings its routed netlist and parasitics,
# and the top level brings the synthesized glue with no wires of its own, because the top is not laid out.
# The clock stays ideal, as a top-level tree balanced to every flip-flop would deliver it. The units' own
# trees are not propagated here because the glue's flip-flops have no tree at all, which would set every
# hold slack between the glue and a unit. Each unit's tree and skew are timed in its own layout.

set units $::env(ASSEMBLED_UNITS)
set layout $::env(ASSEMBLED_LAYOUT)
set report $::env(ASSEMBLED_REPORT)

define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

read_verilog $::env(ASSEMBLED_GLUE)
foreach {instance unit top} $units {
  read_verilog $layout/$unit/flow/results/asap7/$unit/base/6_final.v
}
link_design bln_rdt
read_sdc $::env(ASSEMBLED_SDC)

# Paths from and to the engine's own ports are timed in the layout of the unit that holds them, against the
# clock of its own tree, so this run times only the paths between units and through the top level's logic.
set engine_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_false_path -from $engine_inputs
set_false_path -to [all_outputs]

foreach {instance unit top} $units {
  foreach corner {WC BC} {
    read_spef -corner $corner -path $instance $layout/$unit/flow/results/asap7/$unit/base/6_final.spef
  }
}

set channel [open $report w]
puts $channel "units: [expr {[llength $units] / 3}]"
close $channel
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -format full >> $report
  }
}

# times in picoseconds, the unit of the cell libraries
set clock_period 1876
set clock_port clk
set reset_port rst

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

# Every wire between two units settles at an arrival time, given as a share of the period. The driving unit
# gets the rest of the period as its output delay and the receiving unit the arrival as its input delay, so
# the two sides of a wire add up to one period, and a path through a unit from input to output gets what
# lies between its two arrivals. Wires driven from a flop arrive at 0.3. The table lists the later ones,
# which leave a unit through logic, pass through a unit or through a merge of the top level, or feed long
# paths at the receiving side. Ports of the engine itself keep a quarter period on each side.
set default_arrival 0.3
set engine_share 0.25
set engine_ports {s_axis_rx_hdr_* m_axis_tx_* s_axil_* m_axi_* irq}

array set arrival {
  bln_rx_classifier:m_iop_data       0.35
  bln_rx_classifier:m_iop_ready      0.75
  bln_rx_classifier:m_pctl_data      0.5
  bln_rx_classifier:m_cpl_data       0.5
  bln_rx_classifier:m_cpl_ready      0.45
  bln_rx_classifier:m_rxd_data       0.5
  bln_rx_classifier:m_rxd_ready      0.45
  bln_rx_classifier:m_creq_ready     0.45
  bln_rx_classifier:s_rel_ready      0.65
  bln_inbound_state:s_iop_data       0.35
  bln_inbound_state:s_iop_ready      0.75
  bln_inbound_state:s_gop_ready      0.68
  bln_inbound_state:s_texp_ready     0.72
  bln_inbound_state:m_gev_data       0.6
  bln_inbound_state:m_rxd_data       0.5
  bln_inbound_state:m_rxd_ready      0.45
  bln_inbound_state:m_creq_data      0.5
  bln_inbound_state:m_creq_ready     0.45
  bln_inbound_state:m_cpl_ready      0.45
  bln_inbound_state:m_tarm_ready     0.45
  bln_inbound_state:m_rel_ready      0.65
  bln_grant_scheduler:s_gev_data     0.6
  bln_grant_scheduler:m_gop_ready    0.68
  bln_outbound_table:s_pctl_data     0.5
  bln_outbound_table:s_cmd_ready     0.6
  bln_outbound_table:s_texp_ready    0.72
  bln_outbound_table:m_cpl_ready     0.45
  bln_outbound_table:m_creq_ready    0.45
  bln_outbound_table:m_tarm_ready    0.45
  bln_timer_wheel:m_exp_ready        0.72
  bln_host_if:m_cmd_ready            0.6
  bln_host_if:s_cpl_ready            0.5
  bln_host_if:busy                   0.5
  bln_host_if:idle                   0.6
}

# the design's name comes from the layout flow, or from synthesis through the same variable
set design $::env(DESIGN_NAME)

# The ports are timed against a copy of the clock, which takes the unit's insertion delay once the clock
# tree is built (see the layout's clock tree hook).
create_clock -name io_clock -period $clock_period

proc port_arrival {design port} {
  global arrival default_arrival engine_share engine_ports
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {[info exists arrival($design:$name)]} {
    return $arrival($design:$name)
  }
  foreach pattern $engine_ports {
    if {[string match $pattern $name]} {
      return -1
    }
  }
  return $default_arrival
}

# The early input delay is below the fastest clock to output of the kit's flip-flops (about 34 ps at the
# fast corner), and the early output delay holds data 10 ps past the edge, above their hold time (under
# 6 ps). Both are taken from the ports' copy of the clock, like the late delays.
foreach port $inputs {
  set share [port_arrival $design $port]
  if {$share < 0} {
    set share $engine_share
  }
  set_input_delay -max [expr {$share * $clock_period}] -clock io_clock $port
  set_input_delay -min 20 -clock io_clock $port
}
foreach port [all_outputs] {
  set share [port_arrival $design $port]
  if {$share < 0} {
    set share [expr {1.0 - $engine_share}]
  }
  set_output_delay -max [expr {(1.0 - $share) * $clock_period}] -clock io_clock $port
  set_output_delay -min -10 -clock io_clock $port
}

# The reset is untimed until placement has buffered its tree, because its unbuffered fanout of several thousand
# registers would set every slack before that. The layout drops this exception ahead of the clock tree.
set_false_path -from [get_ports $reset_port]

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
# paths at the receiving side. The reset comes from a flop of the top level and arrives at 0.1. Ports of
# the engine itself keep a quarter period on each side.
set default_arrival 0.3
set engine_share 0.25
set engine_ports {s_axis_rx_hdr_* m_axis_tx_* s_axil_* m_axi_* irq}

array set arrival {
  rst                                0.1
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

# In layout the ports are timed from the clock as it reaches a flip-flop on the clock net itself, so that
# from the clock tree on a neighbour is taken to see the clock as late as this unit's ungated flops do, at
# each corner. The top's clock tree is assumed to balance the units that way. Synthesis times the ports from
# the clock port.
set reference_pin {}
if {[info exists ::env(RESULTS_DIR)]} {
  foreach pin [get_pins -of_objects [get_nets $clock_port]] {
    if {[string match {DFF*} [get_property [get_cells -of_objects $pin] ref_name]]} {
      set reference_pin $pin
      break
    }
  }
  if {$reference_pin eq {}} {
    error "no flip-flop on the clock net to time the ports from"
  }
}

proc port_delay {kind bound value port} {
  global reference_pin
  if {$reference_pin eq {}} {
    set_${kind}_delay -$bound $value -clock core_clock $port
  } else {
    set_${kind}_delay -$bound $value -clock core_clock -reference_pin $reference_pin $port
  }
}

proc port_arrival {design port} {
  global arrival default_arrival engine_share engine_ports
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {[info exists arrival($design:$name)]} {
    return $arrival($design:$name)
  }
  if {[info exists arrival($name)]} {
    return $arrival($name)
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
# 6 ps). Both are taken from the same clock as the late delays.
foreach port $inputs {
  set share [port_arrival $design $port]
  if {$share < 0} {
    set share $engine_share
  }
  port_delay input max [expr {$share * $clock_period}] $port
  port_delay input min 20 $port
}
foreach port [all_outputs] {
  set share [port_arrival $design $port]
  if {$share < 0} {
    set share [expr {1.0 - $engine_share}]
  }
  port_delay output max [expr {(1.0 - $share) * $clock_period}] $port
  port_delay output min -10 $port
}

# The reset is untimed until placement has buffered its tree, because its unbuffered fanout of several thousand
# registers would set every slack before that. The layout drops this exception ahead of the clock tree.
set_false_path -from [get_ports $reset_port]

# placement has buffered the reset tree, so reset paths are timed from the clock tree on
unset_path_exceptions -from [get_ports rst]

# The top's clock tree is taken to balance the units, so a neighbour's flops see the clock as late as this
# unit's own do. From the clock tree on, the ports' copy of the clock therefore carries this unit's typical
# insertion delay at the slow corner, as its layout gave it (ps).
array set io_latency {
  bln_rx_classifier   450
  bln_inbound_state   300
  bln_grant_scheduler 250
  bln_outbound_table  300
  bln_tx_scheduler    300
  bln_timer_wheel     250
  bln_host_if         200
}
set_clock_latency -source $io_latency($::env(DESIGN_NAME)) [get_clocks io_clock]

rtl/inbound/bln_inbound_gap_search.v
rtl/inbound/bln_inbound_admit.v
rtl/inbound/bln_inbound_output.v
rtl/inbound/bln_inbound_state.v
rtl/top/bln_drain_monitor.v

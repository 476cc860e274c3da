rtl/common/bln_ram_sp.v
rtl/common/bln_ram_posted.v
rtl/common/bln_fifo.v
rtl/common/bln_skid_buffer.v
rtl/common/bln_stream_merge.v
rtl/common/bln_clock_gate.v
rtl/heap/bln_srpt_heap_level.v
rtl/heap/bln_srpt_heap.v
rtl/timer/bln_timer_wheel.v
rtl/classifier/bln_peer_window.v
rtl/classifier/bln_lookup.v
rtl/classifier/bln_free_list.v
rtl/classifier/bln_rx_parse.v
rtl/classifier/bln_rx_forward.v
rtl/classifier/bln_rx_decide.v
rtl/classifier/bln_rx_output.v
rtl/classifier/bln_rx_classifier.v
rtl/inbound/bln_inbound_gap_search.v
rtl/inbound/bln_inbound_admit.v
rtl/inbound/bln_inbound_output.v
rtl/inbound/bln_inbound_state.v
rtl/grant/bln_grant_active.v
rtl/grant/bln_grant_scheduler.v
rtl/outbound/bln_bypass_buffer.v
rtl/outbound/bln_output_queue.v
rtl/outbound/bln_outbound_hot.v
rtl/outbound/bln_outbound_free_list.v
rtl/outbound/bln_outbound_resend.v
rtl/outbound/bln_outbound_transit.v
rtl/outbound/bln_receive_age.v
rtl/outbound/bln_outbound_live.v
rtl/outbound/bln_outbound_table.v
rtl/txsched/bln_unscheduled_prio.v
rtl/txsched/bln_tx_prep.v
rtl/txsched/bln_tx_format.v
rtl/txsched/bln_tx_scheduler.v
rtl/host/bln_host_counter.v
rtl/host/bln_host_regs.v
rtl/host/bln_host_cmd_fetch.v
rtl/host/bln_host_cpl_write.v
rtl/host/bln_host_if.v
rtl/top/bln_drain_monitor.v
rtl/top/bln_rdt.v

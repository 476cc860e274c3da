rtl/outbound/bln_bypass_buffer.v
rtl/outbound/bln_output_queue.v
rtl/outbound/bln_outbound_hot.v
rtl/outbound/bln_outbound_free_list.v
rtl/outbound/bln_outbound_resend.v
rtl/outbound/bln_outbound_transit.v
rtl/outbound/bln_receive_age.v
rtl/outbound/bln_outbound_live.v
rtl/outbound/bln_outbound_table.v

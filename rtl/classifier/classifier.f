rtl/classifier/bln_peer_window.v
rtl/classifier/bln_lookup.v
rtl/classifier/bln_free_list.v
rtl/classifier/bln_rx_parse.v
rtl/classifier/bln_rx_forward.v
rtl/classifier/bln_rx_decide.v
rtl/classifier/bln_rx_output.v
rtl/classifier/bln_rx_classifier.v

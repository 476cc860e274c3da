rtl/common/bln_ram_sp.v
rtl/common/bln_ram_posted.v
rtl/common/bln_fifo.v
rtl/common/bln_skid_buffer.v
rtl/common/bln_stream_merge.v
rtl/common/bln_clock_gate.v

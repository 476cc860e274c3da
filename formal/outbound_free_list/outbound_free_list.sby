# four slots, unbounded
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -DSYNTHESIS --top bln_outbound_free_list_formal rtl/common/bln_ram_sp.v rtl/common/bln_fifo.v rtl/outbound/bln_outbound_free_list.v formal/outbound_free_list/bln_outbound_free_list_formal.sv
prep -top bln_outbound_free_list_formal
memory_map
opt -fast

[files]
rtl/common/bln_ram_sp.v ../../rtl/common/bln_ram_sp.v
rtl/common/bln_fifo.v ../../rtl/common/bln_fifo.v
rtl/outbound/bln_outbound_free_list.v ../../rtl/outbound/bln_outbound_free_list.v
formal/outbound_free_list/bln_outbound_free_list_formal.sv ../../formal/outbound_free_list/bln_outbound_free_list_formal.sv

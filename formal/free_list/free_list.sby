# four slots, unbounded
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_SLOT_W=2 -DBLN_N_SLOTS=4 -I rtl/include --top bln_free_list_formal rtl/common/bln_ram_sp.v rtl/classifier/bln_free_list.v formal/free_list/bln_free_list_formal.sv
prep -top bln_free_list_formal
memory_map
opt -fast

[files]
rtl/include/bln_defs.vh ../../rtl/include/bln_defs.vh
rtl/common/bln_ram_sp.v ../../rtl/common/bln_ram_sp.v
rtl/classifier/bln_free_list.v ../../rtl/classifier/bln_free_list.v
formal/free_list/bln_free_list_formal.sv ../../formal/free_list/bln_free_list_formal.sv

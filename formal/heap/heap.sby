# 15 places. bmc checks the first 19 cycles at full widths with few distinct values and at most 8 entries live.
# prove runs 1-bit keys, 2-bit arrivals and 1-bit slots unbounded with at most 8 entries live, and full does the
# same with every place in use and inserts refused while the heap is full.
[tasks]
bmc
prove narrow
full narrow

[options]
bmc: mode bmc
bmc: depth 19
narrow: mode prove
narrow: depth 1

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -I rtl/include -G LEMMAS=0 --top bln_srpt_heap_formal rtl/common/bln_ram_sp.v rtl/heap/bln_srpt_heap_level.v rtl/heap/bln_srpt_heap.v formal/heap/bln_srpt_heap_formal.sv
prove: read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_KEY_W=1 -DBLN_ARRIVAL_W=2 -DBLN_HEAP_OP_INSERT=2'd1 -DBLN_HEAP_OP_EXTRACT=2'd2 -DBLN_HEAP_OP_REPLACE=2'd3 -I rtl/include -G SLOT_W=1 --top bln_srpt_heap_formal rtl/common/bln_ram_sp.v rtl/heap/bln_srpt_heap_level.v rtl/heap/bln_srpt_heap.v formal/heap/bln_srpt_heap_formal.sv
full: read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_KEY_W=1 -DBLN_ARRIVAL_W=2 -DBLN_HEAP_OP_INSERT=2'd1 -DBLN_HEAP_OP_EXTRACT=2'd2 -DBLN_HEAP_OP_REPLACE=2'd3 -I rtl/include -G SLOT_W=1 -G LIVE_LIMIT=16 --top bln_srpt_heap_formal rtl/common/bln_ram_sp.v rtl/heap/bln_srpt_heap_level.v rtl/heap/bln_srpt_heap.v formal/heap/bln_srpt_heap_formal.sv
prep -top bln_srpt_heap_formal
memory_map
opt -fast
narrow: setundef -anyseq

[files]
rtl/include/bln_defs.vh ../../rtl/include/bln_defs.vh
rtl/common/bln_ram_sp.v ../../rtl/common/bln_ram_sp.v
rtl/heap/bln_srpt_heap_level.v ../../rtl/heap/bln_srpt_heap_level.v
rtl/heap/bln_srpt_heap.v ../../rtl/heap/bln_srpt_heap.v
formal/heap/bln_srpt_heap_formal.sv ../../formal/heap/bln_srpt_heap_formal.sv

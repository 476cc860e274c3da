# 4-bit slots, 3-bit keys and arrivals, unbounded; prove has four places, full has the scheduler's eight
[tasks]
prove
full

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_SLOT_W=4 -DBLN_KEY_W=3 -DBLN_ARRIVAL_W=3 -DBLN_MSG_LEN_W=3 -I rtl/include -G ENTRIES=4 -G POS_W=2 --top bln_grant_active_formal rtl/grant/bln_grant_active.v formal/grant_active/bln_grant_active_formal.sv
full: read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_SLOT_W=4 -DBLN_KEY_W=3 -DBLN_ARRIVAL_W=3 -DBLN_MSG_LEN_W=3 -I rtl/include --top bln_grant_active_formal rtl/grant/bln_grant_active.v formal/grant_active/bln_grant_active_formal.sv
prep -top bln_grant_active_formal
memory_map
opt -fast

[files]
rtl/include/bln_defs.vh ../../rtl/include/bln_defs.vh
rtl/grant/bln_grant_active.v ../../rtl/grant/bln_grant_active.v
formal/grant_active/bln_grant_active_formal.sv ../../formal/grant_active/bln_grant_active_formal.sv

# two slots (four links), four buckets, 5-bit time, a tick every 16 cycles; unbounded by induction over 20 cycles
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc --induction yices
prove: smtbmc --basecase bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_SLOT_W=1 -DBLN_N_SLOTS=2 -DBLN_TIME_W=5 -I rtl/include --top bln_timer_wheel_formal rtl/common/bln_ram_sp.v rtl/common/bln_fifo.v formal/timer_wheel/bln_clock_gate_open.v rtl/timer/bln_timer_wheel.v formal/timer_wheel/bln_timer_wheel_formal.sv
prep -top bln_timer_wheel_formal
memory_map
opt -fast

[files]
rtl/include/bln_defs.vh ../../rtl/include/bln_defs.vh
rtl/common/bln_ram_sp.v ../../rtl/common/bln_ram_sp.v
rtl/common/bln_fifo.v ../../rtl/common/bln_fifo.v
formal/timer_wheel/bln_clock_gate_open.v ../../formal/timer_wheel/bln_clock_gate_open.v
rtl/timer/bln_timer_wheel.v ../../rtl/timer/bln_timer_wheel.v
formal/timer_wheel/bln_timer_wheel_formal.sv ../../formal/timer_wheel/bln_timer_wheel_formal.sv

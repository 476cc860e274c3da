# four slots (eight links), 256 buckets, 10-bit time, at most two timers armed at once; bounded to depth 18
[tasks]
bmc

[options]
mode bmc
depth 18

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DBLN_DEFS_VH -DBLN_SLOT_W=2 -DBLN_N_SLOTS=4 -DBLN_TIME_W=10 -I rtl/include -G WAIT_LIMIT=12 -G ARMED_LIMIT=2 --top bln_timer_wheel_formal rtl/common/bln_ram_sp.v rtl/common/bln_fifo.v rtl/timer/bln_timer_wheel.v formal/timer_wheel/bln_timer_wheel_formal.sv
prep -top bln_timer_wheel_formal
memory_map
opt -fast

[files]
rtl/include/bln_defs.vh ../../rtl/include/bln_defs.vh
rtl/common/bln_ram_sp.v ../../rtl/common/bln_ram_sp.v
rtl/common/bln_fifo.v ../../rtl/common/bln_fifo.v
rtl/timer/bln_timer_wheel.v ../../rtl/timer/bln_timer_wheel.v
formal/timer_wheel/bln_timer_wheel_formal.sv ../../formal/timer_wheel/bln_timer_wheel_formal.sv

# synthesis of one top at the slow corner: words are top, file list, sdc, output folder, include folder, libraries
lassign $argv top file_list sdc_file out_dir include_dir
set libraries [lrange $argv 5 end]

if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

read_liberty {*}$libraries
set sources {}
foreach line [split [read [open $file_list]] "\n"] {
  if {[string trim $line] ne ""} { lappend sources [string trim $line] }
}
read_verilog -top $top -I $include_dir -D BLN_ASAP7_MACROS -D BLN_ASAP7_CELLS {*}$sources
link_design $top
read_sdc $sdc_file

# register enables become library clock gates, so registers that hold see no edge
set_clock_gating -min_bits 4 -max_bits 64

synthesize -stages $out_dir/stages
report_estimate -path_count 8 > $out_dir/timing.rpt
report_cell_usage > $out_dir/cells.rpt
write_netlist $out_dir/$top.v

# The gated registers can be proved equal to the source only with these hints. They take in a copy of the
# stages, which eqcheck needs on most units (bln_inbound_state proved in 26 s with them and was still open
# after 17 minutes without), so the stages folder goes once they are written.
file delete -force $out_dir/hints
write_hints $out_dir/hints
file delete -force $out_dir/stages

# ARGUMENTS
lassign $argv top file_list sdc out_dir
file mkdir $out_dir

# LIBRARIES
# SYNTH_LIBS must list the standard cells first and the macros last, because
# the first file read sets the time unit.
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
# Arrays outside the RAM wrappers (the ingress crossing FIFO has 9,920 bits)
# stay flops, so the limit is raised above them. The wrappers map every
# larger array of their own to macros under CQF_MACROS.
set_memory_limit 12288
set_design_rules -same_polarity

set includes {}
set sources {}
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } else {
    lappend sources $line
  }
}

# Each unit stays a module, built in place with the timing of the whole
# design, so that its cells can be counted.
set_keep_hierarchy -in_place cqf_time cqf_rx cqf_win cqf_cpl cqf_upl cqf_buf cqf_rel cqf_ulc cqf_ulp_cap cqf_ulp_bld cqf_tx cqf_csr

read_rtl -top $top -define CQF_MACROS {*}$includes {*}$sources
read_sdc $sdc

# SYNTHESIS
set_thread_count $::env(SYNTH_THREADS)
set_layout_estimate -figures {pin_trees 8}
synthesize -effort medium

write_netlist -flat -paths $out_dir/$top.v

# REPORTS
# Timing reports are by ideal clocks, with buffer trees on nets of eight or
# more data pins. Hold is left to the layout.
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

foreach clock {clk_radio clk_mac} {
  report_checks -to [get_clocks $clock] -path_count 1 -digits 1 > $out_dir/slack_$clock.rpt
}
report_checks -path_count 20 -digits 1 > $out_dir/paths.rpt
report_checks -slack_max 0 -path_count 1000000 -format end -digits 1 > $out_dir/failing.rpt
# endpoints inside the 100 ps margin kept for placement
report_checks -slack_max 100 -path_count 1000000 -format end -digits 1 > $out_dir/margin.rpt

# An endpoint list with no endpoint holds only the tool's note, which is
# written as an empty file for syn/check_reports.py.
foreach name {failing margin} {
  set channel [open $out_dir/$name.rpt]
  set text [string trim [read $channel]]
  close $channel
  if {$text eq "No path is found" || $text eq "no path is found"} {
    close [open $out_dir/$name.rpt w]
  }
}

set units {u_time u_rx u_win u_cpl u_upl u_dl_buf u_rel u_ulc u_cap u_ul_buf u_bld u_tx u_csr}
set total [llength [get_cells -hierarchical *]]
set channel [open $out_dir/units.rpt w]
set counted 0
foreach unit $units {
  set count [llength [get_cells -quiet $unit/*]]
  incr counted $count
  puts $channel "$unit $count"
}
puts $channel "other [expr {$total - $counted}]"
puts $channel "total $total"
close $channel

set channel [open $out_dir/macros.rpt w]
foreach cell [get_cells -hierarchical -filter "ref_name =~ fake*" *] {
  puts $channel "[get_property $cell ref_name] [get_full_name $cell]"
}
close $channel

set work $::env(ONX_SYNTH)
set top $::env(ONX_TOP)
set results $work/results/asap7/$top/base
set reports $work/reports/sta/$top
file mkdir $reports

# slow-corner libraries, as the flow read them
set handle [open $work/lib_files.txt]
set libraries [lrange [string trim [read $handle]] 1 end]
close $handle
foreach library $libraries {
  read_liberty $library
}
read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(ONX_SYN)/onx_top.sdc

# resets are unbuffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# combinational cells between the start and end of a path
proc logic_levels {path_end} {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] == "output"} {
      lappend cells [get_full_name [get_cells -of_objects $pin]]
    }
  }
  return [expr {max([llength [lsort -unique $cells]] - 1, 0)}]
}

# the crossing and board-pin bounds are timed in the path delay group, not in a clock's
set groups [lmap clock [all_clocks] {get_name $clock}]
if {"path delay" in [sta::path_group_names]
    && [llength [find_timing_paths -path_group [list "path delay"] -path_delay max]] > 0} {
  lappend groups "path delay"
}

set summary [open $reports/summary.txt w]
foreach group $groups {
  set path_ends [find_timing_paths -path_group [list $group] -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    puts $summary "$group: no constrained path"
    continue
  }
  puts $summary [format "%s: worst setup slack %.1f ps" $group \
    [get_property [lindex $path_ends 0] slack]]
  foreach path_end $path_ends {
    puts $summary [format "  %8.1f ps  %2d levels  %s -> %s" [get_property $path_end slack] \
      [logic_levels $path_end] [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  report_checks -path_group [list $group] -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 > $reports/[string map {" " _} $group].txt
}
close $summary

report_checks -path_delay min -group_path_count 10 -digits 1 > $reports/hold.txt
report_tns -digits 1 > $reports/tns.txt
report_check_types -max_slew -max_capacitance -violators > $reports/drv.txt

set handle [open $reports/summary.txt]
puts [read $handle]
close $handle

# Synthesis at the slow corner: netlist, timing report and worst paths

lassign $argv top file_list sdc out_dir threads dont_use
set libraries [lrange $argv 6 end]

proc read_file_list {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  set files {}
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      set files [concat $files [read_file_list [lindex $words $i]]]
    } elseif {[string match {[-+]*} $word]} {
      error "$path: option $word is not handled by the synthesis script"
    } else {
      lappend files $word
    }
  }
  return $files
}

file mkdir $out_dir
set_thread_count $threads

foreach library $libraries {
  read_liberty $library
}
set_dont_use -quiet $dont_use

# Registers keep their polarity so that equivalence checking can pair them
set_design_rules -same_polarity

set_reset_inputs rst_n
read_rtl -top $top {*}[read_file_list $file_list]
link_design $top
read_sdc $sdc

# The balanced goal spends all slack that its layout estimate leaves on area,
# and the reports below, which time ideal clocks and unbuffered fan-out, then
# miss the clock by 200 to 260 ps on whichever paths it trimmed last. The
# speed goal builds for the shortest period instead, and every report times
# against the clock of the constraints (-as_given).
synthesize -goal speed

write_verilog $out_dir/$top.v
report_checks -as_given -path_count 20 > $out_dir/timing.rpt
report_checks -as_given -path_count 200 -format end > $out_dir/endpoints.rpt
report_checks -as_given -path_count 100000 -slack_max 0 -format end > $out_dir/failing.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt

set handle [open $out_dir/failing.rpt]
set failing [llength [regexp -all -inline -line {^Endpoint } [read $handle]]]
close $handle

report_design_area
report_worst_slack -max -as_given
puts "failing endpoints $failing"
report_checks -as_given -path_count 10 -format end
report_checks -as_given -path_count 1

# Reset release: the synchronizer's output to the reset pin of every flop (recovery)
puts "reset tree"
report_checks -as_given -from [get_cells u_reset_sync.second_stage*] -path_count 1
report_checks -as_given -from [get_cells u_reset_sync.second_stage*] -path_count 3 -format end

# Worst path into each register group of the arm and start latency cycles
foreach group {
  u_tcp_tx.u_arm.window_room_s0* u_tcp_tx.u_arm.length_after_s0* u_tcp_tx.u_arm.length_prev_s0*
  u_tcp_tx.u_arm.mss_s0* u_tcp_tx.u_arm.quota_bad_s0 u_tcp_tx.u_arm.pool_bad_s0
  u_tcp_tx.u_arm.pool_short_s0 u_tcp_tx.u_arm.undecided_valid
  u_tcp_tx.u_status.window_room_q* u_pcs_tx.pcstx_gbx_block* u_tcp_tx.u_timer.due_need*
} {
  puts "group $group"
  if {[catch {report_checks -as_given -to [get_pins $group/D] -path_count 1 -format end} message]} {
    puts "group $group: not reported, $message"
  }
}

# Synthesis of the engine with its layout units kept as modules, for the port budgets

lassign $argv top file_list sdc units_file out_dir threads dont_use
set libraries [lrange $argv 7 end]

proc read_words {path} {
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
  return $words
}

proc read_file_list {path} {
  set words [read_words $path]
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

# First word of each line of the unit list, settings after it left out
proc read_units {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  set units {}
  foreach line [split $text "\n"] {
    regsub {#.*} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words]} {
      lappend units [lindex $words 0]
    }
  }
  return $units
}

file mkdir $out_dir
set_thread_count $threads

foreach library $libraries {
  read_liberty $library
}
set_dont_use -quiet $dont_use
set_design_rules -same_polarity
set_reset_inputs rst_n

# Each unit keeps the ports of its text and is built where it stands, against the times of the
# whole engine, so the times at its ports are those of the flat build
set_keep_hierarchy -in_place {*}[read_units $units_file]

read_rtl -top $top {*}[read_file_list $file_list]
link_design $top
read_sdc $sdc
synthesize -goal speed

write_verilog $out_dir/$top.v
report_design_area
report_worst_slack -max -as_given

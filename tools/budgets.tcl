# Synthesis of a block with its layout units kept as modules, for the port budgets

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

# Module of each unit of the unit list: its module= word, or else its name
proc read_unit_modules {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  set units {}
  foreach line [split $text "\n"] {
    regsub {#.*} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words]} {
      set module [lindex $words 0]
      foreach word [lrange $words 1 end] {
        if {[string match module=* $word]} {
          set module [string range $word 7 end]
        }
      }
      if {$module ni $units} {
        lappend units $module
      }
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
# whole block, so the times at its ports are those of the flat build
set_keep_hierarchy -in_place {*}[read_unit_modules $units_file]

read_rtl -top $top {*}[read_file_list $file_list]
link_design $top
read_sdc $sdc
synthesize -goal speed

write_verilog $out_dir/$top.v
report_design_area
report_worst_slack -max -as_given

# Worst setup and hold slack of a routed unit at each corner, as the final report times it
#
# Environment: CORNER_DB and CORNER_SDC (the flow's final database and constraints), CORNER_SPEF
# (its extracted parasitics), WC_LIBS and BC_LIBS (Liberty files of the slow and fast corner) and
# CORNER_OUT, which gets one line per corner: name, setup slack, hold slack (ps).

define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIBS) {
    read_liberty -corner $corner $library
  }
}
read_db $::env(CORNER_DB)
read_sdc $::env(CORNER_SDC)
read_spef $::env(CORNER_SPEF)

set out [open $::env(CORNER_OUT) w]
foreach corner {WC BC} {
  puts $out [format "%s %.1f %.1f" $corner [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}
close $out

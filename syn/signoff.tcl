# Sign-off figures of a routed unit, one line each, read by the unit summary
#
# The flow's own reports give the worst slack over both corners together, so
# we time each corner on its own here, on the extracted parasitics.

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Timing per corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 1e9]
    set worst [get_property [lindex $paths 0] slack]
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    puts $signoff [format "timing %s %s worst %.1f total %.1f endpoints %d" \
      $corner $delay $worst $total [llength $paths]]
  }
}

# Routing
# A signal net with a driver and a load but no wire has not been routed.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "routing nets $nets unrouted $unrouted"

close $signoff

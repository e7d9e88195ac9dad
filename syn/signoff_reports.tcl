# TIMING BY CORNER
# Worst slack of each path group, and every failing endpoint with its startpoint, for setup and hold.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set name [file join $::env(REPORTS_DIR) 6_timing_${corner}_${delay}]
    report_checks -corner $corner -path_delay $delay -format slack_only > $name.rpt
    report_checks -corner $corner -path_delay $delay -format summary -slack_max 0 \
      -group_path_count 10000000 -endpoint_path_count 1 > ${name}_failing.rpt
  }
}

# CLOCK LATENCY
# Earliest and latest arrival of clk_i at its sinks by corner, which the SoC clocks of the constraints follow.
foreach corner $::env(CORNERS) {
  report_clock_latency -clock clk_i -corner $corner -digits 1 \
    > [file join $::env(REPORTS_DIR) 6_clock_latency_${corner}.rpt]
}

# ROUTED NETS
# A signal net with two or more pins must carry a routed wire.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
set channel [open [file join $::env(REPORTS_DIR) 6_routed_nets.rpt] w]
puts $channel "signal nets $nets"
puts $channel "routed nets $routed"
close $channel

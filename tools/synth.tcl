# ARGUMENTS
lassign $argv top sdc out_dir threads file_list
set rest [lrange $argv 5 end]
set split [lsearch -exact $rest --]
set liberty_files [lrange $rest 0 [expr {$split - 1}]]
set lef_files [lrange $rest [expr {$split + 1}] end]

# FILE LIST
# Paths count from the current folder, as with -f on the command line.
proc read_file_list {name} {
  set sources {}
  set channel [open $name r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend sources {*}[read_file_list [string trim [string range $line 2 end]]]
    } else {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

# LIBRARIES
# The first Liberty file sets the units, so the standard cells (ps) come before the macro (ns). The
# don't-use list is the platform's own.
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$liberty_files
read_lef {*}$lef_files

# HIERARCHY
# SYNTH_KEEP names the units that stay modules of their own, each built where it stands, so that the
# equivalence check can take the netlist unit by unit.
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place $::env(SYNTH_KEEP)
}

# SOURCES
# The register file's simulation model stays a black box, timed by its Liberty model.
read_rtl -top $top -define SKF_RAM_MACRO -define SKF_NO_ASSERT -ignore_assertions \
  -blackbox fakeregfile_64x64 {*}[read_file_list $file_list]
set_reset_inputs rst_ni
set_design_rules -same_polarity

# The 16-beat pass-through buffers (4,624 bits) are flops by design, over the default limit of 4,096.
set_memory_limit 8192
read_sdc $sdc

# BUILD
# SYNTH_STAGES names a folder for the inner stages that guide the equivalence check. They leave the netlist as
# it is.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# NETLIST AND REPORTS
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_count 20 -digits 1 > $out_dir/timing.rpt
report_checks -path_count 100000 -slack_max 0 -format end -digits 1 > $out_dir/failing.rpt

# FAILING ENDPOINTS BY UNIT
# The unit is the first instance in the endpoint's name, or the port itself.
set worst [dict create]
set count [dict create]
set channel [open $out_dir/failing.rpt r]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint ([^./\[]+)\S*, slack ([-0-9.]+)} $line -> unit slack]} {
    continue
  }
  dict incr count $unit
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
  }
}
close $channel

set rows {}
dict for {unit slack} $worst {
  lappend rows [list $unit [dict get $count $unit] $slack]
}
set channel [open $out_dir/units.rpt w]
puts $channel [format "%-24s %10s %12s" unit endpoints "worst slack"]
foreach row [lsort -real -index 2 $rows] {
  puts $channel [format "%-24s %10d %12.1f" {*}$row]
}
close $channel

# WORST PATHS BY UNIT
# The 50 worst endpoints with one path each, and their units. The unit is the first instance in the
# endpoint's name. A path block that does not parse, or fewer than 50 paths, ends the run with an error.
set path_limit 50
report_checks -path_count $path_limit -digits 1 > $out_dir/worst_paths_full.rpt

set paths {}
set endpoint ""
set channel [open $out_dir/worst_paths_full.rpt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Endpoint (\S+), slack ([-0-9.]+)} $line -> endpoint slack]} {
    continue
  }
  if {[regexp {^Startpoint ([^,[:space:]]+)} $line -> startpoint]} {
    if {$endpoint eq ""} {
      error "worst paths: startpoint $startpoint without an endpoint"
    }
    regexp {^([^./\[]+)} $endpoint -> unit
    lappend paths [list $unit $slack [regsub {/CLK$} $startpoint ""] [regsub {/[A-Z]+$} $endpoint ""]]
    set endpoint ""
  }
}
close $channel
if {[llength $paths] != $path_limit || $endpoint ne ""} {
  error "worst paths: [llength $paths] paths parsed of $path_limit"
}

set channel [open $out_dir/paths.rpt w]
puts $channel [format "%-4s %-16s %10s  %-52s %s" rank unit slack startpoint endpoint]
set rank 0
foreach path $paths {
  incr rank
  lassign $path unit slack startpoint endpoint
  puts $channel [format "%-4d %-16s %10.1f  %-52s %s" $rank $unit $slack $startpoint $endpoint]
}

set worst [dict create]
set count [dict create]
foreach path $paths {
  lassign $path unit slack
  dict incr count $unit
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
  }
}
set rows {}
dict for {unit slack} $worst {
  lappend rows [list $unit [dict get $count $unit] $slack]
}
puts $channel ""
puts $channel [format "%-24s %10s %12s" unit paths "worst slack"]
foreach row [lsort -real -index 2 $rows] {
  puts $channel [format "%-24s %10d %12.1f" {*}$row]
}
close $channel

report_estimate -path_count 4 > $out_dir/estimate.rpt
report_check_types > $out_dir/drv.rpt

package require json

set build $::env(BUILD_NAME)
set base $::env(RESULTS_DIR)
set logs $::env(LOGS_DIR)
set failures {}

proc need_file {path} {
  if {![file exists $path]} {
    puts "pnr: $::build: report $path is missing"
    exit 1
  }
  return $path
}

proc need_key {path key} {
  set file [open [need_file $path]]
  set metrics [json::json2dict [read $file]]
  close $file
  if {![dict exists $metrics $key]} {
    puts "pnr: $::build: $path has no $key"
    exit 1
  }
  return [dict get $metrics $key]
}

# both corners, macros included
define_corners WC BC
foreach {corner pattern} {WC *_RVT_SS_nldm* BC *_RVT_FF_nldm*} {
  set libs [glob -nocomplain $::env(LIB_DIR)/$pattern]
  if {[llength $libs] == 0} {
    puts "pnr: no $corner libraries in $::env(LIB_DIR)"
    exit 1
  }
  foreach lib [concat $libs $::env(MACRO_LIBS)] {
    read_liberty -corner $corner $lib
  }
}
read_db [need_file $base/6_final.odb]
read_sdc [need_file $base/6_final.sdc]
read_spef [need_file $base/6_final.spef]
set_propagated_clock [all_clocks]

# cells without fill, decap and tap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[string match {FILLER*} [$master getName]] || [string match {DECAP*} [$master getName]]
      || [string match {TAPCELL*} [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

set drc [need_key $logs/5_2_route.json detailedroute__route__drc_errors]
if {$drc != 0} {
  lappend failures "$drc router DRC violations"
}

# worst and total negative slack in ns, per corner and check
set slack_cells {}
foreach corner {WC BC} {
  foreach {check flag} {setup -max hold -min} {
    set worst [expr {[sta::worst_slack -corner $corner $flag] / 1000.0}]
    set total [expr {[sta::total_negative_slack -corner $corner $flag] / 1000.0}]
    lappend slack_cells [format "%+.3f (%.3f)" $worst $total]
    if {$worst < 0} {
      lappend failures "$corner $check slack $worst ns"
      report_checks -corner $corner -path_delay [string range $flag 1 end] \
        -format full_clock_expanded -fields {slew cap fanout} -digits 3
    }
  }
}

set top "`$::env(TOP)`"
if {$::env(PARAMS) ne ""} {
  append top " $::env(PARAMS)"
}
puts "| Build | Top and parameters | Cells | Area (um2) | Macros | WC setup (ns) | WC hold (ns) | BC setup (ns) | BC hold (ns) | Router DRC | Unrouted nets |"
puts "|---|---|---|---|---|---|---|---|---|---|---|"
puts [format "| `make pnr-%s` | %s | %d | %.1f | %d | %s | %d | %d |" $build $top \
  $cells $area $macros [join $slack_cells " | "] $drc $unrouted]

if {[llength $failures] > 0} {
  puts "pnr: $build failed: [join $failures {, }]"
  exit 1
}
puts "pnr: $build passed"

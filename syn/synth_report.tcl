foreach lib [glob $::env(LIB_DIR)/*_RVT_SS_nldm*.lib*] {
  read_liberty $lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC)

# rst_n is one unbuffered net until placement, so only data pins are timed here
set_false_path -from [get_ports rst_n]

# cells, area and macros per unit
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set units {}
foreach inst [$block getInsts] {
  set path [split [$inst getName] /]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : "(top)"}]
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  dict update units $unit record {
    dict incr record cells
    dict set record area [expr {[dict getdef $record area 0.0] + $area}]
    dict incr record macros [expr {[$master isBlock] ? 1 : 0}]
  }
}
puts [format "%-24s %10s %14s %7s" unit cells "area (um2)" macros]
set total_cells 0
set total_area 0.0
set total_macros 0
foreach unit [lsort [dict keys $units]] {
  set record [dict get $units $unit]
  puts [format "%-24s %10d %14.1f %7d" $unit [dict get $record cells] \
    [dict get $record area] [dict get $record macros]]
  incr total_cells [dict get $record cells]
  set total_area [expr {$total_area + [dict get $record area]}]
  incr total_macros [dict get $record macros]
}
puts [format "%-24s %10d %14.1f %7d" total $total_cells $total_area $total_macros]

# worst paths
report_checks -path_delay max -format full -fields {fanout} -digits 1 -group_path_count 3
report_worst_slack -max -digits 1
report_tns -digits 1

# failing endpoints per unit
set failing {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
  set endpoint [get_full_name [get_property $path_end endpoint]]
  set unit [lindex [split $endpoint /] 0]
  set slack [get_property $path_end slack]
  dict update failing $unit record {
    dict incr record count
    if {![dict exists $record slack] || $slack < [dict get $record slack]} {
      dict set record slack $slack
      dict set record endpoint $endpoint
      dict set record start [get_full_name [get_property $path_end startpoint]]
    }
  }
}
foreach unit [lsort [dict keys $failing]] {
  set record [dict get $failing $unit]
  puts [format "failing %-16s %6d endpoints, worst %.1f ps from %s to %s" $unit \
    [dict get $record count] [dict get $record slack] [dict get $record start] \
    [dict get $record endpoint]]
}
if {[dict size $failing] > 0} {
  puts "synth: negative slack on data pins"
  exit 1
}
puts "synth: timing met on data pins"

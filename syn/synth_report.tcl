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

# black boxes, with the figures of their own builds
set box_names {}
if {[info exists ::env(BOX_STATS)]} {
  foreach file $::env(BOX_STATS) {
    set stats [open $file]
    lassign [gets $stats] name box_cells($name) box_area($name) box_macros($name)
    close $stats
    lappend box_names $name
    set box_count($name) 0
  }
}

# cells, area and macros per unit
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set path [split [$inst getName] /]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : "(top)"}]
  set master [$inst getMaster]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set area($unit) 0.0
    set macros($unit) 0
  }
  if {[$master getName] in $box_names} {
    incr box_count([$master getName])
    continue
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros($unit)
  }
}
puts [format "%-24s %10s %14s %7s" unit cells "area (um2)" macros]
set total_cells 0
set total_area 0.0
set total_macros 0
foreach unit [lsort [array names cells]] {
  puts [format "%-24s %10d %14.1f %7d" $unit $cells($unit) $area($unit) $macros($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
  incr total_macros $macros($unit)
}
puts [format "%-24s %10d %14.1f %7d" total $total_cells $total_area $total_macros]

# full size, with every box counted at the figures of its own build
if {[llength $box_names] > 0} {
  foreach name $box_names {
    set count $box_count($name)
    puts [format "%-24s %10d %14.1f %7d  (%d boxes)" $name [expr {$count * $box_cells($name)}] \
      [expr {$count * $box_area($name)}] [expr {$count * $box_macros($name)}] $count]
    if {$count == 0} {
      puts "synth: no instance of the box $name"
      exit 1
    }
    incr total_cells [expr {$count * $box_cells($name)}]
    set total_area [expr {$total_area + $count * $box_area($name)}]
    incr total_macros [expr {$count * $box_macros($name)}]
  }
  puts [format "%-24s %10d %14.1f %7d" "full size" $total_cells $total_area $total_macros]
}

# worst paths
report_checks -path_delay max -format full -fields {fanout} -digits 1
report_checks -path_delay max -format summary -digits 1 -group_path_count 10
report_worst_slack -max -digits 1
report_tns -digits 1

# worst paths into and out of the boxes, through their timing models
foreach name $box_names {
  set boxes [get_cells -hierarchical -filter "ref_name == $name"]
  puts "box $name: worst path to its inputs"
  report_checks -path_delay max -to [get_pins -of_objects $boxes -filter "direction == input"] \
    -format full -fields {fanout} -digits 1
  puts "box $name: worst path from its outputs"
  report_checks -path_delay max -through [get_pins -of_objects $boxes -filter "direction == output"] \
    -format full -fields {fanout} -digits 1
}

# worst path of each register loop a build names, one pattern per loop
if {[info exists ::env(LOOP_CELLS)]} {
  foreach pattern $::env(LOOP_CELLS) {
    set loop [get_cells -hierarchical $pattern]
    puts "loop: [llength $loop] registers matching $pattern"
    if {[llength $loop] == 0} {
      puts "synth: no register matches loop pattern $pattern"
      exit 1
    }
    report_checks -path_delay max -from $loop -to $loop -format full -fields {fanout} -digits 1
  }
}

# worst path into the registers of one stage, for a build that names them
if {[info exists ::env(STAGE_CELLS)] && $::env(STAGE_CELLS) ne ""} {
  set stage [get_cells -hierarchical $::env(STAGE_CELLS)]
  puts "stage: [llength $stage] registers matching $::env(STAGE_CELLS)"
  report_checks -path_delay max -to $stage -format full -fields {fanout} -digits 1
}

# failing endpoints per unit
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
  set endpoint [get_full_name [get_property $path_end endpoint]]
  set unit [lindex [split $endpoint /] 0]
  set slack [get_property $path_end slack]
  if {![info exists failing($unit)]} {
    set failing($unit) 0
    set worst($unit) $slack
    set worst_path($unit) ""
  }
  incr failing($unit)
  if {$slack <= $worst($unit)} {
    set worst($unit) $slack
    set worst_path($unit) "[get_full_name [get_property $path_end startpoint]] to $endpoint"
  }
}
foreach unit [lsort [array names failing]] {
  puts [format "failing %-16s %7d endpoints, worst %.1f ps, %s" $unit $failing($unit) \
    $worst($unit) $worst_path($unit)]
}
if {[array size failing] > 0} {
  puts "synth: negative slack on data pins"
  exit 1
}
puts "synth: timing met on data pins"

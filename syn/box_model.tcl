foreach lib [glob $::env(LIB_DIR)/*_RVT_SS_nldm*.lib*] {
  read_liberty $lib
}
foreach lib $::env(MACRO_LIBS) {
  read_liberty $lib
}
read_db $::env(ODB)
create_clock -name clk -period 3000 [get_ports clk]

# rst_n is one unbuffered net until placement, so the model has data arcs only
set_false_path -from [get_ports rst_n]

set block [ord::get_db_block]
set name [$block getName]
set dir $::env(BOX_DIR)
file mkdir $dir

# timing view
set_clock_latency -source 0 [all_clocks]
write_timing_model -library_name $name -cell_name $name $dir/box.lib

# size and cell count
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set stats [open $dir/box.stats w]
puts $stats "$name $cells $area $macros"
close $stats

# abstract with every pin on the left edge, M4, sized by cell area at 70 percent
set pins {}
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} continue
  lappend pins [list [$bterm getName] [$bterm getIoType]]
}
set pitch 0.144
set height [expr {max(sqrt($area / 0.7), ([llength $pins] + 1) * $pitch)}]
set height [expr {ceil($height / 0.27) * 0.27}]
set width [expr {ceil($area / 0.7 / $height / 0.054) * 0.054}]

set lef [open $dir/$name.lef w]
puts $lef "VERSION 5.7 ;\nBUSBITCHARS \"\[\]\" ;\nMACRO $name"
puts $lef "  FOREIGN $name 0 0 ;\n  SYMMETRY X Y ;"
puts $lef [format "  SIZE %.3f BY %.3f ;\n  CLASS BLOCK ;" $width $height]
set y $pitch
foreach pin $pins {
  lassign $pin pin_name io
  puts $lef "  PIN $pin_name\n    DIRECTION $io ;\n    USE SIGNAL ;\n    PORT\n      LAYER M4 ;"
  puts $lef [format "      RECT 0.000 %.3f 0.024 %.3f ;" $y [expr {$y + 0.024}]]
  puts $lef "    END\n  END $pin_name"
  set y [expr {$y + $pitch}]
}
puts $lef "  OBS\n    LAYER M1 ;"
puts $lef [format "    RECT 0 0 %.3f %.3f ;" $width $height]
puts $lef "  END\nEND $name\n\nEND LIBRARY"
close $lef

puts "box: $name, $cells cells, [format %.1f $area] um2, [llength $pins] pins"

# Layout figures of one block

source $::env(SCRIPTS_DIR)/load.tcl

# Count the cells of the synthesized netlist
if { $::env(JV_PNR_STEP) eq "size" } {
  read_db $::env(RESULTS_DIR)/1_synth.odb
  puts "jv_synth_cells [llength [[ord::get_db_block] getInsts]]"
  exit
}

# Load the routed design with the flow's extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $spef
report_parasitic_annotation

# Count logic cells and macros, leaving out fill, tap and decap cells
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set die [$block getDieArea]
puts "jv_cells $cells"
puts "jv_macros $macros"
puts "jv_area_um2 [format %.1f $area]"
puts "jv_die_um [format %.2fx%.2f [expr { double([$die dx]) / $dbu }] [expr { double([$die dy]) / $dbu }]]"

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts "jv_unrouted_nets $unrouted"
puts "jv_design_routed [design_is_routed -verbose]"

# Take the worst setup and hold slack of each corner
foreach corner {WC BC} {
  foreach {check min_max} {setup -max hold -min} {
    set paths [find_timing_paths -corner $corner -path_delay [string range $min_max 1 end] \
      -sort_by_slack -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts "jv_[string tolower $corner]_${check}_slack none"
      continue
    }
    set slack [worst_slack -corner $corner $min_max]
    puts "jv_[string tolower $corner]_${check}_slack [format %.1f $slack]"
    report_checks -corner $corner -path_delay [string range $min_max 1 end] -fields {slew cap fanout} \
      -digits 1
  }
}

# Reject unconstrained endpoints and missing clocks
set clean [check_setup -verbose -unconstrained_endpoints -no_clock -loops]
puts "jv_constraints_clean $clean"

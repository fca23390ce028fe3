# Timing figures of one synthesized unit

# Count leaf cells and macros through the whole hierarchy
set all_cells [get_cells -hierarchical -quiet -filter "is_hierarchical == 0" *]
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
puts "jv_cells [llength $all_cells]"
puts "jv_macros [llength $macros]"

# Count flops, leaving out the macros
set flops 0
foreach register [all_registers -edge_triggered -cells] {
  if { ![string match "fake*" [get_property $register ref_name]] } {
    incr flops
  }
}
puts "jv_flops $flops"

# Separate the data inputs from the reset, which has no buffer tree yet
set reset_ports [get_ports -quiet rst_n]
set data_ports {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] ne "rst_n" } {
    lappend data_ports $port
  }
}
set data_starts [concat [all_registers] $data_ports]

# Count the cells a path goes through after its start point
proc logic_levels { path_end } {
  set levels 0
  if { [string first "/" [get_full_name [get_property $path_end startpoint]]] >= 0 } {
    set levels -1
  }
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if { [string first "/" $name] >= 0 && [get_property $pin direction] eq "output" } {
      incr levels
    }
  }
  return [expr { max(0, $levels) }]
}

# Print the worst path of one check
proc report_worst { label args } {
  set paths [find_timing_paths {*}$args -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    puts "jv_${label}_slack none"
    return
  }
  set worst [lindex $paths 0]
  foreach path $paths {
    if { [get_property $path slack] < [get_property $worst slack] } {
      set worst $path
    }
  }
  puts "jv_${label}_slack [format %.1f [get_property $worst slack]]"
  puts "jv_${label}_start [get_full_name [get_property $worst startpoint]]"
  puts "jv_${label}_end [get_full_name [get_property $worst endpoint]]"
  puts "jv_${label}_levels [logic_levels $worst]"
}

# Setup at the slow corner, hold at the fast corner, data pins only
report_worst setup -path_delay max -corner WC -from $data_starts
report_worst hold -path_delay min -corner BC -from $data_starts
if { [llength $reset_ports] > 0 } {
  report_worst reset_setup -path_delay max -corner WC -from $reset_ports
}

# Show the worst paths in full
report_checks -path_delay max -corner WC -from $data_starts -fields {fanout cap slew} -digits 1
report_checks -path_delay min -corner BC -from $data_starts -digits 1
report_tns -digits 1
report_wns -digits 1

# List unconstrained endpoints and loops
check_setup -verbose -unconstrained_endpoints -loops -generated_clocks

lassign $argv out_dir top file_list sdc sdc_dir threads dont_use
set liberty_files [lrange $argv 7 end]

# FILE LIST
# Paths, -f for nested lists and -G for top parameters, as the simulator and linters read them.
proc read_file_list {path files_var params_var} {
  upvar $files_var files
  upvar $params_var params
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] files params
    } elseif {[string match -G* $word]} {
      lappend params [string range $word 2 end]
    } elseif {[string match -* $word]} {
      error "unknown option $word in $path"
    } else {
      lappend files $word
    }
  }
}

# READ
set_thread_count $threads
foreach liberty $liberty_files {
  read_liberty -dont_use $dont_use $liberty
}
set files {}
set params {}
read_file_list $file_list files params
set read_options [list -top $top]
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$files
read_sdc -read_dir $sdc_dir $sdc

# SYNTHESIS
# The run is judged by two timings: the estimate, which counts the buffers
# that layout will put on wide nets, and the netlist timing, which is taken
# before any buffering. Synthesis trades every picosecond that its estimate
# leaves for area, so it aims at 85 % of the clock period to keep room in the
# netlist timing. The constraints and the checks keep the full period.
set_layout_estimate -figures {aim 0.85}
synthesize
write_netlist $out_dir/$top.v

# RESULTS
puts "#### RESULTS"
report_results
report_wns -max
report_tns -max
set macros [get_cells -quiet -filter "is_macro == true" *]
set macro_kinds [dict create]
foreach macro $macros {
  dict incr macro_kinds [get_property $macro ref_name]
}
puts "macros [llength $macros]"
dict for {kind count} $macro_kinds {
  puts "macro $kind $count"
}
report_check_types -max_slew -max_capacitance -max_fanout -violators

puts "#### CELLS"
report_cell_usage

# WORST PATH BY UNIT
# A path belongs to the unit of its endpoint, named by the top-level instance
# without its generate index (g_l1[3].u_l1_tlb counts as l1_tlb).
proc unit_of {name} {
  if {![regexp {^(.*)/[^/]+$} $name -> cell]} {
    return ports
  }
  set parts [split [regsub -all {\[[0-9]+\]} $cell {}] ./]
  if {[llength $parts] < 2} {
    return top
  }
  if {[string match g_* [lindex $parts 0]]} {
    set parts [lrange $parts 1 end]
  }
  return [regsub {^u_} [lindex $parts 0] {}]
}

set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict set endpoints [get_full_name $pin] $pin
}
foreach macro $macros {
  foreach pin [get_pins -quiet -of_objects $macro -filter "direction == input && is_register_clock == false"] {
    dict set endpoints [get_full_name $pin] $pin
  }
}
foreach pin [all_outputs] {
  dict set endpoints [get_full_name $pin] $pin
}

set worst [dict create]
set untimed {}
dict for {name pin} $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    lappend untimed $name
    continue
  }
  set unit [unit_of $name]
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $pin]
  }
}
set units [lsort -real -index 1 [lmap {unit entry} $worst {list $unit [lindex $entry 0]}]]

puts "#### UNITS"
puts "endpoints [dict size $endpoints] untimed [llength $untimed]"
foreach name [lsort $untimed] {
  puts "untimed $name"
}
foreach unit_slack $units {
  set unit [lindex $unit_slack 0]
  puts "#### UNIT $unit"
  report_checks -to [lindex [dict get $worst $unit] 1] -digits 1
}

# WORST PATH INSIDE EACH UNIT
set clock_pins [dict create]
foreach pin [all_registers -clock_pins] {
  dict lappend clock_pins [unit_of [get_full_name $pin]] $pin
}
set data_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend data_pins [unit_of [get_full_name $pin]] $pin
}
foreach unit_slack $units {
  set unit [lindex $unit_slack 0]
  if {[dict exists $clock_pins $unit] && [dict exists $data_pins $unit]} {
    puts "#### INSIDE $unit"
    report_checks -from [dict get $clock_pins $unit] -to [dict get $data_pins $unit] -digits 1
  }
}

puts "#### WORST"
report_checks -path_count 40 -format end -digits 1
puts "#### ESTIMATE"
report_estimate -path_count 4
puts "#### END"

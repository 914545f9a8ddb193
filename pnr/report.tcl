source $::env(SCRIPTS_DIR)/load.tcl

set problems {}

proc miss {text} {
  lappend ::problems $text
}

proc read_lines {path} {
  if {![file exists $path]} {
    miss "report $path is missing"
    return {}
  }
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  return $lines
}

# FLOW METRICS
# The metrics files hold one "name": value pair a line.
proc read_metrics {path} {
  set metrics [dict create]
  foreach line [read_lines $path] {
    if {[regexp {^\s*[{}]?\s*$} $line]} {
      continue
    }
    if {![regexp {^\s*"([^"]+)":\s*"?([^",]*)"?,?\s*$} $line -> name value]} {
      miss "$path: line does not parse: $line"
      continue
    }
    dict set metrics $name $value
  }
  return $metrics
}

proc figure {metrics name path} {
  if {![dict exists $metrics $name]} {
    miss "$path lacks $name"
    return 0
  }
  set value [dict get $metrics $name]
  if {![string is double -strict $value]} {
    miss "$path: $name is not a number: $value"
    return 0
  }
  return $value
}

set final_metrics $::env(LOG_DIR)/6_report.json
set route_metrics $::env(LOG_DIR)/5_2_route.json
set final [read_metrics $final_metrics]
set route [read_metrics $route_metrics]
set cells [figure $final finish__design__instance__count__stdcell $final_metrics]
set cell_area [figure $final finish__design__instance__area__stdcell $final_metrics]
set macros [figure $final finish__design__instance__count__macros $final_metrics]
set macro_area [figure $final finish__design__instance__area__macros $final_metrics]
set utilization [figure $final finish__design__instance__utilization $final_metrics]
set router_drc [figure $route detailedroute__route__drc_errors $route_metrics]

# Every other count of violations left at the end of the route must be 0 too.
dict for {name value} $route {
  if {[string match detailedroute__route__drc_errors?* $name] && ![string match *iter:* $name]
      && $value != 0} {
    miss "$route_metrics: $name is $value"
  }
}

# SECTIONS OF THE FINAL REPORT
proc section_value {lines title pattern} {
  set index [lsearch -exact $lines "finish $title"]
  if {$index < 0} {
    miss "6_finish.rpt lacks the section $title"
    return 0
  }
  set line [lindex $lines [expr {$index + 2}]]
  if {![regexp $pattern $line -> value]} {
    miss "6_finish.rpt, section $title: line does not parse: $line"
    return 0
  }
  return $value
}

set finish [read_lines $::env(REPORTS_DIR)/6_finish.rpt]
set worst_setup [section_value $finish report_worst_slack {^worst slack max (-?[0-9.]+)$}]
set setup_ends [section_value $finish setup_violation_count {^setup violation count ([0-9]+)$}]
set hold_ends [section_value $finish hold_violation_count {^hold violation count ([0-9]+)$}]

# ROUTER DRC REPORT
# Each violation starts with its type; its details are indented below.
set drc_lines 0
set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
foreach line [read_lines $drc_path] {
  if {[string match "violation type:*" $line]} {
    incr drc_lines
  } elseif {$line ne "" && ![regexp {^\s} $line]} {
    miss "$drc_path: line does not parse: $line"
  }
}

# ROUTED DESIGN
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# A net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# PORT DELAYS
# Every port but the clock needs a minimum and a maximum delay in the final
# constraints, because an input without one is not timed at all. A delay
# given without -min or -max sets both.
set port_delays [dict create]
set final_sdc $::env(RESULTS_DIR)/6_final.sdc
foreach line [read_lines $final_sdc] {
  if {![regexp {^set_(input|output)_delay } $line -> direction]} {
    continue
  }
  if {![regexp {\[get_ports \{([^\}]+)\}\]$} $line -> names]} {
    miss "$final_sdc: line does not parse: $line"
    continue
  }
  set bounds [regexp -all -inline -- {-m(?:in|ax)\M} $line]
  if {$bounds eq {}} {
    set bounds {-min -max}
  }
  foreach name $names {
    foreach bound $bounds {
      dict set port_delays $direction $name $bound 1
    }
  }
}
set open_ports {}
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach bound {-min -max} {
      if {![dict exists $port_delays $direction $name $bound]} {
        lappend open_ports "$name $bound"
      }
    }
  }
}
if {[llength $open_ports] > 0} {
  miss "[llength $open_ports] port delays are missing, such as [lrange $open_ports 0 4]"
}

# TIMING BY CORNER
set corner_slacks {}
set failing {}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$delay]
    lappend corner_slacks [format %.1f $slack]
    # With no constrained path the worst slack is infinite.
    if {$slack > 1e29} {
      miss "no path is timed for $check at $corner"
    } elseif {$slack < 0} {
      miss "$check slack at $corner is [format %.1f $slack] ps"
      foreach path [find_timing_paths -corner $corner -path_delay $delay -slack_max 0 \
                      -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
        lappend failing [format "failing %s %s %.1f ps  %s -> %s" $corner $check \
          [get_property $path slack] [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
      }
    }
  }
}

if {$unrouted != 0} {
  miss "$unrouted nets are unrouted"
}
if {$router_drc != 0 || $drc_lines != 0} {
  miss "the router left $router_drc DRC violations ($drc_lines in its report)"
}
if {$setup_ends != 0 || $hold_ends != 0} {
  miss "$setup_ends setup and $hold_ends hold endpoints fail"
}

# TABLE
set area [expr {$cell_area + $macro_area}]
puts ""
set header [format "%-15s %9s %10s %6s %6s" run cells "area um2" util macros]
set row [format "%-15s %9d %10.1f %5.1f%% %6d" $::env(DESIGN_NICKNAME) $cells $area \
  [expr {100.0 * $utilization}] $macros]
foreach corner $::env(CORNERS) {
  append header [format " %9s %9s" "$corner setup" "$corner hold"]
}
foreach slack $corner_slacks {
  append row [format " %9s" $slack]
}
puts "$header   DRC unrouted"
puts [format "%s %5d %8d" $row $router_drc $unrouted]
foreach line $failing {
  puts $line
}
foreach problem $::problems {
  puts "miss: $problem"
}
puts [expr {[llength $::problems] == 0 ? "layout passes" : "layout fails"}]

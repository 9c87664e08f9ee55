# Netlist timing at the slow and fast corners

set top $::env(DESIGN_NAME)
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
set reports $::env(REPORTS_DIR)
set path_count 10
set list_count 200
set unit_path_count 5

# Nets above this fanout are timed as if buffered. Each tree level is a buf_4
# driving eight loads (0.16 ns at the slow corner without wire, rounded up to
# 0.2 ns), and the driver gets 0.5 ns, about twice a flop with one load.
set fanout_limit 32
set level_delay 0.2
set driver_delay 0.5
set buffered_slew 0.1

# Load the corner libraries
puts "sta: reading libraries"
define_corners slow fast
foreach lib $::env(SLOW_LIB_FILES) {
  read_liberty -corner slow $lib
}
foreach lib $::env(FAST_LIB_FILES) {
  read_liberty -corner fast $lib
}

# Link the netlist and apply constraints
puts "sta: linking $netlist"
read_verilog $netlist
link_design $top
read_sdc $::env(SDC_FILE)

# Select the Zero wire load so that nets carry pin capacitance only, because
# nothing is placed yet and the library default (1k) grows without bound on
# the unbuffered high-fanout nets.
set_wire_load_model -name Zero

# Skip recovery and removal checks before placement, because the reset tree
# is not buffered yet and every flop hangs on one net.
set sta_recovery_removal_checks_enabled 0

# Check the constraints
puts "sta: checking constraints"
check_setup -verbose

# Return the unit that owns an instance, the first level below the top. A
# kept module is entered with a slash and a flattened one with a dot in the
# escaped name.
proc path_unit {name} {
  set cut [string first "/" $name]
  set dot [string first "." $name]
  if {$cut < 0 || ($dot >= 0 && $dot < $cut)} {
    set cut $dot
  }
  if {$cut < 0} {
    return "(top)"
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

# Return the instance path of a pin, empty for a port
proc pin_instance {pin} {
  set name [get_full_name $pin]
  return [string range $name 0 [expr {[string last "/" $name] - 1}]]
}

proc pin_unit {pin} {
  return [path_unit [pin_instance $pin]]
}

# Count cells, flops and area per unit
puts "sta: counting cells"
set units [list "TOTAL"]
proc add_cell {unit kind area} {
  upvar totals totals units units
  if {![info exists totals($unit,cells)]} {
    lappend units $unit
    foreach field {cells flops area macros macro_area} {
      set totals($unit,$field) 0
    }
  }
  foreach key [list $unit "TOTAL"] {
    if {$kind eq "macro"} {
      incr totals($key,macros)
      set totals($key,macro_area) [expr {$totals($key,macro_area) + $area}]
    } else {
      incr totals($key,cells)
      set totals($key,area) [expr {$totals($key,area) + $area}]
      if {$kind eq "flop"} {
        incr totals($key,flops)
      }
    }
  }
}
foreach field {cells flops area macros macro_area} {
  set totals(TOTAL,$field) 0
}

foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $inst liberty_cell]
  set cell_name [get_name $lib_cell]
  set kind logic
  if {[string match "RM_IHPSG13_*" $cell_name]} {
    set kind macro
  } elseif {[string match "sg13g2_*df*" $cell_name]} {
    set kind flop
  }
  add_cell [path_unit [get_full_name $inst]] $kind [get_property $lib_cell area]
}

# Sort the timing endpoints by unit
set unit_ends {}
set unit_slack {}
foreach pin [sta::endpoints] {
  dict lappend unit_ends [pin_unit $pin] $pin
}
foreach unit [dict keys $unit_ends] {
  if {![info exists totals($unit,cells)]} {
    add_cell $unit none 0
    incr totals($unit,cells) -1
    incr totals(TOTAL,cells) -1
  }
}

# Count logic cells and buffers between launch and capture
proc logic_depth {path_end} {
  set depth 0
  set buffers 0
  foreach point [lrange [get_property $path_end points] 1 end-1] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    if {[string match "sg13g2_buf_*" [get_property [get_cells -of_objects $pin] ref_name]]} {
      incr buffers
    } else {
      incr depth
    }
  }
  return [list $depth $buffers]
}

# Format a table of path ends
proc path_table {title path_ends} {
  set lines [list "" $title]
  lappend lines [format "%9s %6s %5s  %-18s %-18s  %s" \
    "slack" "depth" "bufs" "start unit" "end unit" "start -> end"]
  foreach path_end $path_ends {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    lassign [logic_depth $path_end] depth buffers
    lappend lines [format "%9.3f %6d %5d  %-18s %-18s  %s -> %s" \
      [get_property $path_end slack] $depth $buffers \
      [pin_unit $start] [pin_unit $end] \
      [get_full_name $start] [get_full_name $end]]
  }
  return [join $lines "\n"]
}

# Time setup at slow and hold at fast, and keep the tables
proc time_view {name count} {
  upvar setup_slack setup_slack hold_slack hold_slack
  upvar setup_tns setup_tns hold_tns hold_tns
  set setup_slack($name) [worst_slack -corner slow -max]
  set hold_slack($name) [worst_slack -corner fast -min]
  set setup_tns($name) [total_negative_slack -corner slow -max]
  set hold_tns($name) [total_negative_slack -corner fast -min]

  # Tabulate each search before the next one frees its path ends
  set setup_table [path_table "Worst setup paths, slow corner, $name" \
    [find_timing_paths -path_delay max -corner slow \
      -group_path_count $count -endpoint_path_count 1 -sort_by_slack]]
  set hold_table [path_table "Worst hold paths, fast corner, $name" \
    [find_timing_paths -path_delay min -corner fast \
      -group_path_count $count -endpoint_path_count 1 -sort_by_slack]]
  return [list $setup_table $hold_table]
}

# Time setup at slow and hold at fast into each unit, and list its worst paths
proc time_units {view count} {
  upvar unit_ends unit_ends unit_slack unit_slack
  set tables {}
  dict for {unit pins} $unit_ends {
    foreach {delay corner check} {max slow setup min fast hold} {
      set path_ends [find_timing_paths -to $pins -path_delay $delay -corner $corner \
                       -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
      if {[llength $path_ends] == 0} {
        dict set unit_slack $unit $view $check "-"
        continue
      }
      dict set unit_slack $unit $view $check \
        [format "%.3f" [get_property [lindex $path_ends 0] slack]]
      lappend tables [path_table "Worst $check paths into $unit, $view" $path_ends]
    }
  }
  return [join $tables "\n"]
}

# Time the netlist as synthesized
puts "sta: timing the netlist as synthesized"
set raw_tables [time_view "as synthesized" $path_count]
set raw_unit_tables [time_units "as synthesized" $unit_path_count]
report_checks -path_delay max -corner slow -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 \
  > $reports/sta_setup_slow.rpt
report_checks -path_delay min -corner fast -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 \
  > $reports/sta_hold_fast.rpt

# Find the high-fanout drivers
puts "sta: estimating buffer trees on nets above fanout $fanout_limit"
set_max_fanout $fanout_limit [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set fanout_report [sta::redirect_string_end]
set high_fanout {}
foreach line [split $fanout_report "\n"] {
  if {[llength $line] >= 3 && [string is integer -strict [lindex $line 2]] \
      && [lindex $line 2] > $fanout_limit && [string first "/" [lindex $line 0]] > 0} {
    lappend high_fanout [lindex $line 0] [lindex $line 2]
  }
}

# Replace each driver delay and slew with the tree estimate
set tree_count 0
foreach {pin_name fanout} $high_fanout {
  set pin [get_pins [string map {"[" "\\[" "]" "\\]"} $pin_name]]
  set inputs [get_pins -of_objects [get_cells [pin_instance $pin]] -filter "direction == input"]
  set levels [expr {int(ceil(log($fanout) / log(8)))}]
  set delay [expr {$driver_delay + $levels * $level_delay}]
  foreach corner {slow fast} {
    foreach input $inputs {
      # Skip inputs without an arc to the driver, such as a flop D pin
      catch {set_assigned_delay -corner $corner -cell -from $input -to $pin $delay}
    }
    set_assigned_transition -corner $corner $buffered_slew $pin
  }
  incr tree_count
}
puts "sta: $tree_count nets estimated as buffer trees"

set tree_tables [time_view "fanout buffered" $path_count]
set tree_unit_tables [time_units "fanout buffered" $unit_path_count]
report_checks -path_delay max -corner slow -group_path_count $path_count \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 3 \
  > $reports/sta_setup_slow_buffered.rpt
set list_tables [time_view "fanout buffered" $list_count]
set list_file [open $reports/sta_paths_buffered.txt w]
puts $list_file [join $list_tables "\n"]
close $list_file

# Write the worst paths of every unit
set unit_file [open $reports/sta_unit_paths.txt w]
puts $unit_file $raw_unit_tables
puts $unit_file $tree_unit_tables
close $unit_file

# Print the summary
puts ""
puts "Synthesis and timing summary ($top, no wire load)"
puts [format "  %-44s %12d" "standard cells" $totals(TOTAL,cells)]
puts [format "  %-44s %12d" "flops" $totals(TOTAL,flops)]
puts [format "  %-44s %12.0f" "standard cell area (um2)" $totals(TOTAL,area)]
puts [format "  %-44s %12d" "SRAM macros" $totals(TOTAL,macros)]
puts [format "  %-44s %12.0f" "SRAM macro area (um2)" $totals(TOTAL,macro_area)]
puts [format "  %-44s %12d" "nets above fanout $fanout_limit" $tree_count]
foreach view {"as synthesized" "fanout buffered"} {
  puts [format "  %-44s %12.3f" "worst setup slack, slow, $view (ns)" $setup_slack($view)]
  puts [format "  %-44s %12.3f" "setup TNS, slow, $view (ns)" $setup_tns($view)]
  puts [format "  %-44s %12.3f" "worst hold slack, fast, $view (ns)" $hold_slack($view)]
  puts [format "  %-44s %12.3f" "hold TNS, fast, $view (ns)" $hold_tns($view)]
}

# Print the unit table, slacks by endpoint unit
puts ""
puts "Units (setup at slow, hold at fast, ns; raw = as synthesized, buf = fanout buffered)"
puts [format "  %-14s %9s %8s %11s %6s %11s %8s %8s %8s %8s" \
  "unit" "cells" "flops" "area um2" "SRAMs" "SRAM um2" \
  "setup" "hold" "setup" "hold"]
puts [format "  %-14s %9s %8s %11s %6s %11s %8s %8s %8s %8s" \
  "" "" "" "" "" "" "raw" "raw" "buf" "buf"]
foreach unit [lsort $units] {
  set slacks {}
  foreach view {"as synthesized" "fanout buffered"} {
    foreach check {setup hold} {
      if {[dict exists $unit_slack $unit $view $check]} {
        lappend slacks [dict get $unit_slack $unit $view $check]
      } elseif {$unit eq "TOTAL"} {
        set value [expr {$check eq "setup" ? $setup_slack($view) : $hold_slack($view)}]
        lappend slacks [format "%.3f" $value]
      } else {
        lappend slacks "-"
      }
    }
  }
  puts [format "  %-14s %9d %8d %11.0f %6d %11.0f %8s %8s %8s %8s" $unit \
    $totals($unit,cells) $totals($unit,flops) $totals($unit,area) \
    $totals($unit,macros) $totals($unit,macro_area) {*}$slacks]
}

puts [join $raw_tables "\n"]
puts [join $tree_tables "\n"]

puts ""
puts "sta: reports in $reports"

# Rossland-VENC whole-design timing

set work $::env(SYNTH_WORK)
set path_count 10
set endpoint_count 5000

# Load the netlist at the slow corner, with timing models of the parts timed before
foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS) $::env(SYNTH_MODEL_LIBS)] {
  read_liberty $lib
}
foreach netlist $::env(SYNTH_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(SYNTH_TOP)
read_sdc $::env(SYNTH_SDC)

# Leave the block reset untimed because it is unbuffered before placement
if { $::env(SYNTH_TOP) == "rsl_venc" } {
  set_false_path -from [get_ports rst]
}

set out [open $work/timing.txt w]

# Cells and flops inside each timing model
set model_counts [dict create]
foreach {name cells flops} $::env(SYNTH_MODEL_COUNTS) {
  dict set model_counts $name [list $cells $flops]
}

# Sort a cell into flop, latch, timing model, macro or logic
proc cell_kind { ref } {
  if { [dict exists $::model_counts $ref] } {
    return model
  } elseif { [regexp {^fakeram} $ref] } {
    return macro
  } elseif { [regexp {^DFF} $ref] } {
    return flop
  } elseif { [regexp {^(DHL|DLL)} $ref] } {
    return latch
  }
  return logic
}

# Strip bit indices and the cell name from a pin or port name
proc base_name { name } {
  regsub {/[A-Za-z0-9]+$} $name {} name
  regsub {\$_[A-Za-z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Count one leaf cell, or the cells and flops inside a timing model
proc add_cell { counts_name macros_name ref } {
  upvar $counts_name counts
  upvar $macros_name macros
  set kind [cell_kind $ref]
  if { $kind == "model" } {
    lassign [dict get $::model_counts $ref] cells flops
    dict incr counts cells $cells
    dict incr counts flop $flops
    return
  }
  dict incr counts cells
  dict incr counts $kind
  if { $kind == "macro" } {
    dict incr macros $ref
  }
}

# Count leaf cells by kind below an instance, and the macros by name
proc count_cells { inst counts_name macros_name } {
  upvar $counts_name counts
  upvar $macros_name macros
  set children [$inst child_iterator]
  while { [$children has_next] } {
    set child [$children next]
    if { [$child is_leaf] } {
      add_cell counts macros [[$child cell] name]
    } else {
      count_cells $child counts macros
    }
  }
  $children finish
}

# Count the cells of every unit
puts "timing: counting cells"
set top [sta::top_instance]
set flops_out [open $work/flops.txt w]
puts $flops_out "instance cells flops"
set units {}
set macros [dict create]
set top_counts [dict create cells 0 flop 0 latch 0 macro 0]
set children [$top child_iterator]
while { [$children has_next] } {
  set child [$children next]
  if { [$child is_leaf] } {
    add_cell top_counts macros [[$child cell] name]
    continue
  }
  set counts [dict create cells 0 flop 0 latch 0 macro 0]
  count_cells $child counts macros
  lappend units [list [get_name $child] [[$child cell] name] $counts]

  # List the flops of each instance one level down, for the power figures
  set parts [$child child_iterator]
  while { [$parts has_next] } {
    set part [$parts next]
    set part_counts [dict create cells 0 flop 0 latch 0 macro 0]
    set part_macros [dict create]
    if { ![$part is_leaf] } {
      count_cells $part part_counts part_macros
    } elseif { [cell_kind [[$part cell] name]] == "model" } {
      add_cell part_counts part_macros [[$part cell] name]
    } else {
      continue
    }
    puts $flops_out [format "%s %d %d" [get_full_name $part] [dict get $part_counts cells] \
      [dict get $part_counts flop]]
  }
  $parts finish
}
$children finish
close $flops_out
lappend units [list "(top)" $::env(SYNTH_TOP) $top_counts]

# Find the worst endpoints, keeping plain records because a new search
# frees the path objects of the one before
puts "timing: searching paths"
set found [find_timing_paths -path_delay max -group_path_count $endpoint_count \
  -endpoint_path_count 1 -sort_by_slack]
set unit_worst [dict create]
set records {}
set seen [dict create]
set last_slack "none"
foreach path_end $found {
  set slack [get_property $path_end slack]
  set last_slack $slack
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set end_name [get_full_name $end]
  set unit [lindex [split $end_name /] 0]
  if { [$end is_top_level_port] || [llength [split $end_name /]] < 3 } {
    set unit "(top)"
  }
  if { ![dict exists $unit_worst $unit] } {
    dict set unit_worst $unit $slack
  }
  set key "[base_name [get_full_name $start]] [base_name $end_name]"
  if { [llength $records] < $path_count && ![dict exists $seen $key] } {
    dict set seen $key 1
    # Find the largest fanout along the path
    set fanout 0
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if { [get_property $pin direction] != "output" } {
        continue
      }
      set loads [llength [sta::net_load_pins [get_nets -of_objects $pin]]]
      if { $loads > $fanout } {
        set fanout $loads
      }
    }
    lappend records [list $slack [get_full_name $start] $end_name $fanout]
  }
}

# Write the results as plain records for the report script
set worst "none"
if { [llength $records] > 0 } {
  set worst [lindex $records 0 0]
}
puts $out "worst_slack $worst"
puts $out "searched_endpoints [llength $found] $last_slack"
foreach record $records {
  puts $out "path [join $record { }]"
}
foreach unit $units {
  lassign $unit name module counts
  set slack "none"
  if { [dict exists $unit_worst $name] } {
    set slack [dict get $unit_worst $name]
  }
  puts $out [format "unit %s %s %d %d %d %d %s" $name $module [dict get $counts cells] \
    [dict get $counts flop] [dict get $counts latch] [dict get $counts macro] $slack]
}
dict for {name count} $macros {
  puts $out "macro $name $count"
}
close $out

# Report the worst path in full
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} -digits 1

# Write a timing model for the level above
if { $::env(SYNTH_MODEL_OUT) != "" } {
  write_timing_model -cell_name $::env(SYNTH_TOP) $::env(SYNTH_MODEL_OUT)
}
puts "timing: done"

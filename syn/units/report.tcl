# Rossland-VENC unit timing report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set corner WC
set path_count 5
set out [open $::env(UNIT_REPORT) w]

# Strip bit indices and the mapped cell suffix from a register name
proc base_name { name } {
  regsub {\$_[A-Za-z0-9_]+_(/[A-Za-z0-9]+)?$} $name {} name
  regsub {/[A-Za-z0-9]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc path_kind { path_end } {
  set from [expr { [[get_property $path_end startpoint] is_top_level_port] ? "in" : "reg" }]
  set to [expr { [[get_property $path_end endpoint] is_top_level_port] ? "out" : "reg" }]
  return "$from-$to"
}

# Count the cells a path passes through, and those that are not buffers
proc path_depth { path_end } {
  set cells 0
  set logic 0
  set skip [expr { ![[get_property $path_end startpoint] is_top_level_port] }]
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [$pin is_top_level_port] || [get_property $pin direction] != "output" } {
      continue
    }
    # Skip the launching register or macro
    if { $skip } {
      set skip 0
      continue
    }
    incr cells
    set ref [get_property [$pin instance] ref_name]
    if { ![regexp {^(BUF|INV|HB)} $ref] } {
      incr logic
    }
  }
  return [list $cells $logic]
}

# Sum cell area and find the macros
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set area 0.0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    dict incr macros [$master getName]
  }
}
set cell_count [llength [get_cells *]]
set flop_count [llength [all_registers -cells -edge_triggered]]
set latch_count [llength [all_registers -cells -level_sensitive]]

# Split paths by kind, with macros counted as registers
set macro_pins {}
set macro_clocks {}
foreach name [dict keys $macros] {
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] getName] != $name } {
      continue
    }
    foreach pin [get_pins -of_objects [get_cells [$inst getName]]] {
      if { [get_property $pin direction] != "input" } {
        continue
      } elseif { [get_property $pin is_clock] } {
        lappend macro_clocks $pin
      } else {
        lappend macro_pins $pin
      }
    }
  }
}
set starts [concat [all_registers -clock_pins] $macro_clocks]
set ends [concat [all_registers -data_pins] $macro_pins]
set inputs [all_inputs -no_clocks]
set kinds [dict create reg-reg [list $starts $ends] in-reg [list $inputs $ends] \
  reg-out [list $starts [all_outputs]] in-out [list $inputs [all_outputs]]]

# Find the worst paths of each kind, keeping plain records because a
# new search frees the path objects of the one before
set worst [dict create]
set records {}
dict for {kind points} $kinds {
  dict set worst $kind "none"
  lassign $points from to
  if { [llength $from] == 0 || [llength $to] == 0 } {
    continue
  }
  set found [find_timing_paths -path_delay max -corner $corner -from $from -to $to \
    -group_path_count 200 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $found] > 0 } {
    dict set worst $kind [format "%.0f" [get_property [lindex $found 0] slack]]
  }
  set seen [dict create]
  foreach path_end $found {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set key "[base_name $start] [base_name $end]"
    if { [dict exists $seen $key] } {
      continue
    }
    dict set seen $key 1
    lappend records [concat [get_property $path_end slack] $kind \
      [list $start $end] [path_depth $path_end]]
    if { [dict size $seen] >= $path_count } {
      break
    }
  }
}
set records [lsort -real -index 0 $records]
set worst_slack "none"
if { [llength $records] > 0 } {
  set worst_slack [format "%.0f" [lindex $records 0 0]]
}

# Write the summary
puts $out "## $::env(DESIGN_NAME) $::env(VERILOG_TOP_PARAMS)"
puts $out ""
puts $out "| cells | area (um2) | flops | latches | macros | worst slack (ps) | reg-reg | in-reg | reg-out | in-out |"
puts $out "|---|---|---|---|---|---|---|---|---|---|"
set macro_text [join [lmap {name count} $macros { format "%d x %s" $count $name }] ", "]
if { $macro_text == "" } {
  set macro_text "none"
}
puts $out [format "| %d | %.1f | %d | %d | %s | %s | %s | %s | %s | %s |" \
  $cell_count $area $flop_count $latch_count $macro_text $worst_slack \
  [dict get $worst reg-reg] [dict get $worst in-reg] [dict get $worst reg-out] \
  [dict get $worst in-out]]
puts $out ""

# List the worst paths, one per start and end register group
puts $out "| slack (ps) | kind | start | end | cells | logic cells |"
puts $out "|---|---|---|---|---|---|"
foreach record [lrange $records 0 [expr { $path_count - 1 }]] {
  lassign $record slack kind start end cells logic
  puts $out [format "| %.0f | %s | %s | %s | %d | %d |" $slack $kind $start $end $cells $logic]
}
close $out

# Keep the full worst path for the owner
report_checks -path_delay max -corner $corner -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1

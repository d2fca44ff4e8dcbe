# Rossland-VENC layout sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time against the current constraints, also for a layout made before they changed
read_sdc $::env(SDC_FILE)

set out [open $::env(PNR_REPORT) w]
puts $out "block $::env(DESIGN_NAME)"

# Time with the extracted parasitics and the built clock tree
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  puts "signoff: $spef is missing"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# Count register clock pins without a clock and endpoints without a constraint
sta::redirect_string_begin
check_setup -verbose -no_clock -unconstrained_endpoints
set checks [sta::redirect_string_end]
puts $checks
foreach {key pattern} {unclocked_pins unclocked unconstrained_endpoints unconstrained} {
  if { ![regexp "There (?:is|are) (\\d+) $pattern" $checks -> count] } {
    set count 0
  }
  set check($key) $count
}

# Count the logic cells and their area, leaving out fill, tap and decap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical [find_physical_only_masters]
set cells 0
set area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical $master] >= 0
    || [regexp {^(DECAP|FILLER|TAPCELL)} [$master getName]] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
puts $out "cells $cells"
puts $out [format "area_um2 %.1f" $area]
puts $out "macros $macros"

# Check every signal net with two or more pins for a routed wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
puts $out "unclocked_pins $check(unclocked_pins)"
puts $out "unconstrained_endpoints $check(unconstrained_endpoints)"

# Setup and hold at each corner, clock gate enables included
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set worst [worst_slack -corner $corner -$delay]
    set total [total_negative_slack -corner $corner -$delay]
    puts $out [format "%s_wns %s %.1f" $kind $corner $worst]
    puts $out [format "%s_tns %s %.1f" $kind $corner $total]
  }
}
report_checks -path_delay max -corner WC -format full_clock_expanded -fields {fanout cap slew}
report_checks -path_delay min -corner BC -format full_clock_expanded -fields {fanout cap slew}

# Clock gates, and the insertion delay and skew of each clock tree
source [file join [file dirname [info script]] clock_trees.tcl]
report_clock_skew
write_clock_trees $out

# Power at each corner, first with default activity, then from the clip's VCD
foreach corner $::env(CORNERS) {
  lassign [sta::design_power [sta::find_scene $corner]] internal switching leakage total
  puts $out [format "power_default %s %.6e %.6e %.6e %.6e" $corner $internal $switching \
    $leakage $total]
}
if { [info exists ::env(PNR_VCD)] && $::env(PNR_VCD) != "" } {
  if { ![file exists $::env(PNR_VCD)] } {
    puts "signoff: $::env(PNR_VCD) is missing"
    exit 1
  }
  read_vcd -scope $::env(PNR_SCOPE) $::env(PNR_VCD)

  # Count the pins whose activity came from the VCD, the rest being propagated
  sta::redirect_string_begin
  report_activity_annotation
  set annotation [sta::redirect_string_end]
  puts $annotation
  if { ![regexp {vcd\s+(\d+)} $annotation -> annotated]
    || ![regexp {unannotated\s+(\d+)} $annotation -> unannotated] } {
    puts "signoff: unparsed activity annotation report"
    exit 1
  }
  puts $out "vcd_pins $annotated [expr { $annotated + $unannotated }]"

  # Give each flop output the activity of its register bit in the clip. A RAM macro
  # output takes the activity of the same port of the macro's simulation model.
  source [file join [file dirname [info script]] flop_activity.tcl]
  if { [catch { match_flop_activity $::env(PNR_ACTIVITY) $::env(PNR_SCOPE) 1 } counts] } {
    puts "signoff: $counts"
    exit 1
  }
  report_flop_activity $counts
  puts $out "vcd_flops [dict get $counts matched] [dict get $counts flops]"
  foreach corner $::env(CORNERS) {
    lassign [sta::design_power [sta::find_scene $corner]] internal switching leakage total
    puts $out [format "power_vcd %s %.6e %.6e %.6e %.6e" $corner $internal $switching \
      $leakage $total]
    report_power -corner $corner
  }
  puts $out "vcd_scope $::env(PNR_SCOPE)"
}
close $out
puts "signoff: wrote $::env(PNR_REPORT)"

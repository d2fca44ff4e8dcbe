# Rossland-VENC figures of a layout stopped before routing ended

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PNR_STAGE).odb $::env(PNR_STAGE).sdc
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

# Estimate the wires from the global routes where there are any, else from the placement
if { [string match 5_* $::env(PNR_STAGE)] } {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}

set out [open $::env(PNR_REPORT) w]
puts $out "block $::env(DESIGN_NAME)"
puts $out "stage $::env(PNR_STAGE)"

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set worst [worst_slack -corner $corner -$delay]
    set total [total_negative_slack -corner $corner -$delay]
    puts $out [format "%s_wns %s %.1f" $kind $corner $worst]
    puts $out [format "%s_tns %s %.1f" $kind $corner $total]
  }
}

# Clock gates and clock trees
source [file join [file dirname [info script]] clock_trees.tcl]
write_clock_trees $out
close $out
puts "stage: wrote $::env(PNR_REPORT)"

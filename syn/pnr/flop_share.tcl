# Rossland-VENC flops with clip activity in the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source [file join [file dirname [info script]] flop_activity.tcl]

# Count the flops that would take their activity from the clip in the layout
if { [catch { match_flop_activity $::env(PNR_ACTIVITY) $::env(PNR_SCOPE) 0 } counts] } {
  puts "flop share: $counts"
  exit 1
}
report_flop_activity $counts
set out [open $::env(PNR_REPORT) w]
puts $out "block $::env(DESIGN_NAME)"
puts $out "vcd_flops [dict get $counts matched] [dict get $counts flops]"
close $out
puts "flop share: wrote $::env(PNR_REPORT)"

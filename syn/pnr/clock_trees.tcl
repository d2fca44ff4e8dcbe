# Rossland-VENC clock tree figures

# Collect the clock pins fed by a net, through the buffers and inverters of the tree
proc clock_sinks { nets } {
  set sinks {}
  while { [llength $nets] > 0 } {
    set net [lindex $nets 0]
    set nets [lrange $nets 1 end]
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set cell [get_cells -of_objects $load]
      if { [regexp {^(BUF|INV|HB|CKINV)} [get_property $cell ref_name]] } {
        # Skip the dummy loads of the tree, whose outputs are left open
        set next [get_nets -quiet -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
        if { $next != "NULL" } {
          lappend nets {*}$next
        }
      } else {
        lappend sinks $load
      }
    }
  }
  return $sinks
}

# Format the earliest and latest clock arrival over a set of pins at each corner. A pin's
# latest arrival over both corners is its WC arrival and its earliest is its BC arrival.
proc tree_line { name pins } {
  set line "$name [llength $pins]"
  foreach property {arrival_max_rise arrival_min_rise} {
    set early 1e30
    set late -1e30
    foreach pin $pins {
      set arrival [get_property $pin $property]
      set early [expr { min($early, $arrival) }]
      set late [expr { max($late, $arrival) }]
    }
    append line [format " %.1f %.1f" $early $late]
  }
  return $line
}

# Write the gate count, then the insertion delay and skew from the clock port to the
# sinks of the free-running tree (the gates included) and to those behind each gate
proc write_clock_trees { out } {
  set block [ord::get_db_block]
  set gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
  puts $out "clock_gates [llength $gates]"
  foreach port {clk gclk} {
    set bterm [$block findBTerm $port]
    if { $bterm != "NULL" } {
      set sinks [clock_sinks [get_nets [[$bterm getNet] getName]]]
      puts $out "clock_tree [tree_line $port $sinks]"
    }
  }
  foreach gate $gates {
    set gate_out [get_pins -of_objects $gate -filter "direction == output"]
    set sinks [clock_sinks [get_nets -of_objects $gate_out]]
    puts $out "clock_tree [tree_line [string map {\\ "" / .} [get_full_name $gate]] $sinks]"
  }
}

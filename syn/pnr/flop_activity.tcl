# Rossland-VENC flop activity from the clip

# Output port that a net drives, directly or through up to depth buffers, which the
# layout puts in front of ports, or "" if there is none
proc output_port_of { net depth } {
  if { $net == "" } {
    return ""
  }
  set port [get_ports -quiet [get_full_name $net]]
  if { $port != "" } {
    return [expr { [get_property $port direction] == "output" ? [get_full_name $port] : "" }]
  }
  if { $depth == 0 } {
    return ""
  }
  foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [get_cells -of_objects $load]
    if { [string match -nocase "BUF*" [get_property [get_lib_cells -of_objects $cell] name]] } {
      set found [output_port_of [get_nets -quiet -of_objects \
        [get_pins -of_objects $cell -filter "direction == output"]] [expr { $depth - 1 }]]
      if { $found != "" } {
        return $found
      }
    }
  }
  return ""
}

# Give each flop output the activity of its register bit in the clip, and return the
# counts as a dict (flops, matched, renamed) with the registers left without activity.
# Synthesis names a flop after its register bit with a cell suffix and "." between
# levels of hierarchy, and a flop that it left without a register name keeps the
# propagated activity. With apply 0 the flops are only counted.
proc match_flop_activity { table_path scope apply } {
  if { ![file exists $table_path] } {
    error "$table_path is missing"
  }
  set table [open $table_path]
  if { [gets $table header] < 0 || ![regexp {^cycles \d+$} $header] } {
    close $table
    error "$table_path has no cycle count"
  }

  # Read the bits below the block's scope
  set prefix "$scope/"
  set length [string length $prefix]
  while { [gets $table line] >= 0 } {
    if { [string equal -length $length $prefix $line] } {
      lassign [split [string range $line $length end]] name activity duty
      set bits($name) [list $activity $duty]

      # Note the word width of each array in the clip
      if { [regexp {^(.*)\[(\d+)\]\[(\d+)\]$} $name -> memory word bit]
        && (![info exists word_width($memory)] || $bit >= $word_width($memory)) } {
        set word_width($memory) [expr { $bit + 1 }]
      }
    }
  }
  close $table

  # Name each flop output after its register bit
  set outputs {}
  foreach pin [all_registers -output_pins] {
    set path [string map {\\ "" . /} [get_full_name $pin]]
    if { ![regexp {^(.*)\$_[A-Z0-9_]+_/(QN?)$} $path -> name port] } {
      set name $path
      set port ""
    }
    lappend outputs [list $pin $name $port]
    if { [regexp {^(.*)\[(\d+)\]\[(\d+)\]$} $name -> memory word bit]
      && [info exists word_width($memory)]
      && (![info exists flop_width($memory)] || $bit >= $flop_width($memory)) } {
      set flop_width($memory) [expr { $bit + 1 }]
    }
  }

  # Yosys widens a memory whose ports all take a power-of-two group of adjacent words
  # together, and names its flops after the wide word. Bit B of wide word W of a memory
  # widened N times holds bit B mod WIDTH of word W * N + B / WIDTH.
  foreach memory [array names flop_width] {
    set width $word_width($memory)
    if { $flop_width($memory) > $width } {
      set factor 2
      while { $factor * $width < $flop_width($memory) } {
        set factor [expr { $factor * 2 }]
      }
      set widened($memory) $factor
      puts "flop activity: $memory widened $factor times by synthesis, $width-bit words"
    }
  }

  # Match the flops to the clip, and collect the registers left without activity
  set flops 0
  set matched 0
  set renamed 0
  set unmatched [dict create]
  foreach output $outputs {
    lassign $output pin name port
    incr flops
    if { [regexp {^(.*)\[(\d+)\]\[(\d+)\]$} $name -> memory word bit]
      && [info exists widened($memory)] } {
      set width $word_width($memory)
      set name [format {%s[%d][%d]} $memory [expr { $word * $widened($memory) + $bit / $width }] \
        [expr { $bit % $width }]]
    }
    # Give a flop without a register name that drives an output port the port's bit,
    # because synthesis can drop the name of a register that is assigned to a port. Follow
    # up to 12 buffers, because hold repair at a 40 ps margin chains that many before a port.
    if { ![info exists bits($name)] && [regexp {(^|/)_\d+_(/QN?)?$} $name] } {
      set driven [output_port_of [get_nets -quiet -of_objects $pin] 12]
      if { $driven != "" && [info exists bits($driven)] } {
        set name $driven
      }
    }
    if { ![info exists bits($name)] } {
      if { [regexp {(^|/)_\d+_(/QN?)?$} $name] } {
        incr renamed
      } else {
        regsub {\[\d+\]$} $name "" register
        dict incr unmatched $register
      }
      continue
    }
    if { $apply } {
      lassign $bits($name) activity duty
      if { $port == "QN" } {
        set duty [expr { 1.0 - $duty }]
      }
      set_power_activity -pins $pin -activity $activity -duty $duty
    }
    incr matched
  }
  return [dict create flops $flops matched $matched renamed $renamed unmatched $unmatched]
}

# Print the counts of match_flop_activity
proc report_flop_activity { counts } {
  puts "flop activity: [dict get $counts matched] of [dict get $counts flops] flops take their activity from the clip"
  if { [dict get $counts renamed] } {
    puts "flop activity: no clip activity for [dict get $counts renamed] flops that synthesis left without a register name"
  }
  dict for {register count} [dict get $counts unmatched] {
    puts "flop activity: no clip activity for $count flops of $register"
  }
}

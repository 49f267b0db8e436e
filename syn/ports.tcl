# Port classes: a port is registered when only buffers and inverters lie
# between it and flops, latches, clock gates or memory macros.
set unit_classes [dict create]

proc cell_kind {inst} {
  set ref [get_property $inst ref_name]
  if {[dict exists $::unit_classes $ref]} {
    return unit
  }
  if {[regexp {^(sg13g2_(s?df|dl[hl]|s?lgcp)|RM_IHPSG13_)} $ref]} {
    return seq
  }
  if {[regexp {^sg13g2_(buf|inv|dlygate)} $ref]} {
    return buf
  }
  if {[regexp {^sg13g2_tie} $ref]} {
    return tie
  }
  return logic
}

proc pin_neighbours {pin fanout} {
  if {$fanout} {
    set pins [sta::find_fanout_pins [list $pin] 1 0 0 1 1 1]
  } else {
    set pins [sta::find_fanin_pins [list $pin] 1 0 0 1 1 1]
  }
  set others {}
  foreach other $pins {
    if {$other ne $pin} {
      lappend others $other
    }
  }
  return $others
}

proc unit_pin_class {pin} {
  set inst [get_cells -of_objects $pin]
  set ref [get_property $inst ref_name]
  return [dict get $::unit_classes $ref [get_property $pin lib_pin_name]]
}

# reg, const, comb, port (an input of the same level) or open
proc driver_class {pin} {
  while 1 {
    set drivers [pin_neighbours $pin 0]
    if {![llength $drivers]} {
      return open
    }
    set driver [lindex $drivers 0]
    if {[get_property $driver is_port]} {
      return port
    }
    set inst [get_cells -of_objects $driver]
    switch [cell_kind $inst] {
      seq {return reg}
      tie {return const}
      unit {return [unit_pin_class $driver]}
      logic {return comb}
    }
    set pin [get_pins -of_objects $inst -filter "direction == input"]
  }
}

# reg when every load is registered, comb, or open without loads
proc load_class {pin} {
  set class open
  set stack [list $pin]
  while {[llength $stack]} {
    set pin [lindex $stack end]
    set stack [lrange $stack 0 end-1]
    foreach load [pin_neighbours $pin 1] {
      if {[get_property $load is_port]} {
        return comb
      }
      set inst [get_cells -of_objects $load]
      switch [cell_kind $inst] {
        seq {set class reg}
        unit {
          if {[unit_pin_class $load] ne "reg"} {
            return comb
          }
          set class reg
        }
        buf {lappend stack [get_pins -of_objects $inst -filter "direction == output"]}
        default {return comb}
      }
    }
  }
  return $class
}

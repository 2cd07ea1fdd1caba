# Pins spread evenly around the die, connected ones among the open ones
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]

# Connected and open ports
set connected {}
set open {}
foreach bterm [$block getBTerms] {
  if { [[$bterm getNet] getITerms] ne "" } {
    lappend connected [$bterm getName]
  } else {
    lappend open [$bterm getName]
  }
}
set connected [lsort -dictionary $connected]
set open [lsort -dictionary $open]

# Slice order
#
# With PIN_ORDER=slice every connected output is followed by the connected
# inputs of its fan-in, so the ports of one bit slice sit side by side and a
# sliced unit such as the load stage wires each slice locally. The search
# stops at nets of more than eight sinks (clock, reset and control), whose
# inputs follow the last slice.
proc fanin_inputs { output depth_limit } {
  set found {}
  set frontier [list [$output getNet]]
  array set seen {}
  for { set depth 0 } { $depth < $depth_limit && [llength $frontier] > 0 } { incr depth } {
    set next {}
    foreach net $frontier {
      foreach iterm [$net getITerms] {
        if { ![$iterm isOutputSignal] } {
          continue
        }
        foreach pin [[$iterm getInst] getITerms] {
          if { ![$pin isInputSignal] } {
            continue
          }
          set source [$pin getNet]
          if { $source eq "NULL" || [info exists seen([$source getId])] } {
            continue
          }
          set seen([$source getId]) 1
          if { [llength [$source getITerms]] > 8 } {
            continue
          }
          foreach bterm [$source getBTerms] {
            if { [$bterm getIoType] eq "INPUT" } {
              lappend found [$bterm getName]
            }
          }
          lappend next $source
        }
      }
    }
    set frontier $next
  }
  return $found
}

if { [info exists ::env(PIN_ORDER)] && $::env(PIN_ORDER) eq "slice" } {
  array set placed {}
  set sliced {}
  foreach name $connected {
    set bterm [$block findBTerm $name]
    if { [$bterm getIoType] ne "OUTPUT" } {
      continue
    }
    lappend sliced $name
    set placed($name) 1
    foreach input [lsort -dictionary [fanin_inputs $bterm 12]] {
      if { ![info exists placed($input)] } {
        lappend sliced $input
        set placed($input) 1
      }
    }
  }
  foreach name $connected {
    if { ![info exists placed($name)] } {
      lappend sliced $name
    }
  }
  set connected $sliced
}

# Interleave them
set total [expr { [llength $connected] + [llength $open] }]
set order {}
set taken 0
for { set index 0 } { $index < $total } { incr index } {
  set due [expr { ($index + 1) * [llength $connected] / $total }]
  if { $due > $taken } {
    lappend order [lindex $connected $taken]
    incr taken
  } else {
    lappend order [lindex $open [expr { $index - $taken }]]
  }
}

# Track pattern of a routing layer across its direction
proc track_pattern { block layer } {
  set grid [$block findTrackGrid $layer]
  if { [$layer getDirection] eq "VERTICAL" } {
    return [$grid getGridPatternX 0]
  }
  return [$grid getGridPatternY 0]
}

# Track position nearest to a point, in database units
proc snap_to_track { block layer position } {
  lassign [track_pattern $block $layer] origin count step
  set track [expr { round(double($position - $origin) / $step) }]
  set track [expr { max(0, min($count - 1, $track)) }]
  return [expr { $origin + $track * $step }]
}

# A quarter of the pins per edge, alternating between a lower and an upper
# layer, each layer's pins evenly spaced along the core span of the edge, at
# least PIN_TRACK_STEP tracks apart (two unless set)
set track_step 2
if { [info exists ::env(PIN_TRACK_STEP)] } {
  set track_step $::env(PIN_TRACK_STEP)
}
set edge 0
foreach side {bottom right top left} {
  set first [expr { $edge * $total / 4 }]
  incr edge
  set pins [lrange $order $first [expr { $edge * $total / 4 - 1 }]]
  if { $side in {bottom top} } {
    set layers [list [$tech findLayer M5] [$tech findLayer M7]]
    set low [$core xMin]
    set high [$core xMax]
  } else {
    set layers [list [$tech findLayer M4] [$tech findLayer M6]]
    set low [$core yMin]
    set high [$core yMax]
  }

  foreach layer $layers parity {0 1} {
    set width [$layer getWidth]
    set length [expr { 2 * int(ceil($dbu * $dbu * [$layer getArea] / $width / 2.0)) }]
    set group {}
    set position 0
    foreach pin $pins {
      if { $position % 2 == $parity } {
        lappend group $pin
      }
      incr position
    }
    set count [llength $group]
    set step [lindex [track_pattern $block $layer] 2]
    set previous [expr { $low - $track_step * $step }]
    for { set index 0 } { $index < $count } { incr index } {
      set along [expr { $low + ($index + 0.5) * ($high - $low) / $count }]
      set along [snap_to_track $block $layer [expr { round($along) }]]
      if { $along - $previous < $track_step * $step } {
        error "$count pins on [$layer getName] do not fit along the $side edge $track_step tracks apart"
      }
      set previous $along
      switch $side {
        bottom { set x $along; set y [$die yMin]; set size [list $width $length] }
        top    { set x $along; set y [$die yMax]; set size [list $width $length] }
        left   { set x [$die xMin]; set y $along; set size [list $length $width] }
        right  { set x [$die xMax]; set y $along; set size [list $length $width] }
      }
      place_pin -pin_name [lindex $group $index] -layer [$layer getName] \
        -location [list [expr { double($x) / $dbu }] [expr { double($y) / $dbu }]] \
        -pin_size [list [expr { double([lindex $size 0]) / $dbu }] \
                        [expr { double([lindex $size 1]) / $dbu }]] \
        -force_to_die_boundary
    }
  }
}

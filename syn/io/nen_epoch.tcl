# Pins of the epoch gatherer on all four die edges

# Placed next to their logic, 1,150 of the 1,920 latch inputs crowded the left edge and global routing
# overflowed in a strip along it. The lanes' latch ports now take three edges, two lanes each, spread over
# the whole edge, and the record, ring and time-base ports the fourth.
set block [ord::get_db_block]
set die [$block getDieArea]
set width [ord::dbu_to_microns [$die dx]]
set height [ord::dbu_to_microns [$die dy]]

set lanes 0
set latch_bits 0
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^latch_valid_i\[([0-9]+)\]$} $name -> index]} {
    set lanes [expr {max($lanes, $index + 1)}]
  } elseif {[regexp {^latch_i\[([0-9]+)\]$} $name -> index]} {
    set latch_bits [expr {max($latch_bits, $index + 1)}]
  }
}
if {$lanes == 0 || $latch_bits % $lanes != 0} {
  error "nen_epoch pins: $latch_bits latch bits for $lanes lanes"
}
set lane_bits [expr {$latch_bits / $lanes}]

set edges {left top bottom}
array set pins {left {} top {} bottom {}}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^latch_i\[([0-9]+)\]$} $name -> index]} {
    set lane [expr {$index / $lane_bits}]
  } elseif {[regexp {^latch_(valid_i|ready_o)\[([0-9]+)\]$} $name -> kind lane]} {
  } else {
    continue
  }
  set edge [lindex $edges [expr {$lane * [llength $edges] / $lanes}]]
  lappend pins($edge) $name
}

set_io_pin_constraint -region left:0-$height -pin_names $pins(left)
set_io_pin_constraint -region top:0-$width -pin_names $pins(top)
set_io_pin_constraint -region bottom:0-$width -pin_names $pins(bottom)
set_io_pin_constraint -region right:0-$height \
  -pin_names {rec_* status_o* ring_* epoch_* offer_hold_o entry_i* skew_i* time_lost_i* locked_i*}

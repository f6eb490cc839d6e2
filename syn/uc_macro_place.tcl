# Micro-op cache macro placement

set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [$core xMin]
set core_ly [$core yMin]
set core_ux [$core xMax]
set core_uy [$core yMax]

# Grids and spacing in database units
set site_width [expr {round(0.054 * $dbu)}]
set row_height [expr {round(0.27 * $dbu)}]
set m4_pitch [expr {round(0.048 * $dbu)}]
set edge_space [expr {round(15.0 * $dbu)}]
set street [expr {round(50.0 * $dbu)}]
set tag_gap [expr {round(12.0 * $dbu)}]

# Keep stacked RAMs apart
# Abutted RAMs put the first read data pin of the upper one 48 nm from the
# blockage of the lower one, and the router leaves M4 spacing faults there.
set stack_gap [expr {round(2.16 * $dbu)}]

# Slices in channel order, left to right
# Slice 2 holds the lookup fields, so it takes the middle channel, next to the
# tag files.
set slice_order {0 2 1}
set ways 8

proc find_macro {block name} {
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    error "macro $name not found"
  }
  return $inst
}

proc data_name {bank way slice} {
  return "u_array.g_bank\\\[$bank\\\].g_way\\\[$way\\\].g_slice\\\[$slice\\\].u_data.u_macro"
}

proc tag_name {bank way} {
  return "u_array.g_bank\\\[$bank\\\].g_way\\\[$way\\\].u_tag.u_macro"
}

# Snap x to the site grid
proc snap_x {x} {
  global core_lx site_width
  return [expr {$core_lx + round(double($x - $core_lx) / $site_width) * $site_width}]
}

# Snap y to a row that also puts the RAM pins on M4 tracks
proc snap_y {y} {
  global core_ly row_height m4_pitch
  set row [expr {round(double($y - $core_ly) / $row_height)}]
  for {set step 0} {$step < 64} {incr step} {
    foreach candidate [list [expr {$row + $step}] [expr {$row - $step}]] {
      set value [expr {$core_ly + $candidate * $row_height}]
      if {$value % $m4_pitch == 0} {
        return $value
      }
    }
  }
  error "no row on the M4 track grid near $y"
}

# Place one macro and fix it for the macro placer
proc place_one {inst x y orient} {
  global dbu
  set name [$inst getName]
  place_macro -macro_name $name -orientation $orient -exact \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  if {[$box xMin] != $x || [$box yMin] != $y || [$inst getOrient] ne $orient} {
    error "macro $name is at [$box xMin] [$box yMin] [$inst getOrient], not at $x $y $orient"
  }
}

proc microns {value} {
  global dbu
  return [format "%.3f" [expr {double($value) / $dbu}]]
}

# Measure the macros
set data_master [[find_macro $block [data_name 0 0 0]] getMaster]
set tag_master [[find_macro $block [tag_name 0 0]] getMaster]
set data_w [$data_master getWidth]
set data_h [$data_master getHeight]
set tag_w [$tag_master getWidth]
set tag_h [$tag_master getHeight]

# Size the channels and rows from the core
# Ways 0 to 3 form the lower row and ways 4 to 7 the upper row, with a street
# between them that carries wires across the columns.
set columns [expr {2 * [llength $slice_order]}]
set room [expr {$core_ux - $core_lx - $columns * $data_w - 2 * $edge_space}]
set channel [expr {$room / [llength $slice_order]}]
set row_h [expr {$ways / 2 * ($data_h + $stack_gap) - $stack_gap}]
set column_h [expr {2 * $row_h + $street}]
set lower_y [snap_y [expr {$core_ly + ($core_uy - $core_ly - $column_h) / 2}]]
set upper_y [snap_y [expr {$lower_y + $row_h + $street}]]
puts "Micro-op cache RAMs: channels [microns $channel] um, rows at [microns $lower_y] and [microns $upper_y] um"
if {$channel < 25 * $dbu} {
  error "channels of [microns $channel] um are too narrow for the RAM pins"
}
if {$lower_y - $core_ly < 25 * $dbu} {
  error "the core is too short for two rows of RAMs"
}

# Place the data RAMs in back-to-back pairs
# Each channel holds the 16 RAMs of one slice, bank 0 on its left with its
# pins facing right (MY) and bank 1 on its right with its pins facing left
# (R0), so the way select of every read bit gathers from one channel. Bank 1
# of one slice abuts bank 0 of the next back to back.
set placed 0
set bank0_x [snap_x [expr {$core_lx + $edge_space}]]
foreach slice $slice_order {
  set bank1_x [snap_x [expr {$bank0_x + $data_w + $channel}]]
  set channel_middle($slice) [expr {($bank0_x + $data_w + $bank1_x) / 2}]
  for {set way 0} {$way < $ways} {incr way} {
    if {$way < $ways / 2} {
      set y [expr {$lower_y + $way * ($data_h + $stack_gap)}]
    } else {
      set y [expr {$upper_y + ($way - $ways / 2) * ($data_h + $stack_gap)}]
    }
    place_one [find_macro $block [data_name 0 $way $slice]] $bank0_x $y MY
    place_one [find_macro $block [data_name 1 $way $slice]] $bank1_x $y R0
    incr placed 2
  }
  puts "Slice $slice: bank 0 at x [microns $bank0_x] um, bank 1 at x [microns $bank1_x] um"
  set bank0_x [expr {$bank1_x + $data_w}]
}

# Place the tag files in the street under the middle channel
# Tags of two ways stand back to back in pairs, pins facing the gaps between
# pairs, bank 0 on the left and bank 1 on the right.
set middle $channel_middle([lindex $slice_order 1])
set tags_w [expr {8 * 2 * $tag_w + 7 * $tag_gap}]
set tag_y [snap_y [expr {($lower_y + $row_h + $upper_y - $tag_h) / 2}]]
for {set pair 0} {$pair < 8} {incr pair} {
  set bank [expr {$pair / 4}]
  set way [expr {2 * ($pair % 4)}]
  set x [snap_x [expr {$middle - $tags_w / 2 + $pair * (2 * $tag_w + $tag_gap)}]]
  place_one [find_macro $block [tag_name $bank $way]] $x $tag_y R0
  place_one [find_macro $block [tag_name $bank [expr {$way + 1}]]] [expr {$x + $tag_w}] $tag_y MY
  incr placed 2
}
puts "Tag files: eight pairs at y [microns $tag_y] um"

# Check that no macro is left to the macro placer
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
if {$placed != $macros} {
  error "placed $placed of $macros macros"
}
puts "Micro-op cache RAMs: placed $placed macros"

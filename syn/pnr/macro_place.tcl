# Every RAM macro of the dictionary has all of its signal pins on M4 along its left edge, so the
# macros are placed in back-to-back pairs (R0 with pins to the left, MY with pins to the right).
# Each pin edge faces a channel with rows for its own logic, and the edges without pins sit together.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# M4 and M5 tracks repeat every 0.048 um from the die origin and the pins sit 0.144 um apart, so
# a macro whose lower edge lies on this grid has every pin centred on an M4 track
set grid 0.048
proc on_grid {value} {
  return [expr {round($value / $::grid) * $::grid}]
}

# The register file's pins are 24 nm squares 24 nm from the ends of its own M4 supply pins. Where
# an M5 track crosses a pin, the router may enter it with a via whose M4 enclosure breaks the
# spacing to those supply pins and to the obstruction. Each register file therefore sits so that
# the nearest M5 track lies 6 nm outside its pin edge (18 nm past the grid for R0), and the MY
# macro of a pair sits 20 nm off its R0 neighbour for the same. A pair of stacks with the
# layout's tie cells routed clean with the track 2 to 10 nm outside both edges, and not with a
# track inside the pins.
set regfile_phase 0.018
set regfile_pair_gap 0.020

# The grid's M5 stripe pairs repeat every 5.4 um, and channels of whole periods keep every pin
# edge at the same place between two pairs, so no supply via lands beside the pins.
set stripe_pitch 5.4

# Stacked macros keep a gap, so that the lowest pin of the upper one keeps its spacing to the
# obstruction of the lower one.
set margin 19.2
set stack_gap 0.96

# Channels of ten periods spread the wires that left M4 and V4 violations at the pin edges of the
# register files with seven.
set pair_pitch [expr {10 * $stripe_pitch}]

proc place {name x y orientation} {
  place_macro -macro_name $name -location [list $x [on_grid $y]] -orientation $orientation -exact
}

# a stack of macros from the bottom up, turned toward the channel on its pin side
proc place_stack {names x y height orientation} {
  foreach name $names {
    place $name $x $y $orientation
    set y [expr {$y + $height + $::stack_gap}]
  }
}

proc stack_height {count height} {
  return [expr {$count * $height + ($count - 1) * $::stack_gap}]
}

# pairs of stacks from the left, each pair's left stack facing left
proc place_pairs {stacks x y width height phase pair_gap} {
  set index 0
  foreach stack $stacks {
    set pair [expr {$index / 2}]
    set left [expr {[on_grid [expr {$x + $pair * $::pair_pitch}]] + $phase}]
    if {$index % 2 == 0} {
      place_stack $stack $left $y $height R0
    } else {
      place_stack $stack [expr {$left + $width + $pair_gap}] $y $height MY
    }
    incr index
  }
}

proc master_size {master_name} {
  set master [[ord::get_db] findMaster $master_name]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

# index of a generate loop in an instance name, whose brackets may be escaped
proc loop_index {name loop} {
  if {![regexp "$loop\\\\?\\\[(\\d+)\\\\?\\\]" $name -> index]} {
    error "macro $name has no index of $loop"
  }
  return $index
}

# sort the macros by what they hold
set lookup [dict create]
set insert [dict create]
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  set name [$inst getName]
  if {$master == "fakeregfile_128x64"} {
    set key [lmap loop {g_port g_table g_half g_column} {loop_index $name $loop}]
    dict lappend lookup $key [list [loop_index $name g_row] $name]
  } elseif {$master == "fakeram7_256x32"} {
    dict set insert [lmap loop {g_table g_half g_column} {loop_index $name $loop}] $name
  }
}

# Dictionary lookup tables: one block of ten stacks per port, the two rows of a half in one stack.
# The halves of a table face the same channel, where their compare logic and write registers go.
# The 64-bit table takes the two inner channels, and the halves of the 48-bit table face out.
set lookup_order {
  {2 0 0} {0 0 0} {0 1 0} {1 0 0} {1 1 0} {3 0 0} {3 0 1} {3 1 0} {3 1 1} {2 1 0}
}
set ports [lsort -unique [lmap key [dict keys $lookup] {lindex $key 0}]]
set blocks [llength $ports]
set used [expr {2 * $margin}]
if {$blocks > 0} {
  lassign [master_size fakeregfile_128x64] lookup_width lookup_height
  set lookup_block_height [stack_height 2 $lookup_height]
  set used [expr {$used + $blocks * $lookup_block_height}]
}
if {[dict size $insert] > 0} {
  lassign [master_size fakeram7_256x32] insert_width insert_height
  set insert_block_height [stack_height 2 $insert_height]
  set used [expr {$used + $insert_block_height}]
}

# The blocks fill the left edge from bottom to top with equal gaps of rows between them. Logic
# left in a pocket above the column wired across its upper blocks and crowded them.
set block_gap 0
if {$blocks > 0} {
  set block_gap [expr {floor(($core_uy - $core_ly - $used) / $blocks / $grid) * $grid}]
  if {$block_gap < $margin} {
    error "the lookup and insert macros need [expr {$blocks * ($margin - $block_gap)}] um more core height"
  }
}

set x [expr {$core_lx + $margin}]
set y [expr {$core_ly + $margin}]
foreach port $ports {
  set stacks {}
  foreach key $lookup_order {
    set rows [lsort -index 0 -integer [dict get $lookup "$port $key"]]
    lappend stacks [lmap entry $rows {lindex $entry 1}]
  }
  place_pairs $stacks $x $y $lookup_width $lookup_height $regfile_phase $regfile_pair_gap
  set y [expr {$y + $lookup_block_height + $block_gap}]
}

# Insert engine tables above the lookup blocks, in stacks of two of the same table. Their pins lie
# under their M4 obstruction, so the router enters them on M4 wherever the tracks fall.
set insert_order {
  {{0 0 0} {0 1 0}} {{1 0 0} {1 0 1}} {{1 1 0} {1 1 1}} {{2 0 0} {2 0 1}}
  {{2 1 0} {2 1 1}} {{3 0 0} {3 0 1}} {{3 0 2} {3 1 2}} {{3 1 0} {3 1 1}}
}
if {[dict size $insert] > 0} {
  set stacks {}
  foreach stack $insert_order {
    lappend stacks [lmap key $stack {dict get $insert $key}]
  }
  place_pairs $stacks $x $y $insert_width $insert_height 0 0
}

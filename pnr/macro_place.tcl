# Lomma-HJP macro placement

# Every macro of the platform has its signal pins on M4 along its left edge.
# Macros are placed in pairs, back to back, the left one as is (R0) and the
# right one mirrored (MY), so that both pin edges face outward. Pairs of one
# group are stacked into blocks, blocks are stacked into columns, and the
# routing channels between the columns are sized from the pins that face
# them.

# Groups of each block in placement order, from the left edge of the core
# Each macro goes to the first group whose pattern matches its instance name.
# In both blocks the register files come first and the widest macros last, so
# that each column holds macros of one width. In the partitioner the page
# chains, which are one-port macros like the fill columns, lie next to those.
# In the engine the bucket links, heads and node store of the table follow in
# order of width, and the descriptor ring shares the last node store column.
set block_groups {
  lhj_top {
    {read_reorder u_rd.*}
    {page_lines u_hist.gen_paged.u_page.u_lines.*}
    {page_ring u_hist.gen_paged.u_ring.*}
    {hist_bank u_hist.gen_contiguous.*}
    {fill_state u_fill.*.u_state.*}
    {page_chains u_hist.gen_paged.u_page.u_chains.*}
    {fill_column u_fill.*}
    {ring u_ctrl.*}
  }
  lhj_bp_top {
    {read_reorder u_rd.*}
    {completions u_ctrl.u_cpl.*}
    {write_stage u_wr.*}
    {bucket_links u_table.*.u_link.*}
    {bucket_heads u_table.*.u_head.*}
    {node_store u_table.*.u_node.*}
    {ring u_ctrl.*}
  }
}
if {![dict exists $block_groups $::env(DESIGN_NAME)]} {
  utl::error FLW 706 "no macro groups for the block $::env(DESIGN_NAME)"
}
set macro_groups [dict get $block_groups $::env(DESIGN_NAME)]
puts "macro placement: groups of $::env(DESIGN_NAME)"

# Tallest block and least corridor between blocks, in microns
set block_height_max 190.0
set corridor_min 12.0

# Share of the M5 tracks in a channel that the pin wires of one edge may take
set pin_track_share 0.5

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDefUnits]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

proc to_um {value} {
  global dbu
  return [expr {double($value) / $dbu}]
}

# Snap a coordinate down to the M4 track pitch, so that the pins sit on tracks
set m4_pitch [to_um [[$tech findLayer M4] getPitchY]]
set m5_pitch [to_um [[$tech findLayer M5] getPitchX]]
proc snap {value} {
  global m4_pitch
  return [expr {floor($value / $m4_pitch + 1e-6) * $m4_pitch}]
}

# Find the macros and their groups
set grouped [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  incr macro_count
  set name [string map {\\ {}} [$inst getName]]

  # Match the levels of a kept unit as those of a flat netlist
  set flat_name [string map {/ .} $name]
  set group ""
  foreach entry $macro_groups {
    if {[string match [lindex $entry 1] $flat_name]} {
      set group [lindex $entry 0]
      break
    }
  }
  if {$group eq ""} {
    utl::error FLW 701 "macro $name matches no macro group"
  }
  dict lappend grouped $group [list $name $inst]
}
puts "macro placement: $macro_count macros"

# Measure each master: size and the width of channel that its pin edge needs
# The pin wires leave the edge on M4 and turn onto M5 in the channel, so the
# channel has to hold one M5 track per pin at the given share.
set master_data [dict create]
foreach group [dict keys $grouped] {
  foreach entry [dict get $grouped $group] {
    set master [[lindex $entry 1] getMaster]
    set master_name [$master getName]
    if {[dict exists $master_data $master_name]} {
      continue
    }
    set pins 0
    set pin_x_max 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ne "SIGNAL"} {
        continue
      }
      incr pins
      set pin_x_max [expr {max($pin_x_max, [[$mterm getBBox] xMax])}]
    }
    set width [to_um [$master getWidth]]
    if {[to_um $pin_x_max] > 0.5} {
      utl::error FLW 702 "$master_name has signal pins away from its left edge"
    }
    set escape [expr {$pins * $m5_pitch / $pin_track_share}]
    dict set master_data $master_name [list $width [to_um [$master getHeight]] $escape]
    puts [format "macro placement: %s %.2f x %.2f um, %d signal pins, channel %.1f um per pin edge" \
      $master_name $width [to_um [$master getHeight]] $pins $escape]
  }
}

# Pair the macros and stack the pairs into blocks
# A block holds the pairs of one group and one master, in name order, so that
# the macros of a bank or column lie together.
set blocks {}
foreach entry $macro_groups {
  set group [lindex $entry 0]
  if {![dict exists $grouped $group]} {
    continue
  }
  set by_master [dict create]
  foreach item [lsort -dictionary -index 0 [dict get $grouped $group]] {
    dict lappend by_master [[[lindex $item 1] getMaster] getName] $item
  }
  dict for {master_name items} $by_master {
    lassign [dict get $master_data $master_name] width height escape
    set pairs_max [expr {max(1, int(($block_height_max + 2 * $halo_y) / ($height + 2 * $halo_y)))}]
    set pairs {}
    for {set index 0} {$index < [llength $items]} {incr index 2} {
      lappend pairs [lrange $items $index [expr {$index + 1}]]
    }
    for {set index 0} {$index < [llength $pairs]} {incr index $pairs_max} {
      set block_pairs [lrange $pairs $index [expr {$index + $pairs_max - 1}]]
      set count [llength $block_pairs]
      set block_height [expr {$count * $height + ($count - 1) * 2 * $halo_y}]
      lappend blocks [dict create group $group master $master_name width $width height $height \
        escape $escape pairs $block_pairs block_height $block_height]
    }
  }
}

# Stack the blocks into columns
# A column takes blocks of one master width until the core height is used.
# A block always starts a column when the column is empty, so one that cannot
# fit with its corridors would run past the core and must stop the script.
set core [$block getCoreArea]
set core_x0 [to_um [$core xMin]]
set core_y0 [to_um [$core yMin]]
set core_width [expr {[to_um [$core xMax]] - $core_x0}]
set core_height [expr {[to_um [$core yMax]] - $core_y0}]
set columns {}
set column {}
set column_height 0.0
set column_width 0.0
foreach item $blocks {
  set width [dict get $item width]
  if {[dict get $item block_height] + 2 * $corridor_min > $core_height} {
    utl::error FLW 707 [format "a %s block of %s is %.1f um tall, too tall for a core %.1f um high" \
      [dict get $item group] [dict get $item master] [dict get $item block_height] $core_height]
  }
  set needed [expr {$column_height + $corridor_min + [dict get $item block_height]}]
  if {[llength $column] > 0 && ($width != $column_width || $needed > $core_height - 2 * $corridor_min)} {
    lappend columns $column
    set column {}
    set column_height 0.0
  }
  lappend column $item
  set column_width $width
  set column_height [expr {$column_height + $corridor_min + [dict get $item block_height]}]
}
if {[llength $column] > 0} {
  lappend columns $column
}

# Size the channels
# Channel k lies left of column k, and the last one right of the last column.
# Each needs the escape width of the pin edges beside it and the halos, and
# the core width left over is shared out in the same proportion.
set pair_gap [expr {2 * $halo_x}]
set needed {}
set columns_width 0.0
set previous_escape 0.0
foreach column $columns {
  set width [dict get [lindex $column 0] width]
  set escape 0.0
  foreach item $column {
    set escape [expr {max($escape, [dict get $item escape])}]
  }
  lappend needed [expr {$previous_escape + $escape + 2 * $halo_x}]
  set columns_width [expr {$columns_width + 2 * $width + $pair_gap}]
  set previous_escape $escape
}
lappend needed [expr {$previous_escape + 2 * $halo_x}]
set needed_total [expr [join $needed +]]
set spare [expr {$core_width - $columns_width}]
puts [format "macro placement: %d columns, %.1f um of macros and %.1f um of channels needed in a core %.1f um wide" \
  [llength $columns] $columns_width $needed_total $core_width]
if {$spare < $needed_total} {
  utl::error FLW 703 [format "the macros need %.1f um more core width; lower CORE_UTILIZATION" \
    [expr {$needed_total - $spare}]]
}
set scale [expr {$spare / $needed_total}]

# Place the columns
set x [expr {$core_x0 + [lindex $needed 0] * $scale}]
set column_index 0
set placed 0
foreach column $columns {
  set width [dict get [lindex $column 0] width]

  # Spread the blocks of the column evenly over the core height
  set used 0.0
  foreach item $column {
    set used [expr {$used + [dict get $item block_height]}]
  }
  set corridor [expr {($core_height - $used) / ([llength $column] + 1)}]
  set y [expr {$core_y0 + $corridor}]
  foreach item $column {
    set height [dict get $item height]
    foreach pair [dict get $item pairs] {
      set left_x [snap $x]
      set right_x [snap [expr {$x + $width + $pair_gap}]]
      set pair_y [snap $y]
      place_macro -macro_name [lindex $pair 0 0] -location [list $left_x $pair_y] -orientation R0 -exact
      incr placed
      if {[llength $pair] > 1} {
        place_macro -macro_name [lindex $pair 1 0] -location [list $right_x $pair_y] -orientation MY -exact
        incr placed
      }
      set y [expr {$y + $height + 2 * $halo_y}]
    }
    puts [format "macro placement: column %d, %s block of %d macros at x %.2f um" $column_index \
      [dict get $item group] [expr {2 * [llength [dict get $item pairs]]}] $x]
    set y [expr {$y - 2 * $halo_y + $corridor}]
  }
  incr column_index
  if {$column_index < [llength $columns]} {
    set x [expr {$x + 2 * $width + $pair_gap + [lindex $needed $column_index] * $scale}]
  }
}

# Check the result
# Every macro must be placed and fixed, and its signal pins must lie on the
# edge that faces its channel: the left edge of the left macro of a pair and
# the right edge of the right one.
if {$placed != $macro_count} {
  utl::error FLW 704 "placed $placed of $macro_count macros"
}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[$inst getPlacementStatus] ni {FIRM LOCKED COVER}} {
    $inst setPlacementStatus FIRM
  }
  set box [$inst getBBox]
  set pins_x_min ""
  set pins_x_max ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin_box [$iterm getBBox]
    if {$pins_x_min eq "" || [$pin_box xMin] < $pins_x_min} {
      set pins_x_min [$pin_box xMin]
    }
    if {$pins_x_max eq "" || [$pin_box xMax] > $pins_x_max} {
      set pins_x_max [$pin_box xMax]
    }
  }
  set on_left [expr {$pins_x_min == [$box xMin] && [to_um [expr {$pins_x_max - [$box xMin]}]] < 0.5}]
  set on_right [expr {$pins_x_max == [$box xMax] && [to_um [expr {[$box xMax] - $pins_x_min}]] < 0.5}]
  set orient [$inst getOrient]
  if {!($orient eq "R0" && $on_left) && !($orient eq "MY" && $on_right)} {
    utl::error FLW 705 "pins of [$inst getName] ($orient) do not face its channel"
  }
}
puts "macro placement: $placed macros placed, every pin edge facing a channel"

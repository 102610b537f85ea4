# quads of macros around shared channels, with the four clock pins of a quad together
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_w [expr {([$core xMax] - [$core xMin]) / double($dbu)}]
set core_h [expr {([$core yMax] - [$core yMin]) / double($dbu)}]

# Each quad holds the four row tiles of one tile column of one buffer, and the quads of a tile
# column sit side by side. The raw macro outputs then reach their row select inside their own
# quad, off M6 over the other macros, which is the only horizontal layer there and has no room
# for them.
set keyed {}
foreach inst [$block getInsts] {
  if {![$inst isBlock]} continue
  set name [$inst getName]
  set key $name
  if {[regexp {g_buf\\?\[([0-9]+)\\?\].*g_row\\?\[([0-9]+)\\?\]\.g_col\\?\[([0-9]+)\\?\]} $name \
    -> buffer row column]} {
    set key [format "%04d.%04d.%04d" $column $buffer $row]
  }
  lappend keyed [list $key $name]
}
set macros {}
foreach entry [lsort -dictionary -index 0 $keyed] { lappend macros [lindex $entry 1] }
set count [llength $macros]
if {$count == 0} return

set first [$block findInst [lindex $macros 0]]
set width [expr {[[$first getMaster] getWidth] / double($dbu)}]
set height [expr {[[$first getMaster] getHeight] / double($dbu)}]
set channel 12.0
set gap 4.32
set pitch_x [expr {2 * $width + $channel + 4.0}]
set pitch_y [expr {2 * $height + 2 * $gap}]
set quads [expr {($count + 3) / 4}]

# the column count nearest a square array that fits the core
set best {}
for {set columns 1} {$columns <= $quads} {incr columns} {
  set rows [expr {($quads + $columns - 1) / $columns}]
  set array_w [expr {$columns * $pitch_x - 4.0}]
  set array_h [expr {$rows * $pitch_y - $gap}]
  if {$array_w > $core_w - 8.0 || $array_h > $core_h - 8.0} continue
  set skew [expr {abs(log($array_w / $array_h))}]
  if {$best eq {} || $skew < [lindex $best 0]} {
    set best [list $skew $columns $rows $array_w $array_h]
  }
}
if {$best eq {}} {
  error "macro quads: $quads quads of $pitch_x by $pitch_y um fit the core in no arrangement"
}
lassign $best skew columns rows array_w array_h
set origin_x [expr {$core_lx + ($core_w - $array_w) / 2.0}]
set origin_y [expr {$core_ly + ($core_h - $array_h) / 2.0}]
puts "macro quads: $count macros in $columns x $rows quads, $array_w by $array_h um"

set index 0
foreach name $macros {
  set quad [expr {$index / 4}]
  set slot [expr {$index % 4}]
  set quad_row [expr {$quad / $columns}]
  set quad_column [expr {$quad % $columns}]

  # odd rows run right to left, so that a tile column that turns a row end stays together
  if {$quad_row % 2} { set quad_column [expr {$columns - 1 - $quad_column}] }
  set qx [expr {$origin_x + $quad_column * $pitch_x}]
  set qy [expr {$origin_y + $quad_row * $pitch_y}]
  switch $slot {
    0 { set x $qx; set y $qy; set orient MY }
    1 { set x $qx; set y [expr {$qy + $height + $gap}]; set orient R180 }
    2 { set x [expr {$qx + $width + $channel}]; set y $qy; set orient R0 }
    3 { set x [expr {$qx + $width + $channel}]; set y [expr {$qy + $height + $gap}]; set orient MX }
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  incr index
}

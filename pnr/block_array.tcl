# =============================================================================
# block_array.tcl : blocks of a stage in an array at the core centre
# =============================================================================

# Left to the macro placer, the blocks of a stage line the edges of its
# pin-bound die, and the wires between the blocks and the stage's own cells
# cross the die. The blocks are put in index order in a compact array
# instead, row by row in a snake, with a channel through the middle of the
# array for the stage's own cells.

set block   [ord::get_db_block]
set gap     $::env(SBK_ARRAY_GAP)
set channel $::env(SBK_ARRAY_CHANNEL)

# Blocks by the first index in their names
set blocks {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [string match fake* [$master getName]]} {
    continue
  }
  if {![regexp {\[(\d+)} [$inst getName] -> index]} {
    error "block_array: no index in [$inst getName]"
  }
  lappend blocks [list $index $inst]
}
set blocks [lsort -integer -index 0 $blocks]

set count   [llength $blocks]
set columns [expr {int(ceil(sqrt($count)))}]
set rows    [expr {int(ceil(double($count) / $columns))}]
set master  [[lindex $blocks 0 1] getMaster]
set width   [ord::dbu_to_microns [$master getWidth]]
set height  [ord::dbu_to_microns [$master getHeight]]

# Array centred on the core
set core     [$block getCoreArea]
set center_x [expr {[ord::dbu_to_microns [expr {[$core xMin] + [$core xMax]}]] / 2.0}]
set center_y [expr {[ord::dbu_to_microns [expr {[$core yMin] + [$core yMax]}]] / 2.0}]
set span_x   [expr {$columns * $width + ($columns - 1) * $gap + $channel}]
set span_y   [expr {$rows * $height + ($rows - 1) * $gap + $channel}]
set origin_x [expr {$center_x - $span_x / 2.0}]
set origin_y [expr {$center_y - $span_y / 2.0}]

set position 0
foreach entry $blocks {
  set inst   [lindex $entry 1]
  set row    [expr {$position / $columns}]
  set column [expr {$position % $columns}]
  if {$row % 2} {
    set column [expr {$columns - 1 - $column}]
  }
  set x [expr {$origin_x + $column * ($width + $gap) + ($column >= $columns / 2 ? $channel : 0)}]
  set y [expr {$origin_y + $row * ($height + $gap) + ($row >= $rows / 2 ? $channel : 0)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  incr position
}
puts "block_array: $count blocks in $rows rows of $columns, [format %.1f $span_x] by [format %.1f $span_y] um"

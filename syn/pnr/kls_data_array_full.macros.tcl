# Data array macro placement

# Strips of macros in pairs
# The tiles of one bank column, which share their write data and feed one row select, stand side by
# side in one strip, and each bank takes two strips, so the select and code logic of a bank stay
# near its tiles. Two macros face each other across a channel that holds their pins and logic,
# and the backs of neighbouring pairs stand closer than the rows' halo, so no row piece without
# taps is left between them.
set back_gap 2.16
set edge_margin 16.0

# Grid of the placement
# A row of 0.27 um and the M4 pitch of 0.048 um meet every 2.16 um, so the pins of every macro lie
# on M4 tracks.
set grid_y 2.16
set grid_x 0.216

# Collect the macros by bank, tile row and tile column
set block [ord::get_db_block]
set tiles [dict create]
set banks 0
set rows 0
set columns 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {gen_bank\\?\[(\d+)\\?\].*gen_row\\?\[(\d+)\\?\].*gen_column\\?\[(\d+)\\?\]} $name \
          -> bank row column]} {
    error "kls_data_array_full.macros.tcl: macro $name has no bank, row and column"
  }
  dict set tiles $bank $column $row $inst
  set banks [expr {max($banks, $bank + 1)}]
  set rows [expr {max($rows, $row + 1)}]
  set columns [expr {max($columns, $column + 1)}]
}
set macro_count [expr {$banks * $columns * $rows}]
set strips $rows
set strip_macros [expr {$macro_count / $strips}]
if {$strip_macros % 2 != 0 || $strip_macros * $strips != $macro_count} {
  error "kls_data_array_full.macros.tcl: $macro_count macros do not fill $strips strips in pairs"
}

# Measure the macro and the core
set sample [lindex [dict values [dict get $tiles 0 0]] 0]
set master [$sample getMaster]
set units [$block getDbUnitsPerMicron]
set macro_width [expr {double([$master getWidth]) / $units}]
set macro_height [expr {double([$master getHeight]) / $units}]
set core [$block getCoreArea]
set core_x0 [expr {double([$core xMin]) / $units + $edge_margin}]
set core_y0 [expr {double([$core yMin]) / $units + $edge_margin}]
set core_x1 [expr {double([$core xMax]) / $units - $edge_margin}]
set core_y1 [expr {double([$core yMax]) / $units - $edge_margin}]

# Give the channels the width that is left, and spread the strips evenly
set pairs [expr {$strip_macros / 2}]
set core_width [expr {$core_x1 - $core_x0}]
set channel_width [expr {($core_width - $strip_macros * $macro_width - ($pairs - 1) * $back_gap) / $pairs}]
set pair_pitch [expr {2 * $macro_width + $channel_width + $back_gap}]
set strip_pitch [expr {($core_y1 - $core_y0 - $macro_height) / max($strips - 1, 1)}]
if {$channel_width < 8.0 || $strip_pitch < $macro_height} {
  error [format "kls_data_array_full.macros.tcl: %d strips of %d macros do not fit the core\
    (channel %.2f um, strip pitch %.2f um)" $strips $strip_macros $channel_width $strip_pitch]
}
puts [format "macros: %d strips of %d pairs, channels of %.2f um, strip pitch %.2f um" \
        $strips $pairs $channel_width $strip_pitch]

# Place the macros in order of bank, column and tile row, pins toward the channel of each pair
set index 0
for {set bank 0} {$bank < $banks} {incr bank} {
  for {set column 0} {$column < $columns} {incr column} {
    for {set row 0} {$row < $rows} {incr row} {
      set strip [expr {$index / $strip_macros}]
      set place [expr {$index % $strip_macros}]
      set x [expr {$core_x0 + ($place / 2) * $pair_pitch}]
      if {$place % 2 == 0} {
        set orientation MY
      } else {
        set x [expr {$x + $macro_width + $channel_width}]
        set orientation R0
      }
      set x [expr {round($x / $grid_x) * $grid_x}]
      set y [expr {round(($core_y0 + $strip * $strip_pitch) / $grid_y) * $grid_y}]
      set inst [dict get $tiles $bank $column $row]
      place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
      incr index
    }
  }
}

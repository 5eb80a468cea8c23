# Macro floorplan of bul_capture_buffer

# Place the 16 RAMs in four rows of four with every pin edge facing inwards.
# The two inner rows face the central channel that holds the read and write
# logic. The outer rows face their own channel, whose nets reach the centre
# through the three channels between the columns, because nothing but Metal5
# crosses a macro.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]
set core_h [expr {[$core dy] / double($dbu)}]

set macro_w 784.48
set macro_h 336.46
set edge_margin 25.0
set outer_channel 200.0
set column_gap [expr {($core_w - 2 * $edge_margin - 4 * $macro_w) / 3.0}]
set centre_channel [expr {$core_h - 2 * $edge_margin - 4 * $macro_h - 2 * $outer_channel}]

# Pins sit on the lower edge in R0, so the lower rows are mirrored
set row_y [list \
  [expr {$core_y + $edge_margin}] \
  [expr {$core_y + $edge_margin + $macro_h + $outer_channel}] \
  [expr {$core_y + $edge_margin + 2 * $macro_h + $outer_channel + $centre_channel}] \
  [expr {$core_y + $edge_margin + 3 * $macro_h + 2 * $outer_channel + $centre_channel}]]
set row_orient {MX MX R0 R0}

proc snap {value} {
  return [expr {round($value * 100.0) / 100.0}]
}

# Place each segment and keep standard cells 10 um clear of it
set halo 10.0
for {set segment 0} {$segment < 16} {incr segment} {
  set row [expr {$segment / 4}]
  set column [expr {$segment % 4}]
  set x [snap [expr {$core_x + $edge_margin + $column * ($macro_w + $column_gap)}]]
  set y [snap [lindex $row_y $row]]
  place_macro -macro_name "gen_segment\\\[$segment\\\].u_sram.gen_1024x64.u_macro" \
    -location [list $x $y] -orientation [lindex $row_orient $row]
  set x0 [expr {round(($x - $halo) * $dbu)}]
  set y0 [expr {round(($y - $halo) * $dbu)}]
  set x1 [expr {round($x * $dbu)}]
  set y1 [expr {round($y * $dbu)}]
  set x2 [expr {round(($x + $macro_w) * $dbu)}]
  set y2 [expr {round(($y + $macro_h) * $dbu)}]
  set x3 [expr {round(($x + $macro_w + $halo) * $dbu)}]
  set y3 [expr {round(($y + $macro_h + $halo) * $dbu)}]

  # Block a ring around the macro only, because the macro placer counts a
  # blockage over the macro as lost area a second time
  odb::dbBlockage_create $block $x0 $y0 $x3 $y1
  odb::dbBlockage_create $block $x0 $y2 $x3 $y3
  odb::dbBlockage_create $block $x0 $y1 $x1 $y2
  odb::dbBlockage_create $block $x2 $y1 $x3 $y2
}
puts "capture buffer floorplan: column gap [snap $column_gap] um,\
  centre channel [snap $centre_channel] um"

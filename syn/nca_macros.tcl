# Macro floorplan of bul_nca

# Place the two bank RAMs side by side at the bottom of the core, mirrored so
# that their pin edges face the logic above them. A pin edge that faces the
# core boundary is reached only around the macro, because nothing but Metal5
# crosses it.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]

set macro_w 416.64
set macro_h 336.46
set edge_margin 25.0
set bank_gap 60.0
set halo 10.0

proc snap {value} {
  return [expr {round($value * 100.0) / 100.0}]
}

# Centre the pair on the bottom edge
set row_x [expr {$core_x + ($core_w - 2 * $macro_w - $bank_gap) / 2.0}]
set y [snap [expr {$core_y + $edge_margin}]]
for {set bank 0} {$bank < 2} {incr bank} {
  set x [snap [expr {$row_x + $bank * ($macro_w + $bank_gap)}]]
  place_macro -macro_name "gen_bank\\\[$bank\\\].u_ram.gen_1024x32.u_macro" \
    -location [list $x $y] -orientation MX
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
puts "nca floorplan: banks from x [snap $row_x] um at y $y um"

# The M4 supply straps of fakeregfile_128x64 start 0.048 um from its pin edge, and the minimum-area
# patch of a via dropped onto a pin from M5 ran into them. M3 and M5 are closed over the pin
# column and just in front of it, so every pin is entered along its own M4 track.
set keepout_out 0.06     ;# um in front of the pin edge
set keepout_in 0.1       ;# um inside it, where the macro's M4 blockage begins

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set m3 [$tech findLayer M3]
set m5 [$tech findLayer M5]
set out [ord::microns_to_dbu $keepout_out]
set in [ord::microns_to_dbu $keepout_in]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} continue

  # PIN COLUMN
  set box [$inst getBBox]
  set pin_x0 [$box xMax]
  set pin_y0 [$box yMax]
  set pin_y1 [$box yMin]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} continue
    set pin [$iterm getBBox]
    set pin_x0 [expr {min($pin_x0, [$pin xMin])}]
    set pin_y0 [expr {min($pin_y0, [$pin yMin])}]
    set pin_y1 [expr {max($pin_y1, [$pin yMax])}]
  }

  # BLOCKAGES
  if {$pin_x0 < ([$box xMin] + [$box xMax]) / 2} {
    set edge [$box xMin]
    set m5_x0 [expr {$edge - $out}]
    set m5_x1 [expr {$edge + $in}]
    set m3_x0 $m5_x0
    set m3_x1 $edge
  } else {
    set edge [$box xMax]
    set m5_x0 [expr {$edge - $in}]
    set m5_x1 [expr {$edge + $out}]
    set m3_x0 $edge
    set m3_x1 $m5_x1
  }
  odb::dbObstruction_create $block $m5 $m5_x0 $pin_y0 $m5_x1 $pin_y1
  odb::dbObstruction_create $block $m3 $m3_x0 $pin_y0 $m3_x1 $pin_y1
  puts "[$inst getName]: M3 and M5 closed at the pin edge x = [ord::dbu_to_microns $edge] um"
}

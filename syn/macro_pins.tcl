# M5 KEEP-OUT OVER MACRO PIN EDGES
# The register-file macros have their M4 pins 0.024 um from their own power
# stripes. A via dropped onto such a pin, with its M4 enclosure and area patch,
# breaks M4 spacing to the stripe or the obstruction, so M5 is kept off the
# pin edge and each pin is reached by an M4 wire from outside the macro.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set margin [ord::microns_to_dbu 0.024]

foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMax]
  set right [$box xMin]
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] == "POWER" || [$iterm getSigType] == "GROUND" } {
      continue
    }
    set pin [$iterm getBBox]
    set left [expr { min($left, [$pin xMin]) }]
    set right [expr { max($right, [$pin xMax]) }]
  }
  if { $left < $right } {
    odb::dbObstruction_create $block $m5 [expr { $left - $margin }] [$box yMin] \
      [expr { $right + $margin }] [$box yMax]
  }
}

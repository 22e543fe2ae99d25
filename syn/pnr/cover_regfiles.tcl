# REGISTER FILE OBSTRUCTIONS
# The register file's LEF leaves M4 open for 0.1 um along both edges, where its
# supply rails end 0.024 um from the pins. The router then drops vias and metal
# patches there and shorts them to the rails. Each instance is covered on M4,
# as the RAM's LEF does, so that its pins are entered only from outside.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }
  set box [$inst getBBox]
  set region [list [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
  create_obstruction -region $region -layer M4 -inst [$inst getName]
}

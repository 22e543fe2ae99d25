# REGISTER FILE OBSTRUCTIONS
# The register file's LEF leaves M4 open for 0.1 um along both edges, where its
# supply rails end 0.024 um from the pins. The router then drops vias and metal
# patches there and shorts them to the rails. Each instance is covered on M4,
# as the RAM's LEF does, so that its pins are entered only from outside.
#
# The cover counts as a wire of minimum width. As wide metal it kept every
# other wire 0.072 um from the pin edge, where the rails need that distance
# only from their own ends 0.048 um further in, so the second M5 track outside
# the edge could not drop to M4 beside a pin. A via on the first track still
# lands 0.019 um inside the cover, and the router can leave such a short
# where a net runs along that track.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m4_width [expr {[[[ord::get_db_tech] findLayer M4] getWidth] / double($dbu)}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }
  set box [$inst getBBox]
  set region [list [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
  create_obstruction -region $region -layer M4 -inst [$inst getName] -effective_width $m4_width
}

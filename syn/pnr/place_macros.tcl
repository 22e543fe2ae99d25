# MACRO SPINE
# The macros stand in two columns back to back in the middle of the core, so
# the I/O pins keep all four die edges. Every macro has its pins on one long
# edge, on M4. The west column faces west in R0 and the east column east in
# MY, so each pin edge looks onto standard cells across the channel that
# MACRO_ROWS_HALO_X keeps free of rows, and only the back edges, with the
# register files' rails, face each other. No macro is mirrored about the x
# axis, which would put its pins half a track off the M4 grid.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# GEOMETRY (um)
# Macro origins lie on multiples of 2.16 um in y, a multiple of both the M4
# track pitch (0.048 um) and the row height (0.27 um). The west column's pin
# edge lies 0.004 um east of an M5 track, so no M5 track crosses a register
# file's pins and the router reaches each pin from the track just outside.
# Detailed routes of one global route with the edge on other offsets left
# violations at the pins: 2,154 after six rounds with the track through the
# pins' centres, 232 with it 0.004 um inside their outer ends and 88 with it
# 0.012 um outside them.
set spine_bottom 10.80
set spine_top 303.12
set register_file_edge 81.232  ;# pin edge of the west column
set ram_edge 108.736           ;# pin edge of the east column
set column_gap 2.16            ;# between macros of a column

# MACROS BY KIND
# Macros are found by master and sorted by hierarchical name, so an unrelated
# change of the netlist leaves every macro where it was. The table RAMs fill
# the east column. Further one-port macros take the free space at the top of
# the west column first, then of the east column. In the eight-channel build
# these are the two time-walk banks (256 x 32). The first fills the last 42 um
# of the west column exactly, so a taller macro there stops the script.
set register_files {}
set tables {}
set spares {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set master_name [$master getName]
  if {[string match fakeregfile_* $master_name]} {
    lappend register_files [$inst getName]
  } elseif {$master_name eq "fakeram7_128x64"} {
    lappend tables [$inst getName]
  } elseif {[string match fakeram7_* $master_name]} {
    lappend spares [$inst getName]
  } elseif {[$master isBlock]} {
    error "macro [$inst getName] ($master_name) has no place in the floorplan"
  }
}
set west [lsort -dictionary $register_files]
set east [lsort -dictionary $tables]
foreach name [lsort -dictionary $spares] {
  if {[llength $west] <= [llength $register_files]} {
    lappend west $name
  } else {
    lappend east $name
  }
}

# PLACEMENT
proc stack_column {names edge side orientation bottom top gap} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set y $bottom
  foreach name $names {
    set master [[$block findInst $name] getMaster]
    set width [expr {[$master getWidth] / double($dbu)}]
    set height [expr {[$master getHeight] / double($dbu)}]
    if {$y + $height > $top + 1e-6} {
      error "macro $name does not fit below the spine top at $top um"
    }
    if {$side eq "west"} {
      set x $edge
    } else {
      set x [expr {$edge - $width}]
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
    set y [expr {$y + $height + $gap}]
  }
}

stack_column $west $register_file_edge west R0 $spine_bottom $spine_top $column_gap
stack_column $east $ram_edge east MY $spine_bottom $spine_top $column_gap

# PIN CHECK
# Pins off the M4 tracks, or register file pins in another place against the
# M5 tracks than the one above, failed in detailed routing, so the step stops
# here instead.
set tech [ord::get_db_tech]
set m4_tracks [[$block findTrackGrid [$tech findLayer M4]] getGridY]
set m4_origin [lindex $m4_tracks 0]
set m4_step [expr {[lindex $m4_tracks 1] - $m4_origin}]
set m5_tracks [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set m5_origin [lindex $m5_tracks 0]
set m5_step [expr {[lindex $m5_tracks 1] - $m5_origin}]
set m5_offset [expr {round(0.004 * $dbu)}]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set macro_box [$inst getBBox]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin "[$inst getName]/[[$iterm getMTerm] getName]"
    set box [$iterm getBBox]
    set center [expr {([$box yMin] + [$box yMax]) / 2}]
    if {($center - $m4_origin) % $m4_step != 0} {
      error "pin $pin is off the M4 tracks at y [expr {$center / double($dbu)}] um"
    }
    if {![string match fakeregfile_* [$master getName]]} {
      continue
    }

    # Outer end of the pin and the distance to the next M5 track beyond it
    if {[$box xMin] == [$macro_box xMin]} {
      set outside [expr {([$box xMin] - $m5_origin) % $m5_step}]
    } else {
      set outside [expr {($m5_origin - [$box xMax]) % $m5_step}]
    }
    if {$outside != $m5_offset} {
      error "pin $pin lies [expr {$outside / double($dbu)}] um from the next M5 track,\
        not [expr {$m5_offset / double($dbu)}] um"
    }
  }
}

# =============================================================================
# pnr_core_macros.tcl : region and pool macros of the hierarchical core
# =============================================================================

# The regions keep their place in the core, double-column slice by column
# and row by row, and the pool stands to the right of them, centred.
set block    [ord::get_db_block]
set dbu      [$block getDbUnitsPerMicron]
set core     [$block getCoreArea]
# Macro origins sit on a grid of 0.576 um from the die origin, a common
# multiple of the M3 to M7 track pitches. The units have the core's tracks,
# so their pins then land on the core's tracks as well.
set step     [expr {round(0.576 * $dbu)}]
set slices   4
set rows     4

proc macro_of {name} {
  set inst [[ord::get_db_block] findInst $name]
  if {$inst eq "NULL"} {
    error "no macro $name in the core"
  }
  return $inst
}

proc snap {value step} {
  return [expr {($value / $step) * $step}]
}

set pool     [macro_of g_pool.u_pool]
# The database keeps the escaped brackets of the netlist names.
set first    [macro_of {g_region\[0\].u_region}]
set width    [[$first getMaster] getWidth]
set height   [[$first getMaster] getHeight]
set pool_w   [[$pool getMaster] getWidth]
set pool_h   [[$pool getMaster] getHeight]

# Even channels between the macros and at the core edges
set gap_x    [expr {([$core dx] - $slices * $width - $pool_w) / ($slices + 2)}]
set gap_y    [expr {([$core dy] - $rows * $height) / ($rows + 1)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
if {$gap_x < 2 * $halo_x * $dbu || $gap_y < 2 * $halo_y * $dbu || $pool_h > [$core dy]} {
  error "the macros of the core do not fit its core area with their halo"
}

# Regions
for {set region 0} {$region < $slices * $rows} {incr region} {
  set inst  [macro_of [format {g_region\[%d\].u_region} $region]]
  set slice [expr {$region / $rows}]
  set row   [expr {$region % $rows}]
  set x     [expr {[$core xMin] + $gap_x + $slice * ($width + $gap_x)}]
  set y     [expr {[$core yMin] + $gap_y + $row * ($height + $gap_y)}]
  $inst setOrient R0
  $inst setLocation [snap $x $step] [snap $y $step]
  $inst setPlacementStatus FIRM
}

# Pool
set x [expr {[$core xMin] + $gap_x + $slices * ($width + $gap_x)}]
set y [expr {[$core yMin] + ([$core dy] - $pool_h) / 2}]
$pool setOrient R0
$pool setLocation [snap $x $step] [snap $y $step]
$pool setPlacementStatus FIRM

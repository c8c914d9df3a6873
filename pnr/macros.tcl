# Macro fence of one unit

# Macros against the die edge leave the pins behind them too few tracks to get out, so in a unit with many pins
# the macros are placed inside a fence that keeps this many microns free along every edge of the core.
set fence_insets {
  qd_cport 40
}

if {![info exists ::env(PNR_UNIT)] || $::env(PNR_UNIT) eq ""} {
  error "macros.tcl: PNR_UNIT names no unit"
}
set unit $::env(PNR_UNIT)

# Set the fence from the core, which the floorplan has sized by then
if {[dict exists $fence_insets $unit]} {
  set inset [dict get $fence_insets $unit]
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set scale [$block getDbUnitsPerMicron]
  set lx [expr {double([$core xMin]) / $scale + $inset}]
  set ly [expr {double([$core yMin]) / $scale + $inset}]
  set ux [expr {double([$core xMax]) / $scale - $inset}]
  set uy [expr {double([$core yMax]) / $scale - $inset}]
  if {$ux <= $lx || $uy <= $ly} {
    error "macros.tcl: the core of $unit is too small for a fence $inset um inside it"
  }
  set ::env(RTLMP_FENCE_LX) $lx
  set ::env(RTLMP_FENCE_LY) $ly
  set ::env(RTLMP_FENCE_UX) $ux
  set ::env(RTLMP_FENCE_UY) $uy
  puts [format "macros.tcl: macros of %s inside %.1f %.1f %.1f %.1f um" $unit $lx $ly $ux $uy]
}

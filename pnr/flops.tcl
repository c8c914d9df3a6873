# Output flops beside their pins

# An output of the reg_out group has 200 ps from the clock to its pin, which a flop and its port buffer use up to
# within about 40 ps. A flop whose inputs come from all over a unit is pulled into the middle of it by placement, so
# the flops of the outputs below are moved next to their pins after global placement, and detailed placement
# legalizes them. Their inputs have most of the period.
set pin_flops {
  qd_cport {cp_lsm_idle}
}

# Distance from the pin into the core, in microns
set pin_flop_inset 4.0

if {![info exists ::env(PNR_UNIT)] || $::env(PNR_UNIT) eq ""} {
  error "flops.tcl: PNR_UNIT names no unit"
}
set unit $::env(PNR_UNIT)

# Follow a net back through buffers and inverters to the cell that drives it, collecting the cells on the way
proc flop_chain {net} {
  set chain {}
  while {$net ne "NULL"} {
    set driver ""
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set driver $iterm
        break
      }
    }
    if {$driver eq ""} {
      return {}
    }
    set inst [$driver getInst]
    set master [$inst getMaster]
    lappend chain $inst
    if {[$master isSequential]} {
      return $chain
    }
    if {![regexp {^(BUF|INV|HB)} [$master getName]]} {
      return {}
    }
    set input ""
    foreach iterm [$inst getITerms] {
      if {[$iterm isInputSignal]} {
        set input [$iterm getNet]
        break
      }
    }
    if {$input eq ""} {
      return {}
    }
    set net $input
  }
  return {}
}

# Move the flop of each listed output, and the buffers after it, beside the pin. A port that is missing or not
# driven by a flop through buffers stops the run.
if {[dict exists $pin_flops $unit]} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set inset [expr {round($pin_flop_inset * $dbu)}]
  set core [$block getCoreArea]
  foreach name [dict get $pin_flops $unit] {
    set bterm [$block findBTerm $name]
    if {$bterm eq "NULL"} {
      error "flops.tcl: $unit has no port $name"
    }
    set chain [flop_chain [$bterm getNet]]
    if {[llength $chain] == 0} {
      error "flops.tcl: $unit drives $name from no flop through buffers"
    }
    set box [$bterm getBBox]
    set x [expr {([$box xMin] + [$box xMax]) / 2}]
    set y [expr {([$box yMin] + [$box yMax]) / 2}]
    set x [expr {min(max($x, [$core xMin] + $inset), [$core xMax] - $inset)}]
    set y [expr {min(max($y, [$core yMin] + $inset), [$core yMax] - $inset)}]
    foreach inst $chain {
      set from [$inst getLocation]
      $inst setLocation $x $y
      $inst setPlacementStatus PLACED
      puts [format "flops.tcl: %s %s moved from (%.1f %.1f) to (%.1f %.1f) beside %s" $unit [$inst getName] \
        [expr {[lindex $from 0] / double($dbu)}] [expr {[lindex $from 1] / double($dbu)}] \
        [expr {$x / double($dbu)}] [expr {$y / double($dbu)}] $name]
    }
  }
}

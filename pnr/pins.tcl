# Pin groups of one unit

# A path from an input port to an output port of a unit has only what its two budgets leave inside the unit, so
# its pins are placed side by side and its gates between them. The coherent port gates its data queue's valid bits
# toward the packer by the tag checker's pass flags, with 150 ps between the two ports.
set pin_groups {
  qd_cport {
    {mc_rdat_pass cp_pk_valid[12] cp_pk_valid[13] cp_pk_valid[14] cp_pk_valid[15]}
  }
}

if {![info exists ::env(PNR_UNIT)] || $::env(PNR_UNIT) eq ""} {
  error "pins.tcl: PNR_UNIT names no unit"
}
set unit $::env(PNR_UNIT)

# Group the pins of each path. A name that matches no port stops the run.
if {[dict exists $pin_groups $unit]} {
  foreach group [dict get $pin_groups $unit] {
    set names {}
    foreach name $group {
      set matched [get_ports -quiet $name]
      if {[llength $matched] == 0} {
        set matched [get_ports -quiet "${name}\[*\]"]
      }
      if {[llength $matched] == 0} {
        error "pins.tcl: $unit has no port $name"
      }
      foreach port $matched {
        lappend names [get_full_name $port]
      }
    }
    puts "pins.tcl: $unit keeps [llength $names] pins together: $names"
    set_io_pin_constraint -group -order -pin_names $names
  }
}

# Sign-off figures of a routed unit

set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_path w]

# Count the signal nets and those with wires
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $signoff "nets $signal_nets"
puts $signoff "routed $routed_nets"

# Check the wires for opens
puts $signoff "wiring_faults [check_wiring]"

# Take the worst slack of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set slack [worst_slack $delay -corner $corner]
    puts $signoff [format "corner %s %s %.3f" $corner $check $slack]
  }
}

close $signoff
puts "signoff: wrote $signoff_path"

# Joined timing of the routed units

# Take a setting from the environment
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "sta: $name is not set"
  }
  return $default
}

set corner      [setting STA_CORNER]
set libraries   [setting STA_LIBS]
set top         [setting STA_TOP]
set top_netlist [setting STA_TOP_NETLIST]
set sdc_file    [setting STA_SDC]
set units       [setting STA_UNITS]
set results     [setting STA_RESULTS]
set clock_pin   [setting STA_CLOCK_PIN clk]
set uncertainty [setting STA_UNCERTAINTY]
set path_count  [setting STA_PATHS 20]
set out_dir     [setting STA_OUT]

file mkdir $out_dir
set summary [open $out_dir/summary.txt w]
puts $summary "corner $corner"

# Read one corner a run, because each unit's clock delay differs between corners
puts "sta: $corner: reading the libraries"
define_corners $corner
foreach library $libraries {
  read_liberty $library
}

# Read the top level and the routed units
puts "sta: $corner: reading the top level and [llength $units] routed units"
read_verilog $top_netlist
foreach unit $units {
  read_verilog [string map [list % $unit] $results]/6_final.v
}
link_design $top

# Find the one instance of each unit
array set instance_of {}
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {$module in $units} {
    lappend instance_of($module) [get_full_name $cell]
  }
}
foreach unit $units {
  if {![info exists instance_of($unit)] || [llength $instance_of($unit)] != 1} {
    error "sta: $top must hold exactly one instance of $unit"
  }
  set instance_of($unit) [lindex $instance_of($unit) 0]
  set unit_of($instance_of($unit)) $unit
}

# Check that each unit is linked and that something outside drives every one of its inputs
# A port that the top level names and the unit lacks, or a bus cut short, leaves an input that nothing drives.
# Outputs that nothing outside reads are counted: synthesis of the top level leaves out the reads of an output that
# the unit's RTL holds constant.
foreach unit $units {
  set instance $instance_of($unit)
  if {![get_property [get_cells $instance] is_hierarchical]} {
    error "sta: $instance is an empty box, because no netlist defines $unit"
  }
  set cells [llength [get_cells $instance/*]]
  set pins [get_pins $instance/*]
  set undriven {}
  set unread 0
  foreach pin $pins {
    set net [get_property $pin net]
    set driven 0
    set read 0
    if {$net ne ""} {
      foreach port [get_ports -quiet -of_objects $net] {
        if {[get_property $port direction] eq "input"} {
          set driven 1
        } else {
          set read 1
        }
      }
      foreach other [get_pins -quiet -of_objects $net] {
        if {[string match $instance/* [get_full_name $other]]} {
          continue
        }
        switch [get_property $other direction] {
          input { set read 1 }
          output { set driven 1 }
          default {
            set read 1
            set driven 1
          }
        }
      }
    }
    switch [get_property $pin direction] {
      input {
        if {!$driven} {
          lappend undriven [get_full_name $pin]
        }
      }
      output {
        if {!$read} {
          incr unread
        }
      }
    }
  }
  if {[llength $undriven] > 0} {
    error "sta: nothing drives [llength $undriven] inputs of $instance, first [lindex $undriven 0]"
  }
  puts $summary "link $unit $instance cells $cells pins [llength $pins] unread $unread"
}
puts "sta: $corner: every input of the units is driven"

# Read each unit's parasitics under its instance
# The wires between units, and those of the top level's own cells, have no parasitics.
foreach unit $units {
  read_spef -path $instance_of($unit) [string map [list % $unit] $results]/6_final.spef
}

# Read the whole-design constraints, with the clock at the top-level port
read_sdc $sdc_file
set port_clocks [get_clocks *]
if {[llength $port_clocks] == 0} {
  error "sta: $sdc_file defines no clock"
}
set period [get_property [lindex $port_clocks 0] period]

# Give every unit a clock of its own at its clock pin, named after the unit
# The top level holds no registers of its own. Any that it gains get a clock named after the top at their clock pins.
set parts {}
foreach unit $units {
  set pin [get_pins -quiet $instance_of($unit)/$clock_pin]
  if {[llength $pin] == 0} {
    error "sta: $instance_of($unit) has no pin $clock_pin"
  }
  create_clock -name $unit -period $period $pin
  lappend parts $unit
}
set top_clock_pins {}
foreach pin [all_registers -clock_pins] {
  set first [lindex [split [get_full_name $pin] /] 0]
  if {![info exists unit_of($first)]} {
    lappend top_clock_pins $pin
  }
}
if {[llength $top_clock_pins] > 0} {
  create_clock -name $top -period $period $top_clock_pins
  lappend parts $top
}
set_propagated_clock [all_clocks]

# Put the paths between parts into one group, with the uncertainty between units
foreach part $parts {
  set others [lsearch -all -inline -not -exact $parts $part]
  group_path -name between -from [get_clocks $part] -to [get_clocks $others]
  foreach other $others {
    set_clock_uncertainty -from [get_clocks $part] -to [get_clocks $other] $uncertainty
  }
}

# Measure each part's insertion delay, the median arrival at its register and macro clock pins
# A clock pin that only data reaches has an arrival too, so it must also carry a clock.
puts "sta: $corner: measuring the insertion delays"
array set arrivals {}
set unclocked 0
foreach pin [all_registers -clock_pins] {
  set first [lindex [split [get_full_name $pin] /] 0]
  set part [expr {[info exists unit_of($first)] ? $unit_of($first) : $top}]
  set arrival [get_property $pin arrival_max_rise]
  if {[llength [get_property $pin clocks]] == 0 || ![string is double -strict $arrival] || abs($arrival) > 1e6} {
    incr unclocked
    continue
  }
  lappend arrivals($part) $arrival
}
if {$unclocked > 0} {
  error "sta: $unclocked register clock pins see no clock"
}

proc median {values} {
  set sorted [lsort -real $values]
  set count [llength $sorted]
  set middle [expr {$count / 2}]
  if {$count % 2} {
    return [lindex $sorted $middle]
  }
  return [expr {([lindex $sorted [expr {$middle - 1}]] + [lindex $sorted $middle]) / 2.0}]
}

set latest 0.0
foreach part $parts {
  if {![info exists arrivals($part)]} {
    error "sta: $part has no register clock pin"
  }
  set insertion($part) [median $arrivals($part)]
  set mean($part) [expr {[tcl::mathop::+ {*}$arrivals($part)] / [llength $arrivals($part)]}]
  set latest [expr {max($latest, $insertion($part))}]
}

# Delay the clock of each part so that its median sink meets the latest part's
# The port delays count from the same arrival, as in the unit constraints.
foreach part $parts {
  set delay [expr {$latest - $insertion($part)}]
  set_clock_latency -source $delay [get_clocks $part]
  puts $summary [format "clock %s sinks %d insertion %.1f mean %.1f delay %.1f" $part [llength $arrivals($part)] \
    $insertion($part) $mean($part) $delay]
}
foreach clock $port_clocks {
  set_clock_latency -source $latest $clock
}
puts $summary [format "ports delay %.1f" $latest]
puts $summary [format "uncertainty %.1f" $uncertainty]

# Name the part that holds a pin
proc part_of {pin} {
  global unit_of top
  set first [lindex [split [get_full_name $pin] /] 0]
  if {[info exists unit_of($first)]} {
    return $unit_of($first)
  }
  if {[llength [get_ports -quiet [get_full_name $pin]]] > 0} {
    return port
  }
  return $top
}

# Write the worst path between parts and of the whole design, for each check
puts "sta: $corner: timing"
foreach {check delay} {setup max hold min} {
  foreach {scope group} {between {-path_group between} all {}} {
    set ends [find_timing_paths -path_delay $delay -group_path_count 1 -sort_by_slack {*}$group]
    if {[llength $ends] == 0} {
      error "sta: no $check path $scope"
    }
    set worst [lindex $ends 0]
    set start [get_property $worst startpoint]
    set end [get_property $worst endpoint]
    set failing($scope) [find_timing_paths -path_delay $delay -slack_max 0 -group_path_count 1000000 \
      -endpoint_path_count 1 {*}$group]
    puts $summary [format "slack %s %s %.1f failing %d %s %s %s %s" $check $scope [get_property $worst slack] \
      [llength $failing($scope)] [part_of $start] [part_of $end] [get_full_name $start] [get_full_name $end]]
  }

  # Count the failing endpoints by the parts that launch and capture their worst paths
  array unset pair_count
  array unset pair_worst
  foreach path_end $failing(all) {
    set pair "[part_of [get_property $path_end startpoint]] [part_of [get_property $path_end endpoint]]"
    set slack [get_property $path_end slack]
    incr pair_count($pair)
    if {![info exists pair_worst($pair)] || $slack < $pair_worst($pair)} {
      set pair_worst($pair) $slack
    }
  }
  foreach pair [lsort [array names pair_count]] {
    puts $summary [format "failing %s %s %d %.1f" $check $pair $pair_count($pair) $pair_worst($pair)]
  }

  report_checks -path_delay $delay -path_group between -group_path_count $path_count \
    -format full_clock_expanded -fields {slew cap} -digits 1 > $out_dir/${check}_between.rpt
  report_checks -path_delay $delay -group_path_count 1 -format full_clock_expanded -fields {slew cap} \
    -digits 1 > $out_dir/${check}_groups.rpt
}
close $summary
puts "sta: $corner: wrote $out_dir"

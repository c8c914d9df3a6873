# Synthesis and timing of one top

# Take a setting from the environment
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# Settings
set top         [setting SYNTH_TOP]
set file_list   [setting SYNTH_FILE_LIST]
set sdc_file    [setting SYNTH_SDC]
set out_dir     [setting SYNTH_OUT]
set cell_libs   [setting SYNTH_CELL_LIBS]
set macro_libs  [setting SYNTH_MACRO_LIBS none]
set dont_use    [setting SYNTH_DONT_USE none]
set threads     [setting SYNTH_THREADS 1]
set effort      [setting SYNTH_EFFORT medium]
set parameters  [setting SYNTH_PARAMS none]
set stages_dir  [setting SYNTH_STAGES none]
set blackboxes  [setting SYNTH_BLACKBOXES none]
set separator   "."

# Read the cells first, since the first library sets the time unit (ps)
foreach lib $cell_libs {
  read_liberty $lib
}
if {$macro_libs ne "none"} {
  foreach lib $macro_libs {
    read_liberty $lib
  }
}
if {$dont_use ne "none"} {
  set_dont_use $dont_use
}
set_thread_count $threads

# Split a flat file list into sources, include folders and defines
proc read_file_list {path sources_var includes_var defines_var} {
  upvar $sources_var sources $includes_var includes $defines_var defines
  set channel [open $path r]
  set words [regexp -all -inline {\S+} [read $channel]]
  close $channel
  set pending ""
  foreach word $words {
    if {$pending eq "-I"} {
      lappend includes $word
    } elseif {$pending eq "-D"} {
      lappend defines $word
    } elseif {$word eq "-I" || $word eq "-D"} {
      set pending $word
      continue
    } elseif {[string match +incdir+* $word]} {
      lappend includes {*}[lsearch -all -inline -not [lrange [split $word +] 2 end] ""]
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lsearch -all -inline -not [lrange [split $word +] 2 end] ""]
    } elseif {[string match -I* $word]} {
      lappend includes [string range $word 2 end]
    } elseif {[string match -D* $word]} {
      lappend defines [string range $word 2 end]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: $path: option $word is not understood"
    } else {
      lappend sources $word
    }
    set pending ""
  }
}

# Read the design
set sources {}
set includes {}
set defines {}
read_file_list $file_list sources includes defines
set rtl_options [list -top $top -define SYNTHESIS]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach define $defines {
  lappend rtl_options -define $define
}
if {$parameters ne "none"} {
  foreach parameter $parameters {
    lappend rtl_options -parameter $parameter
  }
}
if {$blackboxes ne "none"} {
  foreach module $blackboxes {
    lappend rtl_options -blackbox $module
  }
}
read_rtl {*}$rtl_options {*}$sources
set_flatten_separator $separator

# Registers keep their polarity so the equivalence check can pair them
set_design_rules -same_polarity

read_sdc $sdc_file

# Let synthesis buffer a signal that reaches this many data pins of registers and macros, instead of leaving the
# tree to layout. Zero keeps the default.
set pin_trees [setting SYNTH_PIN_TREES 0]
set figures {}
if {$pin_trees > 0} {
  lappend figures pin_trees $pin_trees
}

# Aim at a share of the period by the estimate of the layout. One keeps the default.
set aim [setting SYNTH_AIM 1]
if {$aim != 1} {
  lappend figures aim $aim
}
if {[llength $figures] > 0} {
  set_layout_estimate -figures $figures
}

# Keep the inner stages for the equivalence check when asked
if {$stages_dir eq "none"} {
  synthesize -effort $effort
} else {
  synthesize -effort $effort -stages $stages_dir
}

# Write the netlist and the reports
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt

# Group the endpoints by unit and keep the worst of each
proc unit_of {name separator} {
  set parts [split $name $separator]
  if {[llength $parts] < 2} {
    return "(top)"
  }
  return [lindex $parts 0]
}

proc keep_worst {unit endpoint} {
  global unit_slack unit_endpoint
  set slack [get_property $endpoint slack_max]
  if {$slack >= 1e29} {
    return
  }
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
    set unit_endpoint($unit) $endpoint
  }
}

array set unit_slack {}
array set unit_endpoint {}
foreach pin [all_registers -data_pins] {
  keep_worst [unit_of [get_full_name $pin] $separator] $pin
}
foreach port [all_outputs] {
  keep_worst "(outputs)" $port
}

# List every register endpoint within the margin of the clock, a line a register with its bit count
set near_margin [setting SYNTH_NEAR_MARGIN 100]
array set near_slack {}
array set near_bits {}
foreach pin [all_registers -data_pins] {
  set slack [get_property $pin slack_max]
  if {$slack >= $near_margin} {
    continue
  }
  set register [regsub -all {\[[0-9]+\]} [regsub {\$_.*$} [get_full_name $pin] ""] ""]
  if {![info exists near_slack($register)] || $slack < $near_slack($register)} {
    set near_slack($register) $slack
  }
  incr near_bits($register)
}
set near [open $out_dir/near.rpt w]
puts $near [format "%12s %6s  %s" "slack (ps)" bits register]
foreach register [lsort [array names near_slack]] {
  puts $near [format "%12.1f %6d  %s" $near_slack($register) $near_bits($register) $register]
}
close $near

# Report the worst path into each unit
set unit_report $out_dir/units.rpt
set summary [open $unit_report w]
puts $summary [format "%-24s %12s  %s" unit "slack (ps)" endpoint]
foreach unit [lsort [array names unit_slack]] {
  puts $summary [format "%-24s %12.1f  %s" $unit $unit_slack($unit) [get_full_name $unit_endpoint($unit)]]
}
close $summary
foreach unit [lsort [array names unit_slack]] {
  set safe [regsub -all {[^A-Za-z0-9_]} $unit ""]
  report_checks -to $unit_endpoint($unit) > $out_dir/unit_$safe.rpt
}

# Print the summary
puts "synth: worst slack [format %.1f [worst_slack -max]] ps, total negative slack [format %.1f [total_negative_slack -max]] ps"
puts "synth: worst path into each unit"
set summary [open $unit_report r]
puts -nonewline [read $summary]
close $summary

# Synthesis and timing of one top, run by the synth target of tools.mk

set top ""
set filelist ""
set sdc ""
set out ""
set threads 1
set goal balanced
set path_count 10
set libs {}
set lefs {}
set defines {}
set resets {}
set stages ""

foreach {option value} $argv {
  switch -- $option {
    -top { set top $value }
    -filelist { set filelist $value }
    -sdc { set sdc $value }
    -out { set out $value }
    -threads { set threads $value }
    -paths { set path_count $value }
    -goal { set goal $value }
    -lib { lappend libs $value }
    -lef { lappend lefs $value }
    -define { lappend defines $value }
    -reset { lappend resets $value }
    -stages { set stages $value }
    default {
      puts stderr "synth: unknown option $option"
      exit 2
    }
  }
}
foreach {name value} [list top $top filelist $filelist sdc $sdc out $out lib $libs lef $lefs] {
  if {$value eq ""} {
    puts stderr "synth: -$name is missing"
    exit 2
  }
}

# file list
# Only source paths, +incdir+ and comments are read, which is all the project's lists use.
set sources {}
set includes {}
set handle [open $filelist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
    foreach folder [split [string trimright $folders +] +] {
      lappend includes $folder
    }
  } elseif {[string match {[-+]*} $line]} {
    puts stderr "synth: $filelist: unsupported entry '$line'"
    exit 2
  } else {
    lappend sources $line
  }
}
close $handle

# libraries
# The first Liberty file sets the units, so the standard cells come before the macros.
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
read_lef $lefs

# design
set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options $sources
if {[llength $resets] > 0} {
  set_reset_inputs $resets
}

# Registers keep the polarity of the text, so the equivalence check can pair them by name.
set_design_rules -same_polarity

read_sdc $sdc

# The inner stages only guide the equivalence checker and leave the netlist as it is.
set synth_options [list -goal $goal]
if {$stages ne ""} {
  file delete -force $stages
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options
write_netlist $out/$top.v

# whole-design reports
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# per-clock reports
# The clock crossings are timed by set_max_delay, so the paths that a clock captures from the
# other clocks go to a report of their own. The failing report holds every path to the clock.
set handle [open $out/clocks.txt w]
foreach clock [all_clocks] {
  set name [get_name $clock]
  set others {}
  foreach other [all_clocks] {
    if {[get_name $other] ne $name} {
      lappend others $other
    }
  }
  puts $handle "$name [get_property $clock period]"
  report_checks -from $clock -to $clock -group_count $path_count > $out/paths_$name.rpt
  report_checks -from $others -to $clock -group_count $path_count > $out/crossings_$name.rpt
  report_checks -to $clock -group_count 1000000 -slack_max 0 -format end > $out/failing_$name.rpt
}
close $handle

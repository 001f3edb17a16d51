# Synthesis and timing of one build with gatesyn

proc usage {message} {
  puts stderr "synth.tcl: $message"
  exit 2
}

# Arguments
set top ""
set file_list ""
set sdc ""
set out ""
set threads 1
set params {}
set libs {}
set dont_use {}
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option]
  if {[llength $words] == 0} {
    usage "$option needs a value"
  }
  set words [lassign $words value]
  switch -- $option {
    -top {set top $value}
    -list {set file_list $value}
    -sdc {set sdc $value}
    -out {set out $value}
    -threads {set threads $value}
    -param {lappend params $value}
    -lib {lappend libs $value}
    -dont_use {lappend dont_use $value}
    default {usage "unknown option $option"}
  }
}
foreach {name value} [list -top $top -list $file_list -sdc $sdc -out $out] {
  if {$value eq ""} {
    usage "$name is missing"
  }
}
if {[llength $libs] == 0} {
  usage "no -lib given"
}

# File lists, with -F relative to the list and -f to the working folder.
# Returns the source files and the -G parameters in the order met.
proc expand_list {path} {
  if {![file isfile $path]} {
    error "missing file list: $path"
  }
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  set params {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lassign [expand_list [file join $base $nested]] more_files more_params
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lassign [expand_list $nested] more_files more_params
    } elseif {[regexp {^-G\s*(\S+=\S+)$} $line -> param]} {
      set more_files {}
      set more_params [list $param]
    } elseif {[regexp {^[-+]} $line]} {
      error "$path: option not handled: $line"
    } else {
      set source [file join $base $line]
      if {![file isfile $source]} {
        error "$path: missing $source"
      }
      set more_files [list $source]
      set more_params {}
    }
    lappend files {*}$more_files
    lappend params {*}$more_params
  }
  return [list $files $params]
}

lassign [expand_list $file_list] sources list_params

# Libraries and settings. The first library sets the time unit, so the
# caller lists the standard cells ahead of the macros.
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Registers keep the polarity of the source, so that the equivalence
# checker can pair them.
set_design_rules -same_polarity

# Buffer trees on nets that reach four or more register or macro data pins
# are built here rather than left to layout. Without them the timing report
# shows the bare fan-out of such nets (a read address reaches 64 register
# files) and hides the real paths behind them.
set_layout_estimate -figures {pin_trees 4}

# Sources, parameters of the command line after those of the list
set read_options [list -top $top]
foreach param [concat $list_params $params] {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options $sources
link_design $top

read_sdc $sdc

synthesize

# Results
file mkdir $out
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cell_usage.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 -format end > $out/worst_endpoints.txt
report_checks -path_count 10 > $out/worst_paths.txt
report_check_types > $out/design_rules.txt

# Summary: standard cells and macros counted apart
set standard_cells 0
set macro_cells 0
array set macro_count {}
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macro_cells
    set kind [get_property $cell ref_name]
    if {[info exists macro_count($kind)]} {
      incr macro_count($kind)
    } else {
      set macro_count($kind) 1
    }
  } else {
    incr standard_cells
  }
}
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}
set slack [worst_slack -max]

# Registers by unit, from the instance path of each flip-flop
array set unit_registers {}
foreach register [all_registers -cells] {
  set unit [lindex [split [get_full_name $register] .] 0]
  if {![string match u_* $unit]} {
    set unit top
  }
  if {[info exists unit_registers($unit)]} {
    incr unit_registers($unit)
  } else {
    set unit_registers($unit) 1
  }
}

# Worst endpoints inside each unit: its registers and macros. Logic cells
# lose their unit in the flat netlist, so cells are not counted by unit.
array set unit_ends {}
foreach register [all_registers -cells] {
  set unit [lindex [split [get_full_name $register] .] 0]
  if {[string match u_* $unit]} {
    lappend unit_ends($unit) $register
  }
}
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    set unit [lindex [split [get_full_name $cell] .] 0]
    if {[string match u_* $unit]} {
      lappend unit_ends($unit) $cell
    }
  }
}
foreach unit [lsort [array names unit_ends]] {
  report_checks -path_count 5 -format end -to $unit_ends($unit) > $out/endpoints_$unit.txt
  report_checks -path_count 1 -to $unit_ends($unit) > $out/path_$unit.txt
}

set channel [open $out/summary.txt w]
puts $channel "top $top"
puts $channel "parameters [concat $list_params $params]"
puts $channel "standard_cells $standard_cells"
puts $channel "macro_cells $macro_cells"
foreach kind [lsort [array names macro_count]] {
  puts $channel "macro $kind $macro_count($kind)"
}
puts $channel "cells [expr {$standard_cells + $macro_cells}]"
puts $channel [format "area_um2 %.1f" $area]
puts $channel [format "worst_setup_slack_ps %.1f" $slack]
foreach unit [lsort [array names unit_registers]] {
  puts $channel "registers $unit $unit_registers($unit)"
}
close $channel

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
set stages ""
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
    -stages {set stages $value}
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

# Inner stages guide the equivalence checker and leave the netlist as it is
if {$stages eq ""} {
  synthesize
} else {
  file mkdir $stages
  synthesize -stages $stages
}

# Results
file mkdir $out
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cell_usage.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 -format end > $out/worst_endpoints.txt
report_checks -path_count 10 > $out/worst_paths.txt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_count 4 \
  > $out/register_paths.txt
report_check_types > $out/design_rules.txt

# Unit of a register or pin, from its instance path. The cell allocators
# and the front ends of the banks are counted apart from the rest of
# u_banks. The unit table applies the same rule to every cell.
proc unit_of {name} {
  if {[regexp {^u_banks[./]g_bank\[[0-9]+\][./](u_allocator|u_frontend)[./]} $name -> part]} {
    return "u_banks/$part"
  }
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  }
  return top
}

# Summary: standard cells and macros counted apart
set standard_cells 0
set macro_cells 0
set area 0.0
array set macro_count {}
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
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
set slack [worst_slack -max]

# Flip-flops by unit, as the register query also returns the macros
set registers 0
array set unit_registers {}
foreach register [all_registers -cells] {
  if {[get_property $register is_macro]} {
    continue
  }
  incr registers
  set unit [unit_of [get_full_name $register]]
  if {[info exists unit_registers($unit)]} {
    incr unit_registers($unit)
  } else {
    set unit_registers($unit) 1
  }
}

# Worst setup slack of the register and macro data pins of each unit, so
# that a path counts in the unit where it ends. Untimed pins read 1e30.
array set unit_slack {}
array set unit_pin {}
set failing {}
foreach pin [all_registers -data_pins] {
  set pin_slack [get_property $pin slack_max]
  if {$pin_slack >= 1e29} {
    continue
  }
  set unit [unit_of [get_full_name $pin]]
  if {$pin_slack < 0} {
    lappend failing [list $unit $pin_slack [get_full_name $pin] $pin]
  }
  if {![info exists unit_slack($unit)] || $pin_slack < $unit_slack($unit)} {
    set unit_slack($unit) $pin_slack
    set unit_pin($unit) $pin
  }
}

# Every failing data pin, by slack, and the paths of the five worst in each unit
set channel [open $out/unit_failing.txt w]
foreach entry [lsort -index 1 -real $failing] {
  puts $channel [format "%s %.1f %s" {*}[lrange $entry 0 2]]
}
close $channel
close [open $out/unit_failing_paths.txt w]
array set unit_reported {}
foreach entry [lsort -index 1 -real $failing] {
  set unit [lindex $entry 0]
  if {![info exists unit_reported($unit)]} {
    set unit_reported($unit) 0
  }
  if {[incr unit_reported($unit)] > 5} {
    continue
  }
  report_checks -to [lindex $entry 3] >> $out/unit_failing_paths.txt
}

# The worst path into each unit in full
close [open $out/unit_paths.txt w]
foreach unit [lsort [array names unit_pin]] {
  set channel [open $out/unit_paths.txt a]
  puts $channel "Unit $unit"
  close $channel
  report_checks -to $unit_pin($unit) >> $out/unit_paths.txt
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
puts $channel "registers $registers"
puts $channel [format "area_um2 %.1f" $area]
puts $channel [format "worst_setup_slack_ps %.1f" $slack]
foreach unit [lsort [array names unit_registers]] {
  puts $channel "unit_registers $unit $unit_registers($unit)"
}
foreach unit [lsort [array names unit_slack]] {
  puts $channel [format "unit_slack_ps %s %.1f" $unit $unit_slack($unit)]
}
close $channel

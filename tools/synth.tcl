proc fail {text} {
  puts stderr "synth.tcl: $text"
  exit 1
}

# arguments
set top ""
set libs {}
set lefs {}
set sdc ""
set defines {}
set threads 1
set require_estimate 0
set netlist ""
set lists {}
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option]
  if {[llength $words] == 0} {
    fail "option $option has no value"
  }
  set words [lassign $words value]
  switch -- $option {
    -top {set top $value}
    -lib {lappend libs $value}
    -lef {lappend lefs $value}
    -sdc {set sdc $value}
    -define {lappend defines $value}
    -threads {set threads $value}
    -require_estimate {set require_estimate $value}
    -o {set netlist $value}
    -f {lappend lists $value}
    default {fail "unknown option $option"}
  }
}
foreach {name value} [list -top $top -lib $libs -sdc $sdc -o $netlist -f $lists] {
  if {$value eq ""} {
    fail "missing $name"
  }
}

# file lists: sources, +define+ and nested -f
proc read_list {path} {
  global defines
  if {![file readable $path]} {
    fail "cannot read file list $path"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set sources {}
  set nested 0
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line "" line
    foreach word $line {
      if {$nested} {
        lappend sources {*}[read_list $word]
        set nested 0
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[string match "+define+*" $word]} {
        foreach name [split [string range $word 8 end] "+"] {
          if {$name ne ""} {
            lappend defines $name
          }
        }
      } elseif {[string index $word 0] in {- +}} {
        fail "$path: option $word is not understood"
      } else {
        lappend sources $word
      }
    }
  }
  return $sources
}

set sources {}
foreach list $lists {
  lappend sources {*}[read_list $list]
}

# libraries and design
foreach lib $libs {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}
set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options $sources
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

synthesize
write_netlist $netlist

# timing reports
set folder [file dirname $netlist]
set estimate_file [file join $folder estimate.rpt]
set paths_file [file join $folder timing_paths.rpt]
set summary_file [file join $folder timing.rpt]
set results_file [file join $folder results.rpt]

# cells and area
report_results > $results_file
set channel [open $results_file r]
set results_text [read $channel]
close $channel
array set results {}
foreach name {cells registers area} {
  if {![regexp -line "^$name (\\S+)\$" $results_text -> value] || ![string is double -strict $value]} {
    fail "no $name figure in $results_file"
  }
  set results($name) $value
}

report_estimate -path_count 4 > $estimate_file
if {![file exists $estimate_file] || [file size $estimate_file] == 0} {
  fail "the layout estimate report is empty"
}

# top-level port names; a pin name without a slash that is not one of these belongs to a
# module built apart, whose paths end at its own boundary and are left to the whole-design figure
array set top_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set top_ports([get_full_name $port]) 1
}

proc is_port {name} {
  return [expr {[string first "/" $name] < 0}]
}

proc is_top_port {name} {
  global top_ports
  return [info exists top_ports($name)]
}

# paths of the estimate, sorted by kind
set channel [open $estimate_file r]
set estimate_text [read $channel]
close $channel
array set worst {}
foreach line [split $estimate_text "\n"] {
  if {![string match "Path from *" $line]} {
    continue
  }
  set pattern {^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, is needed at \S+, slack (-?[0-9.]+)$}
  if {![regexp $pattern $line -> start end slack]} {
    fail "cannot parse the estimate line: $line"
  }
  if {([is_port $start] && ![is_top_port $start]) || ([is_port $end] && ![is_top_port $end])} {
    continue
  }
  set kind [expr {[is_port $start] ? "input" : "register"}]
  append kind [expr {[is_port $end] ? "_output" : "_register"}]
  if {![info exists worst($kind)] || $slack < [lindex $worst($kind) 2]} {
    set worst($kind) [list $start $end $slack]
  }
}

# the same kinds at an ideal clock
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set register_starts [all_registers -clock_pins]
set register_ends [all_registers -data_pins]
set groups [list \
  register_register $register_starts $register_ends \
  input_register $inputs $register_ends \
  register_output $register_starts $outputs \
  input_output $inputs $outputs]

file delete $paths_file
array set ideal {}
foreach {kind from to} $groups {
  set end_file [file join $folder timing_$kind.end]
  report_checks -from $from -to $to -format end > $end_file
  report_checks -from $from -to $to >> $paths_file
  set channel [open $end_file r]
  set text [string trim [read $channel]]
  close $channel
  file delete $end_file
  if {$text eq "no path is found"} {
    continue
  }
  set pattern {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$}
  if {![regexp $pattern $text -> end slack start]} {
    fail "cannot parse the $kind timing line: $text"
  }
  set ideal($kind) [list $start $end $slack]
}

# the latest register-to-register endpoints at an ideal clock, one line each
set ends_file [file join $folder timing_ends.rpt]
report_checks -from $register_starts -to $register_ends -format end -group_count 40 > $ends_file
if {![file exists $ends_file] || [file size $ends_file] == 0} {
  fail "the endpoint report is empty"
}

# outputs whose fan-in reaches an input port in the same cycle
set crossing {}
foreach port $outputs {
  set sources {}
  foreach start [get_fanin -to $port -startpoints_only] {
    set name [get_full_name $start]
    if {[is_port $name] && [get_property $start direction] eq "input"} {
      lappend sources $name
    }
  }
  if {[llength $sources] > 0} {
    lappend crossing "[get_full_name $port] from [join [lsort -dictionary $sources] {, }]"
  }
}

# summary
set clock [lindex [all_clocks] 0]
set period [get_property $clock period]
set channel [open $summary_file w]
puts $channel "Timing of $top at the slow corner, clock [get_full_name $clock], period $period ns"
puts $channel "Slack is given by the layout estimate of synthesis and, second, at an ideal clock."
puts $channel "$results(cells) cells, $results(registers) of them registers, area $results(area) um2"
set titles {
  register_register "register to register"
  input_register "input to register"
  register_output "register to output"
  input_output "input to output"
}
# The layout estimate leaves out the register-to-register paths of some units that report_checks
# times, so a kind missing from the estimate fails only a run with -require_estimate 1 (the block).
# A kind that report_checks has no path of is written with its "no path is found".
foreach {kind title} $titles {
  puts $channel ""
  puts $channel $title
  if {[info exists worst($kind)]} {
    lassign $worst($kind) start end slack
    puts $channel "  start  $start"
    puts $channel "  end    $end"
    puts $channel "  slack  $slack ns (layout estimate)"
  } elseif {$require_estimate && $kind ne "input_output"} {
    close $channel
    fail "the layout estimate has no $title path"
  } elseif {[info exists ideal($kind)]} {
    puts $channel "  not listed by the layout estimate"
  }
  if {[info exists ideal($kind)]} {
    lassign $ideal($kind) start end slack
    puts $channel "  ideal clock: slack [format %.3f $slack] ns from $start to $end"
  } else {
    puts $channel "  ideal clock: no path is found"
  }
  if {$kind eq "input_output"} {
    if {![info exists worst($kind)] && ![info exists ideal($kind)] && [llength $crossing] > 0} {
      puts $channel "  paths found by fan-in only"
    }
    foreach line $crossing {
      puts $channel "  fan-in: $line"
    }
  }
}
close $channel

# ARGUMENTS
set options [dict create -top {} -filelist {} -sdc {} -out {} -reset {} -threads 1 -stages {}]
set libs {}
set lefs {}
set defines {}

foreach {name value} $argv {
  switch -exact -- $name {
    -lib { lappend libs $value }
    -lef { lappend lefs $value }
    -define { lappend defines $value }
    default {
      if {![dict exists $options $name]} {
        error "unknown argument $name"
      }
      dict set options $name $value
    }
  }
}

foreach name {-top -filelist -sdc -out} {
  if {[dict get $options $name] eq {}} {
    error "missing argument $name"
  }
}
if {[llength $libs] == 0} {
  error "no Liberty file given"
}

set top [dict get $options -top]
set out [dict get $options -out]

# FILE LIST
# A list holds +incdir+ lines, +define+ lines and source files, with paths
# relative to the list. Any other option is refused so that nothing is dropped.
proc read_file_list {path} {
  set base [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel

  set includes {}
  set list_defines {}
  set sources {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match {+incdir+*} $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne {}} {
            lappend includes [file join $base $dir]
          }
        }
      } elseif {[string match {+define+*} $word]} {
        foreach macro [lrange [split $word +] 2 end] {
          if {$macro ne {}} {
            lappend list_defines $macro
          }
        }
      } elseif {[string match {[-+]*} $word]} {
        error "$path: option $word is not understood by this script"
      } else {
        lappend sources [file join $base $word]
      }
    }
  }
  return [list $includes $list_defines $sources]
}

lassign [read_file_list [dict get $options -filelist]] includes list_defines sources

# SETUP
set_thread_count [dict get $options -threads]

# The first Liberty file sets the units, so standard cells come before macros.
foreach lib $libs {
  read_liberty $lib
}

set lef_kind -tech
foreach lef $lefs {
  read_lef $lef_kind $lef
  set lef_kind -library
}

# DESIGN
set read_options [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach macro [concat $defines $list_defines] {
  lappend read_options -define $macro
}
read_rtl {*}$read_options $sources

# Registers store their own value, never its complement, so the netlist can be
# proved equal to the RTL register by register.
set_design_rules -same_polarity
if {[dict get $options -reset] ne {}} {
  set_reset_inputs [dict get $options -reset]
}

link_design $top

read_sdc [dict get $options -sdc]

# Synthesis sizes the netlist against its estimate of the layout and spends the time left over
# on area, so that the netlist, timed as it stands with wires by fan-out and no repair, missed
# the clock by up to 3.1 ns. Aim at 80% of the period (a smaller aim changed nothing) and
# lengthen register paths by a tenth, so the netlist itself meets the clock.
set_layout_estimate -figures {aim 0.8 derate 0.1}

# The inner stages guide the equivalence checker and leave the netlist as it is.
if {[dict get $options -stages] ne {}} {
  synthesize -stages [dict get $options -stages]
} else {
  synthesize
}

# RESULTS
file mkdir $out
write_netlist $out/$top.v

report_cell_usage > $out/cells.txt
report_estimate -path_count 2 > $out/estimate.txt
report_checks -path_count 10 -path_delay max -format full > $out/paths.txt

set slack [worst_slack -max]
set total [total_negative_slack -max]
set summary [format "%s: worst setup slack %.3f ns, total negative slack %.3f ns at the slow corner" \
  $top $slack $total]
set channel [open $out/timing.txt w]
puts $channel $summary
close $channel
puts $summary

# A missed clock fails the run, after the reports are written.
if {$slack < 0} {
  puts "$top: the clock of the SDC is missed"
  exit 1
}

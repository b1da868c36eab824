# sta_corners.tcl: worst setup and hold slack of one flow result at each corner (CORNERS).
#
# Run by the flow's `run` target (see syn/syn.mk) with
#   GIB_STA_ODB     result to time, in the flow's results folder (e.g. 1_synth.odb)
#   GIB_STA_SDC     its constraints, same folder (e.g. 1_synth.sdc)
#   GIB_STA_RC      none (before placement), placement, or extract (routed result)
#   GIB_STA_REPORT  report file; the port-delay check (PORTS line), the clocking and constraint
#                   checks (CHECKS and CHECK lines), one summary line per corner and check, the
#                   ten worst paths (PATH lines: start, end, slack), the worst setup path per
#                   kept block (UNIT lines), then the worst endpoints and paths in full
# Before placement the reset trees are one unbuffered net each, so the report also gives a
# "data" view that leaves out paths from the reset synchronizers' outputs and the asynchronous
# clear pins (timed in full from placement on, once the trees are buffered). The "all" view
# keeps them.

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(GIB_STA_ODB) $::env(GIB_STA_SDC)

set rc_mode [expr { [info exists ::env(GIB_STA_RC)] ? $::env(GIB_STA_RC) : "none" }]
switch -- $rc_mode {
  none { }
  placement { estimate_parasitics -placement }
  extract { extract_parasitics -ext_model_file $::env(RCX_RULES) }
  default { error "sta_corners.tcl: unknown GIB_STA_RC '$rc_mode'" }
}

set report $::env(GIB_STA_REPORT)
set fh [open $report w]
puts $fh "# $::env(DESIGN_NICKNAME) $::env(GIB_STA_ODB) parasitics=$rc_mode"
close $fh

proc fmt { v } {
  if { [string is double -strict $v] } {
    return [format "%.1f" $v]
  }
  return $v
}

# Worst slack of the paths captured by one clock (its path group); "none" without such a path.
# The path is read before the next search, which frees it.
proc clock_slack { delay clock corner } {
  set found [find_timing_paths -path_delay $delay -path_group $clock -scenes $corner]
  if { [llength $found] == 0 } {
    return "none"
  }
  return [fmt [get_property [lindex $found 0] slack]]
}

proc summary { view } {
  set fh [open $::report a]
  foreach corner $::env(CORNERS) {
    set ws [fmt [sta::worst_slack -max -scene $corner]]
    set tns [fmt [sta::total_negative_slack -max -scene $corner]]
    set wh [fmt [sta::worst_slack -min -scene $corner]]
    set line "SLACK view=$view corner=$corner setup_wns_ps=$ws setup_tns_ps=$tns hold_wns_ps=$wh"
    puts $fh $line
    puts $line
    foreach clock_obj [all_clocks] {
      set clock [get_full_name $clock_obj]
      set cs [clock_slack max $clock $corner]
      set ch [clock_slack min $clock $corner]
      set line "CLOCK view=$view corner=$corner clock=$clock setup_wns_ps=$cs hold_wns_ps=$ch"
      puts $fh $line
      puts $line
    }
  }
  set line "VIOLATIONS view=$view setup_endpoints=[sta::endpoint_violation_count max]"
  append line " hold_endpoints=[sta::endpoint_violation_count min] (all corners)"
  puts $fh $line
  puts $line
  close $fh
}

# Worst paths: per corner the 20 worst endpoints (start, end, slack), then the worst path in full
proc paths { view } {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set fh [open $::report a]
      puts $fh "\n== view=$view corner=$corner worst $check endpoints"
      close $fh
      report_checks -path_delay $delay -scenes $corner -group_path_count 20 \
        -endpoint_path_count 1 -format summary >> $::report
    }
  }
  foreach corner $::env(CORNERS) {
    set fh [open $::report a]
    puts $fh "\n== view=$view corner=$corner worst setup path"
    close $fh
    report_checks -path_delay max -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $::report
    set fh [open $::report a]
    puts $fh "\n== view=$view corner=$corner worst hold path"
    close $fh
    report_checks -path_delay min -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $::report
  }
}

# The ten worst paths of the whole design per corner and check, over every path group, one
# line each (worst endpoint paths only, one per endpoint), for the summary
set n_worst 10
proc worst_paths { view } {
  set fh [open $::report a]
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set found [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
        -group_path_count $::n_worst -endpoint_path_count 1]
      set rows {}
      foreach path_end $found {
        lappend rows [list [get_property $path_end slack] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
      }
      set rank 0
      foreach row [lrange [lsort -real -index 0 $rows] 0 [expr { $::n_worst - 1 }]] {
        incr rank
        lassign $row slack start end
        set line "PATH view=$view corner=$corner check=$check rank=$rank"
        append line " slack_ps=[fmt $slack] start=$start end=$end"
        puts $fh $line
      }
      if { $rank == 0 } {
        puts $fh "PATH view=$view corner=$corner check=$check rank=0 none"
      }
    }
  }
  close $fh
}

# Ports that are a clock's source (clk, pclk, clk_hint; the generated clocks on the gated clock
# outputs of the power controller on its own), by name
proc clock_ports { } {
  set names {}
  foreach clock_obj [all_clocks] {
    foreach src [get_property $clock_obj sources] {
      lappend names [get_full_name $src]
    }
  }
  return $names
}

# Every port other than the clocks must have a delay: count the ones check_setup finds without.
# An output that is a clock's source (a gated clock output) is a clock, not data: it has no
# output delay and is not counted; a PORTS_CLOCK line names it.
proc port_delays { } {
  sta::with_output_to_variable text {
    check_setup -verbose -no_input_delay -no_output_delay
  }
  set no_in 0
  set no_out 0
  regexp {There (?:is|are) ([0-9]+) input ports? missing} $text -> no_in
  set clock_outputs {}
  set section ""
  foreach text_line [split $text "\n"] {
    if { [regexp {^Warning: There (?:is|are) [0-9]+ output ports? missing} $text_line] } {
      set section out
    } elseif { [regexp {^Warning:} $text_line] } {
      set section ""
    } elseif { $section == "out" && [regexp {^\s+(\S+)\s*$} $text_line -> port_name] } {
      if { [lsearch -exact [clock_ports] $port_name] >= 0 } {
        lappend clock_outputs $port_name
      } else {
        incr no_out
      }
    }
  }
  # A listing that does not add up to the warning's count is counted whole (never a pass)
  set no_out_all 0
  regexp {There (?:is|are) ([0-9]+) output ports? missing} $text -> no_out_all
  if { $no_out + [llength $clock_outputs] != $no_out_all } {
    set no_out $no_out_all
    set clock_outputs {}
  }
  set fh [open $::report a]
  set line "PORTS inputs_without_delay=$no_in outputs_without_delay=$no_out"
  puts $fh $line
  puts $line
  foreach port_name $clock_outputs {
    puts $fh "PORTS_CLOCK output=$port_name (a clock source: no output delay)"
  }
  if { $text != "" } {
    puts $fh $text
  }
  close $fh
}

# Clocking and constraint checks of check_setup, one CHECKS line with a count per kind and one
# CHECK line per object, for the summary (which fails on any count other than 0, and on a
# warning it cannot place): register and latch clock pins without a clock (unclocked), pins
# with several clocks, endpoints without a constraint (a flop input with no clocked arrival, an
# output without a clocked output delay), generated clocks without a clock at their source,
# combinational loops. An output port that is a clock's source (the gated clock outputs of the
# power controller on its own: generated clocks, no output delay) is a clock, not an
# unconstrained endpoint; such ports are counted apart (exempt_clock_ports) and listed.
proc setup_checks { } {
  set clock_ports [clock_ports]
  sta::with_output_to_variable text {
    check_setup -verbose -no_clock -multiple_clock -unconstrained_endpoints \
      -generated_clocks -loops
  }
  set kinds {
    unclocked {unclocked register/latch pins?}
    multiple_clock {register/latch pins? with multiple clocks}
    unconstrained {unconstrained endpoints?}
    generated_clock {generated clocks? that (?:is|are) not connected to a clock source}
    loop {combinational loops? in the design}
  }
  foreach {kind pattern} $kinds {
    set count($kind) 0
    set objects($kind) {}
  }
  set exempt {}
  set unparsed {}
  set kind ""
  foreach line [split $text "\n"] {
    if { [string trim $line] == "" } {
      continue
    }
    if { [regexp {^Warning: There (?:is|are) ([0-9]+) (.*)\.$} $line -> n what] } {
      set kind ""
      foreach {k pattern} $kinds {
        if { [regexp "^$pattern\$" $what] } {
          set kind $k
        }
      }
      if { $kind == "" } {
        lappend unparsed $line
      } else {
        incr count($kind) $n
      }
      continue
    }
    if { $kind != "" && [regexp {^\s+(\S.*)$} $line -> object] } {
      if { $kind == "unconstrained" && [lsearch -exact $clock_ports $object] >= 0 } {
        incr count($kind) -1
        lappend exempt $object
      } else {
        lappend objects($kind) $object
      }
      continue
    }
    if { $kind == "loop" } {
      continue
    }
    lappend unparsed $line
  }
  set fh [open $::report a]
  set line "CHECKS"
  foreach {kind pattern} $kinds {
    append line " $kind=$count($kind)"
  }
  append line " exempt_clock_ports=[llength $exempt] unparsed=[llength $unparsed]"
  puts $fh $line
  puts $line
  foreach {kind pattern} $kinds {
    foreach object $objects($kind) {
      puts $fh "CHECK kind=$kind object=$object"
    }
  }
  foreach object $exempt {
    puts $fh "CHECK kind=exempt_clock_port object=$object"
  }
  foreach item $unparsed {
    puts $fh "CHECK kind=unparsed text=$item"
  }
  close $fh
}

# Every RAM macro instance with its master, one MACRO line each, for the summary's list by
# instance (the synthesis report counts them only by kind)
proc macros { } {
  set fh [open $::report a]
  set n 0
  foreach cell [get_cells -hierarchical *] {
    set master [get_property $cell ref_name]
    if { [string match fake* $master] } {
      puts $fh "MACRO inst=[get_full_name $cell] master=$master"
      incr n
    }
  }
  puts $fh "MACROS count=$n"
  close $fh
}

# Worst setup path per kept block (syn/syn.mk SYN_KEEP: a unit of the whole top, a part of a
# bank; one level or two of the instance path) and per corner: the worst path whose endpoint
# (register or macro input) lies in the block, one UNIT line each (start, end, slack); "glue"
# the top's own registers, "ports" the output ports. A flat design gives glue and ports only.
proc unit_paths { view } {
  set seq [all_registers -cells]
  foreach cell [get_cells -hierarchical *] {
    if { [string match fake* [get_property $cell ref_name]] } {
      lappend seq $cell
    }
  }
  set blocks {}
  foreach cell $seq {
    set parts [split [get_full_name $cell] "/"]
    set keys {glue}
    if { [llength $parts] > 1 } {
      set keys [list [lindex $parts 0]]
      if { [llength $parts] > 2 } {
        lappend keys "[lindex $parts 0]/[lindex $parts 1]"
      }
    }
    foreach key $keys {
      if { ![info exists members($key)] } {
        set members($key) {}
        lappend blocks $key
      }
      lappend members($key) $cell
    }
  }
  set fh [open $::report a]
  foreach corner $::env(CORNERS) {
    foreach key [concat [lsort $blocks] ports] {
      if { $key == "ports" } {
        set to [all_outputs]
      } else {
        set to $members($key)
      }
      set worst {}
      if { [llength $to] > 0 } {
        foreach path_end [find_timing_paths -path_delay max -to $to -scenes $corner \
            -group_path_count 1 -endpoint_path_count 1] {
          set slack [get_property $path_end slack]
          if { $worst == {} || $slack < [lindex $worst 0] } {
            set worst [list $slack [get_full_name [get_property $path_end startpoint]] \
              [get_full_name [get_property $path_end endpoint]]]
          }
        }
      }
      set line "UNIT view=$view corner=$corner block=$key"
      if { $worst == {} } {
        append line " none"
      } else {
        lassign $worst slack start end
        append line " setup_slack_ps=[fmt $slack] start=$start end=$end"
      }
      puts $fh $line
    }
  }
  close $fh
}

port_delays
setup_checks
macros
summary all
worst_paths all
unit_paths all
paths all

if { $rc_mode == "none" } {
  # Reset synchronizer outputs (second stage of each gib_reset_sync) and async clear pins
  set rst_q {}
  foreach cell [get_cells -quiet -hierarchical *rst_sync*] {
    if { [regexp {u_rst_sync_[a-z]+.*rst_sync_q} [get_full_name $cell]] } {
      lappend rst_q $cell
    }
  }
  set fh [open $report a]
  puts $fh "\n# data view: reset synchronizer outputs left out: [llength $rst_q] flops"
  foreach cell $rst_q {
    puts $fh "#   [get_full_name $cell]"
  }
  close $fh
  if { [llength $rst_q] > 0 } {
    # Report-only exception (not in the SDC): the reset tree is unbuffered before placement
    set_false_path -from $rst_q
  }
  # Report-only exception: the reset inputs reach only the synchronizers' clear pins
  set rst_ports [get_ports -quiet {rst_n presetn}]
  if { [llength $rst_ports] > 0 } {
    set_false_path -from $rst_ports
  }
  summary data
  worst_paths data
  unit_paths data
  paths data
}

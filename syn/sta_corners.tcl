# sta_corners.tcl: worst setup and hold slack of one flow result at each corner (CORNERS).
#
# Run by the flow's `run` target (see syn/syn.mk) with
#   GIB_STA_ODB     result to time, in the flow's results folder (e.g. 1_synth.odb)
#   GIB_STA_SDC     its constraints, same folder (e.g. 1_synth.sdc)
#   GIB_STA_RC      none (before placement), placement, or extract (routed result)
#   GIB_STA_REPORT  report file; one summary line per corner and check, then the worst paths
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

proc summary { view } {
  set fh [open $::report a]
  foreach corner $::env(CORNERS) {
    set ws [fmt [sta::worst_slack -max -scene $corner]]
    set tns [fmt [sta::total_negative_slack -max -scene $corner]]
    set wh [fmt [sta::worst_slack -min -scene $corner]]
    set line "SLACK view=$view corner=$corner setup_wns_ps=$ws setup_tns_ps=$tns hold_wns_ps=$wh"
    puts $fh $line
    puts $line
  }
  close $fh
}

proc paths { view } {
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

summary all
paths all

if { $rc_mode == "none" } {
  # Reset synchronizer outputs (second stage of each gib_reset_sync) and async clear pins
  set rst_q {}
  foreach cell [get_cells -hierarchical *rst_sync*] {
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
  set_false_path -from [get_ports {rst_n presetn}]
  summary data
  paths data
}

# synth_abc_jobs.tcl: the flow's synthesis script ($SCRIPTS_DIR/synth.tcl, unchanged) with its
# technology mapping (the Yosys abc pass) run as parallel jobs, one Yosys process per group of
# modules; the flow's SYNTH_SCRIPT (syn/config_common.mk).
#
# Yosys maps the modules of a design one after the other, each with its own ABC run. With the
# units kept as their own hierarchy (syn/syn.mk SYN_KEEP) a design has many large modules (the
# main configuration: four banks, six ports, the prefetcher, ...), so the mapping is the longest
# step of synthesis on one core. Here each module is mapped by the same abc command, with the
# same script, libraries, constraints and delay target, in one of GIB_ABC_JOBS (default
# NUM_CORES) Yosys processes; a module's mapping depends only on that module, so the netlist is
# the one the serial pass gives. Modules go to jobs largest first, each to the least loaded job
# (load: the module's count of internal gates, the cells abc maps). With one job, or fewer than
# two modules to map (a flat design), the abc pass runs as usual.
# Files: $OBJECTS_DIR/abc_jobs/ (each job's modules before and after mapping, removed once read
# back; each job's own temporary folder), logs $LOG_DIR/1_2_yosys_abc_job<n>.log.

yosys -import

# The flow's synth_preamble.tcl imports the Yosys commands again; a command that exists already
# is kept, so the abc below replaces the pass for synth.tcl
rename abc gib_abc_serial

proc gib_abc_job_count { } {
  foreach var {GIB_ABC_JOBS NUM_CORES} {
    if { [info exists ::env($var)] && [string is integer -strict $::env($var)] } {
      return [expr { max(1, $::env($var)) }]
    }
  }
  return 1
}

# Modules of the design (not black boxes), one name a line as Yosys prints them
proc gib_abc_modules { } {
  set text [string trim [tee -q -s result.string select -list-mod *]]
  if { $text == "" } {
    return {}
  }
  return [split $text "\n"]
}

# Count of internal gate cells ($_AND_, $_MUX_, ...: what abc maps) of one module
proc gib_abc_gates { module } {
  select -module $module
  set text [tee -q -s result.string select -count {t:$_*}]
  select -clear
  if { ![regexp {([0-9]+) objects} $text -> n] } {
    error "synth_abc_jobs: no cell count for module $module: $text"
  }
  return $n
}

proc abc { args } {
  set jobs [gib_abc_job_count]
  set work {}
  foreach module [gib_abc_modules] {
    set gates [gib_abc_gates $module]
    if { $gates > 0 } {
      lappend work [list $module $gates]
    }
  }
  if { $jobs < 2 || [llength $work] < 2 } {
    puts "synth_abc_jobs: [llength $work] module(s) to map, $jobs job(s): one abc pass"
    gib_abc_serial {*}$args
    return
  }
  set jobs [expr { min($jobs, [llength $work]) }]

  # Largest first, each to the least loaded job
  for { set j 0 } { $j < $jobs } { incr j } {
    set load($j) 0
    set mods($j) {}
  }
  foreach item [lsort -integer -decreasing -index 1 $work] {
    lassign $item module gates
    set module_gates($module) $gates
    set best 0
    for { set j 1 } { $j < $jobs } { incr j } {
      if { $load($j) < $load($best) } {
        set best $j
      }
    }
    incr load($best) $gates
    lappend mods($best) $module
  }

  set dir $::env(OBJECTS_DIR)/abc_jobs
  file delete -force $dir
  file mkdir $dir
  set yosys_exe $::env(YOSYS_EXE)
  set shell "rc=0; pids=''"
  for { set j 0 } { $j < $jobs } { incr j } {
    # The job's modules, whole, as they are now
    foreach module $mods($j) {
      select -module $module
      setattr -mod -set gib_abc_job $j
      select -clear
    }
    select "A:gib_abc_job=$j"
    write_rtlil -selected $dir/job$j.in.il
    select -clear
    setattr -mod -unset gib_abc_job "A:gib_abc_job=$j"

    # One abc pass per module, as the serial pass does, each timed
    set fh [open $dir/job$j.tcl w]
    puts $fh "yosys -import"
    puts $fh [list read_rtlil $dir/job$j.in.il]
    puts $fh [list foreach module $mods($j) [join [list \
      {set start [clock seconds]} \
      {select -module $module} \
      [list abc {*}$args] \
      {select -clear} \
      {puts "synth_abc_jobs: mapped $module in [expr { [clock seconds] - $start }] s"}] "\n"]]
    puts $fh [list write_rtlil $dir/job$j.out.il]
    close $fh
    file mkdir $dir/tmp$j
    set log $::env(LOG_DIR)/1_2_yosys_abc_job$j.log
    puts "synth_abc_jobs: job $j: [llength $mods($j)] module(s), $load($j) gates, log $log"
    foreach module $mods($j) {
      puts "synth_abc_jobs:   $module ($module_gates($module) gates)"
    }
    append shell "; (TMPDIR=$dir/tmp$j \"$yosys_exe\" -c $dir/job$j.tcl > $log 2>&1;"
    append shell " echo \$? > $dir/job$j.rc) & pids=\"\$pids \$!\""
  }
  append shell "; for p in \$pids; do wait \$p; done"

  set start [clock seconds]
  if { [catch { exec bash -c $shell } err] } {
    error "synth_abc_jobs: jobs could not be run: $err"
  }
  set failed {}
  for { set j 0 } { $j < $jobs } { incr j } {
    set rc "missing"
    if { [file exists $dir/job$j.rc] } {
      set fh [open $dir/job$j.rc r]
      set rc [string trim [read $fh]]
      close $fh
    }
    if { $rc != "0" || ![file exists $dir/job$j.out.il] } {
      lappend failed "job $j (exit status $rc, log $::env(LOG_DIR)/1_2_yosys_abc_job$j.log)"
    }
  }
  if { [llength $failed] > 0 } {
    error "synth_abc_jobs: mapping failed: [join $failed {; }]"
  }
  puts "synth_abc_jobs: $jobs jobs mapped in [expr { [clock seconds] - $start }] s"
  for { set j 0 } { $j < $jobs } { incr j } {
    set fh [open $::env(LOG_DIR)/1_2_yosys_abc_job$j.log r]
    foreach line [split [read $fh] "\n"] {
      if { [string match "synth_abc_jobs: mapped *" $line] } {
        puts "$line (job $j)"
      }
    }
    close $fh
  }

  # The mapped modules replace the unmapped ones
  for { set j 0 } { $j < $jobs } { incr j } {
    read_rtlil -overwrite $dir/job$j.out.il
    file delete $dir/job$j.in.il $dir/job$j.out.il
  }
}

source $::env(SCRIPTS_DIR)/synth.tcl

# gib_l2c.sdc: timing constraints of gib_l2c_top (every configuration) and of each unit laid out
# on its own (syn/config_unit.mk), ASAP7 units (ps, fF). The same file serves both: a clock or a
# group of ports is constrained wherever the design has the port.
#
# Clocks: clk 500 MHz (cache), pclk 100 MHz (APB, register block and top), from unrelated
# sources; clk_hint (prefetcher on its own) and the gated clock outputs (power controller on
# its own) are derived from clk, below.
# Ports: every input and output has a maximum delay relative to the clock of its interface,
# 30% of that clock's period (the other 70% is left to the logic inside the block), and a
# minimum delay from the hold budget below:
#   pclk:     presetn, psel, penable, pwrite, paddr, pwdata, pstrb, pprot; pready, prdata,
#             pslverr, irq.
#   clk_hint: the prefetcher's hint channel, hint flush and hint-table counters and trace.
#   clk:      every other port (AXI slave and master channels, rst_n, test_en, Q-channel).
# Resets: rst_n and presetn are timed as data inputs of their clocks (they reach the reset
# synchronizers' asynchronous clear pins, checked for recovery and removal). Each synchronizer's
# output is an ordinary synchronous-reset data net; it has no exception here.
# Exceptions: only the clk/pclk crossings of the register block (below), each with its reason.

# The synthesis step takes the mapping target from the first "clk_period" line.
set clk_period 2000
set pclk_period 10000
set io_fraction 0.30

# Hold budget between units. The block is laid out unit by unit, so a path from a flop of
# unit A to a flop of unit B is checked in two halves, each against the clock edge at the
# unit's own registers (see gib_ref_pin below):
#   B's inputs: -min io_in_min_ps, the earliest a neighbour's flop output changes after the
#     edge: the clock-to-Q of the smallest ASAP7 flop (DFFHQNx1, RVT) at the fast corner is
#     32 to 34 ps at the smallest input slew and load of its table, and more with any load.
#     B's hold check then covers its own input logic up to its flops.
#   A's outputs: -min -io_out_hold_ps, so that A keeps every output unchanged until
#     io_out_hold_ps after the edge (its clock-to-Q and output logic).
# They compose: the arrival at B's flop is A's output time (at least io_out_hold_ps), plus
# the wire between the units, plus B's input logic (which B's check took from
# io_in_min_ps). Since io_out_hold_ps >= io_in_min_ps + io_skew_ps, B's check holds with
# io_skew_ps to spare for the skew between the two units' registers' clocks at the top: a
# bank's clock comes through the power controller's clock gate (ICGx1, about 6 to 15 ps at
# the fast corner), the other units' clock straight from clk. The same figures hold on every
# clock (the APB and the hint channel's ports too): they are cell delays, not periods.
set io_in_min_ps 30
set io_skew_ps 20
set io_out_hold_ps [expr { $io_in_min_ps + $io_skew_ps }]

create_clock -name clk -period $clk_period [get_ports clk]

# The prefetcher on its own: its hint table runs on clk_hint, which the top connects to the
# ungated clk while the prefetcher's clk is clk through its clock gate, so the two have the
# same source, period and edges. It is a second clock with clk's waveform, not a generated
# clock: in the unit there is no path from the clk port to the clk_hint port (a generated
# clock needs its master in its fanin), and clock tree synthesis builds a tree from each
# clock port as for clk. The two are not in a clock group, so paths between the hint table
# and the rest of the prefetcher are timed as synchronous paths, after clock tree synthesis
# with both trees' propagated latencies.
set has_clk_hint [expr { [llength [get_ports -quiet clk_hint]] > 0 }]
if { $has_clk_hint } {
  create_clock -name clk_hint -period $clk_period -waveform [list 0 [expr { $clk_period / 2 }]] \
    [get_ports clk_hint]
}

# The power and quiesce controller on its own: its outputs bank_gclk and pf_gclk are clk
# through its clock gates (the banks' and the prefetcher's clocks at the top). They are clocks,
# not data: each is a generated clock of clk (divide by 1, through the gate cell) and has no
# output delay; the gates' enables are checked by the cells' clock-gating setup and hold.
set gclk_names {}
foreach port [get_ports -quiet {bank_gclk* pf_gclk}] {
  set gclk_port_name [get_full_name $port]
  lappend gclk_names $gclk_port_name
  create_generated_clock -name [string map {[ _ ] {}} $gclk_port_name] -source [get_ports clk] \
    -divide_by 1 $port
}

set has_pclk [expr { [llength [get_ports -quiet pclk]] > 0 }]
if { $has_pclk } {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
}

# Ports of the APB interface (pclk); the interrupt is in the pclk domain too
set pclk_in_pattern {^(presetn|psel|penable|pwrite|paddr|pwdata|pstrb|pprot)(\[|$)}
set pclk_out_pattern {^(pready|prdata|pslverr|irq)(\[|$)}
# Ports of the prefetcher's hint table (clk_hint), where the port clk_hint exists
set hint_in_pattern {^(rst_hint_n|hint_valid|hint_op|hint_flush)(\[|\.|$)}
set hint_out_pattern {^(hint_ready|inc_hint_|hint_count|trc_hint_(apply|op|flush))}

set clk_inputs {}
set pclk_inputs {}
set hint_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if { [regexp $pclk_in_pattern $name] } {
    lappend pclk_inputs $port
  } elseif { $has_clk_hint && [regexp $hint_in_pattern $name] } {
    lappend hint_inputs $port
  } else {
    lappend clk_inputs $port
  }
}

set clk_outputs {}
set pclk_outputs {}
set hint_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if { [lsearch -exact $gclk_names $name] >= 0 } {
    continue
  }
  if { [regexp $pclk_out_pattern $name] } {
    lappend pclk_outputs $port
  } elseif { $has_clk_hint && [regexp $hint_out_pattern $name] } {
    lappend hint_outputs $port
  } else {
    lappend clk_outputs $port
  }
}

# Reference of the port delays of a unit laid out on its own: the clock pin of one of its
# registers of that clock (the first by name, a name without brackets if there is one). At
# the top the clock tree brings the clock to every unit's registers at the same time (within
# io_skew_ps), so a neighbour's flops are clocked when this unit's are: a port's delays count
# from the clock at this unit's registers, not at its clock port, and after clock tree
# synthesis the unit's own insertion delay is on both sides of each port check (an input that
# counted from the clock port would have to be delayed by the whole insertion delay for hold,
# the neighbour's own insertion delay left out). Before clock tree synthesis (ideal clocks)
# the reference adds nothing. The whole top's ports count from its clock ports.
set is_unit [expr { ![string equal [current_design] gib_l2c_top] }]
proc gib_ref_pin { clock } {
  if { !$::is_unit } {
    return {}
  }
  set plain {}
  set any {}
  foreach pin [all_registers -clock_pins -clock [get_clocks $clock]] {
    set name [get_full_name $pin]
    lappend any $name
    if { [string first {[} $name] < 0 } {
      lappend plain $name
    }
  }
  set names [lsort [expr { [llength $plain] > 0 ? $plain : $any }]]
  if { [llength $names] == 0 } {
    return {}
  }
  return [get_pins [lindex $names 0]]
}

# Maximum and minimum delay of each port group relative to its clock
proc gib_io_delays { clock period inputs outputs } {
  set io_delay [expr { $period * $::io_fraction }]
  set ref [gib_ref_pin $clock]
  set ref_args [expr { [llength $ref] > 0 ? [list -reference_pin $ref] : {} }]
  if { [llength $inputs] > 0 } {
    set_input_delay -max $io_delay -clock [get_clocks $clock] {*}$ref_args $inputs
    set_input_delay -min $::io_in_min_ps -clock [get_clocks $clock] {*}$ref_args -add_delay \
      $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -max $io_delay -clock [get_clocks $clock] {*}$ref_args $outputs
    set_output_delay -min [expr { -$::io_out_hold_ps }] -clock [get_clocks $clock] \
      {*}$ref_args -add_delay $outputs
  }
}

gib_io_delays clk $clk_period $clk_inputs $clk_outputs
if { $has_clk_hint } {
  gib_io_delays clk_hint $clk_period $hint_inputs $hint_outputs
}
if { $has_pclk } {
  gib_io_delays pclk $pclk_period $pclk_inputs $pclk_outputs
}

# clk/pclk crossings (register block and top). The two clocks are unrelated, so a crossing
# has no phase to be timed against; every crossing goes through the common synchronizer
# cells. They are not an asynchronous clock group, since a group would also remove the
# bounds below: the exceptions name the crossing flops.
if { $has_pclk } {
  # Registers of one clock whose instance name matches a pattern
  proc gib_regs_of { clock pattern } {
    set cells {}
    foreach cell [all_registers -cells -clock [get_clocks $clock]] {
      if { [string match $pattern [get_full_name $cell]] } {
        lappend cells $cell
      }
    }
    return $cells
  }

  # First flop of each two-flop synchronizer (gib_sync_2ff sync_meta_q: the request and
  # acknowledge levels of gib_handshake_sync, the interrupt level, the toggles of
  # gib_pulse_sync): its input changes at any phase of its clock, it may go metastable and
  # the second flop gives it a cycle to resolve, so no setup or hold check applies to it.
  foreach {from to} {pclk clk clk pclk} {
    set meta [gib_regs_of $to *sync_meta_q*]
    if { [llength $meta] == 0 } {
      error "gib_l2c.sdc: no synchronizer first flop (sync_meta_q) clocked by $to"
    }
    set_false_path -from [get_clocks $from] -to $meta
  }

  # Data words of gib_handshake_sync (the APB request word pclk -> clk, the answer word clk ->
  # pclk): the source register src_data_q and the request are loaded at the same source edge;
  # the destination copies the word into dst_data_q at the edge after the request has passed
  # its two-flop synchronizer, two destination edges after the first flop first sampled the
  # request high. The copy is coherent only if the word has settled by then, so each word's
  # path is bounded to one destination period of data path (clock latencies left out, as the
  # two trees are unrelated): a period to spare for a request that reaches the first flop
  # ahead of the word, or is sampled high just as it arrives. Hold is not checked: the source
  # register does not change again until the acknowledge has come back, several destination
  # cycles after the copy.
  # The bound applies to every path from a source word register into the destination domain.
  foreach {src dst dst_period} [list pclk clk $clk_period clk pclk $pclk_period] {
    set word_from [gib_regs_of $src *src_data_q*]
    if { [llength $word_from] == 0 } {
      error "gib_l2c.sdc: no handshake source word register (src_data_q) clocked by $src"
    }
    set_max_delay -ignore_clock_latency $dst_period -from $word_from -to [get_clocks $dst]
    set_false_path -hold -from $word_from -to [get_clocks $dst]
  }
}

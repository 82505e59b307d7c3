# Timing constraints of one layout unit of ib_top (make pnr, syn/syn.mk; times in picoseconds).
# The clocks, uncertainty, crossing limits, driving cell and load are those of syn/ib_top.sdc.
# Port budget: a signal between two units leaves one unit's output and enters the other's
# input within one core period, so each side is given half of it (input and output delay of
# 50 % of the core period). A unit port that is also a pin of ib_top has 40 % outside the
# complex in ib_top.sdc, so the 50 % here leaves 10 % for the top level's wiring.
# A unit that passes a signal from an input to an output without a register has no budget
# left for it and fails its check: such a path is a finding, not a constraint to relax.
# Hold budget: an input of a unit may change as early as the clock edge and an output may be
# sampled with no hold margin beyond the clock's hold uncertainty (-min 0 on both sides), so
# each unit repairs hold on its own side of every boundary and the two sides together meet it.
set core_period 2353
set dbg_period 10000
set wdt_period 20000
set budget 0.5
set min_delay 0

create_clock -name core_clk -period $core_period [get_ports clk_i]
set clocks [list core_clk]
if {[llength [get_ports -quiet dbg_clk_i]]} {
  create_clock -name dbg_clk -period $dbg_period [get_ports dbg_clk_i]
  lappend clocks dbg_clk
}
if {[llength [get_ports -quiet wdt_clk_i]]} {
  create_clock -name wdt_clk -period $wdt_period [get_ports wdt_clk_i]
  lappend clocks wdt_clk
}

set_clock_uncertainty -setup 60 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]
set_clock_transition 20 [all_clocks]

# Crossings: limited to one destination period, no hold, as in ib_top.sdc.
set periods [dict create core_clk $core_period dbg_clk $dbg_period wdt_clk $wdt_period]
foreach from $clocks {
  foreach to $clocks {
    if {$from ne $to} {
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] \
        [dict get $periods $to]
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# Ports of a list that are inputs (or outputs): the list less what is not in all_inputs.
proc ports_among {all ports} { delete_from_list $all [delete_from_list $all $ports] }
# Delays of the ports of one list against one clock: at most a fraction of its period on each
# side.
# The minimum of every port is min_delay.
proc budget_ports {ports clock period fraction} {
  set in [ports_among [all_inputs] $ports]
  set out [ports_among [all_outputs] $ports]
  if {[llength $in]} {
    set_input_delay -max [expr {$fraction * $period}] -clock $clock $in
    set_input_delay -min $::min_delay -clock $clock $in
  }
  if {[llength $out]} {
    set_output_delay -max [expr {$fraction * $period}] -clock $clock $out
    set_output_delay -min $::min_delay -clock $clock $out
  }
}

# Clock pins, and the clock outputs that a removed child instance leaves behind
# (<instance>.clk_i), get no delay. Ports of the debug clock domain are the debug port (the
# debug module's APB side, ib_top's dbg_p* pins) and its reset; the watchdog domain has its
# reset; every other port belongs to the core clock. The pins of ib_top keep the 40 % of
# ib_top.sdc; ports between units (every port of a unit, and the <instance>.<port> ports of a
# unit that contains others) get the budget.
set clock_ports [get_ports -quiet {clk_i dbg_clk_i wdt_clk_i *.clk_i *.dbg_clk_i *.wdt_clk_i}]
set dbg_ports [get_ports -quiet {apb_* dbg_p* dbg_rst_ni *.apb_* *.dbg_rst_ni}]
set wdt_ports [get_ports -quiet {wdt_rst_ni *.wdt_rst_ni}]
set core_ports [delete_from_list [concat [all_inputs] [all_outputs]] \
  [concat $clock_ports $dbg_ports $wdt_ports]]
# The debug port and the watchdog reset run from the pins of ib_top to their unit with no logic
# between, so their ports in every unit keep the pins' 40 % too.
set pin_fraction 0.4
set core_fraction [expr {$::env(DESIGN_NAME) eq "ib_top" ? $pin_fraction : $budget}]
set inner [ports_among $core_ports [get_ports -quiet {*.*}]]
budget_ports [delete_from_list $core_ports $inner] core_clk $core_period $core_fraction
if {[llength $inner]} { budget_ports $inner core_clk $core_period $budget }
if {[llength $dbg_ports]} { budget_ports $dbg_ports dbg_clk $dbg_period $pin_fraction }
if {[llength $wdt_ports]} { budget_ports $wdt_ports wdt_clk $wdt_period $pin_fraction }

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2.0 [all_outputs]

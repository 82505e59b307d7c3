# Timing constraints of ib_top (ASAP7, times in picoseconds).
# Three unrelated clocks; every port is constrained against the clock of its domain.
set core_period 2353
set dbg_period 10000
set wdt_period 20000

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name dbg_clk -period $dbg_period [get_ports dbg_clk_i]
create_clock -name wdt_clk -period $wdt_period [get_ports wdt_clk_i]

# Clock quality before the clock tree exists: the uncertainty stands for the skew and jitter
# that the clock tree and the SoC's clock source will add (about 2.5 % of the core period for
# setup), and the transition for the slew at the sinks. After clock-tree synthesis the flow's
# propagated clocks replace the ideal latency; the uncertainty stays as the jitter margin.
set clk_setup_uncertainty 60
set clk_hold_uncertainty 20
set clk_transition 20
set_clock_uncertainty -setup $clk_setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $clk_hold_uncertainty [all_clocks]
set_clock_transition $clk_transition [all_clocks]

# Crossings between clock domains go through the common cells only (doc/common.rst): the
# request and answer words of ib_sync_handshake are held from request to acknowledge, at least
# two destination cycles, and sampled directly by the destination; ib_sync_2ff carries levels
# and ib_sync_pulse toggles. The debug module crosses between dbg_clk and core_clk
# (doc/debug.rst: haltreq, resethaltreq, halted, running, resume, abstract commands; the
# ndmreset register drives the data input of the core reset synchronizer's first flop), the
# windowed watchdog between core_clk and wdt_clk (doc/fault.rst: its configuration, refresh
# and expiry words). Every path between two clocks is limited to one destination period with clock
# latency ignored, so a held word has settled before it is sampled and a synchronizer's first
# flop sees its input change at most once per cycle. Hold does not apply between unrelated
# clocks.
set_max_delay -ignore_clock_latency -from [get_clocks dbg_clk] -to [get_clocks core_clk] \
  $core_period
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks dbg_clk] \
  $dbg_period
set_max_delay -ignore_clock_latency -from [get_clocks wdt_clk] -to [get_clocks core_clk] \
  $core_period
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks wdt_clk] \
  $wdt_period
set_max_delay -ignore_clock_latency -from [get_clocks dbg_clk] -to [get_clocks wdt_clk] \
  $wdt_period
set_max_delay -ignore_clock_latency -from [get_clocks wdt_clk] -to [get_clocks dbg_clk] \
  $dbg_period
set_false_path -hold -from [get_clocks dbg_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks dbg_clk]
set_false_path -hold -from [get_clocks wdt_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks wdt_clk]
set_false_path -hold -from [get_clocks dbg_clk] -to [get_clocks wdt_clk]
set_false_path -hold -from [get_clocks wdt_clk] -to [get_clocks dbg_clk]

# Ports: at most 40 % of the period is taken outside the complex on each side (-max, for
# setup). For hold, an input may change as early as the clock edge and an output may be
# sampled with no hold margin beyond the clock's hold uncertainty (-min 0): the SoC guarantees
# no more than that, so every hold path through a port is checked and repaired by the flow.
set port_min_delay 0
# OpenSTA (OpenROAD) has no remove_from_collection; delete_from_list is its command for
# removing objects from a list of ports.
set core_in [delete_from_list [all_inputs] [get_ports {clk_i dbg_clk_i wdt_clk_i rst_ni \
  por_rst_ni dbg_rst_ni wdt_rst_ni dbg_p* dbg_disable_i dbg_auth_i}]]
set core_out [delete_from_list [all_outputs] [get_ports {dbg_p* dbg_ndmreset_o}]]
set dbg_out [get_ports {dbg_pready_o dbg_prdata_o* dbg_pslverr_o dbg_ndmreset_o}]
set_input_delay -max [expr 0.4 * $core_period] -clock core_clk $core_in
set_input_delay -min $port_min_delay -clock core_clk $core_in
set_output_delay -max [expr 0.4 * $core_period] -clock core_clk $core_out
set_output_delay -min $port_min_delay -clock core_clk $core_out
set_input_delay -max [expr 0.4 * $dbg_period] -clock dbg_clk [get_ports {dbg_p*_i}]
set_input_delay -min $port_min_delay -clock dbg_clk [get_ports {dbg_p*_i}]
set_output_delay -max [expr 0.4 * $dbg_period] -clock dbg_clk $dbg_out
set_output_delay -min $port_min_delay -clock dbg_clk $dbg_out
# The debug-disable and authentication inputs are asynchronous levels: each is sampled only by
# the first flop of an ib_sync_2ff in the debug and in the core clock domain (doc/debug.rst,
# "Integration"), so no path from them has a clock to be timed against.
set_false_path -from [get_ports {dbg_disable_i dbg_auth_i}]

# Reset inputs are constrained as inputs of their own domain. por_rst_ni, dbg_rst_ni and
# wdt_rst_ni assert asynchronously and are released through ib_rst_sync in each domain.
# The core reset asserts and releases synchronously: rst_ni (with the debug module's ndmreset
# register, limited above as a dbg_clk to core_clk path) reaches only the data input of the
# first flop of u_core_rst_sync (ib_rst_sync_guard), and the core reset core_rst_n comes from
# the last flop of its chain, which changes only at a rising edge of core_clk, three or four
# cycles after the request. Both edges of core_rst_n are launched by core_clk through the reset
# net: its release is checked at every flop of the core reset by recovery and removal, and its
# assertion reaches the same pins through the same net. OpenSTA times no preset or clear arc
# (sta_preset_clear_arcs_enabled is 0, its default), so no path from a core flop's clear (its
# reset-to-output arc) may reach the power-on domain, and none does: the guard flop of
# u_core_rst_sync closes the TCMs' core-side ports from one cycle before that assertion, and
# its run_o output (core_run, a flop), which falls at the assertion's edge, masks before any
# register every other input that the power-on domain takes from core-reset flops (the AXI
# master adapters' cache-side and configuration inputs, the fault collector's events and
# register outputs). Both are core_clk flops whose paths are timed as data.
set_input_delay -max [expr 0.4 * $core_period] -clock core_clk [get_ports rst_ni]
set_input_delay -min $port_min_delay -clock core_clk [get_ports rst_ni]
# The power-on reset feeds the power-on synchronizers of the core and the debug clock (the
# TCMs, the AXI slave and the adapters, and through u_core_rst_sync, which it resets, the
# core): an input of the core clock domain like rst_ni.
set_input_delay -max [expr 0.4 * $core_period] -clock core_clk [get_ports por_rst_ni]
set_input_delay -min $port_min_delay -clock core_clk [get_ports por_rst_ni]
set_input_delay -max [expr 0.4 * $dbg_period] -clock dbg_clk [get_ports dbg_rst_ni]
set_input_delay -min $port_min_delay -clock dbg_clk [get_ports dbg_rst_ni]
set_input_delay -max [expr 0.4 * $wdt_period] -clock wdt_clk [get_ports wdt_rst_ni]
set_input_delay -min $port_min_delay -clock wdt_clk [get_ports wdt_rst_ni]

# Every input is driven by a two-times buffer of the SoC (clocks included, so that the first
# stage of the clock tree sees a real slew); every output drives 2 fF, about four gate inputs
# and a short wire (ASAP7 capacitance unit: fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2.0 [all_outputs]

# Timing constraints of ib_top (ASAP7, times in picoseconds).
# Three unrelated clocks; every port is constrained against the clock of its domain.
set core_period 2353
set dbg_period 10000
set wdt_period 20000

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name dbg_clk -period $dbg_period [get_ports dbg_clk_i]
create_clock -name wdt_clk -period $wdt_period [get_ports wdt_clk_i]

# Debug module crossings between dbg_clk and core_clk (doc/debug.rst): the request and answer
# words of ib_sync_handshake are held from request to acknowledge, at least two destination
# cycles, and sampled directly by the destination; ib_sync_2ff carries levels (haltreq,
# resethaltreq; halted, running, core out of reset) and ib_sync_pulse toggles (resume,
# resumed); the ndmreset register drives the core reset synchronizer's asynchronous input.
# Every path between the two clocks is limited to one destination period with clock latency
# ignored, so a held word has settled before it is sampled and a synchronizer's first flop
# sees its input change at most once per cycle. Hold does not apply between unrelated clocks.
set_max_delay -ignore_clock_latency -from [get_clocks dbg_clk] -to [get_clocks core_clk] \
  $core_period
set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks dbg_clk] \
  $dbg_period
set_false_path -hold -from [get_clocks dbg_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks dbg_clk]
# Nothing crosses to or from the watchdog clock yet (the fault collector is not built).
set_clock_groups -asynchronous -group {core_clk dbg_clk} -group wdt_clk

# Ports: 40 % of the period is taken outside the complex on each side.
# OpenSTA (OpenROAD) has no remove_from_collection; delete_from_list is its command for
# removing objects from a list of ports.
set core_in [delete_from_list [all_inputs] \
  [get_ports {clk_i dbg_clk_i wdt_clk_i rst_ni dbg_rst_ni wdt_rst_ni dbg_p*}]]
set core_out [delete_from_list [all_outputs] [get_ports {dbg_p*}]]
set_input_delay [expr 0.4 * $core_period] -clock core_clk $core_in
set_output_delay [expr 0.4 * $core_period] -clock core_clk $core_out
set_input_delay [expr 0.4 * $dbg_period] -clock dbg_clk [get_ports {dbg_p*}]
set_output_delay [expr 0.4 * $dbg_period] -clock dbg_clk \
  [get_ports {dbg_pready_o dbg_prdata_o* dbg_pslverr_o}]

# Reset inputs assert asynchronously and are released through ib_rst_sync in each domain; they
# are constrained as inputs of their own domain.
set_input_delay [expr 0.4 * $core_period] -clock core_clk [get_ports rst_ni]
set_input_delay [expr 0.4 * $dbg_period] -clock dbg_clk [get_ports dbg_rst_ni]
set_input_delay [expr 0.4 * $wdt_period] -clock wdt_clk [get_ports wdt_rst_ni]

set_load 2.0 [all_outputs]

rtl/fault/ib_fault_pkg.sv
rtl/fault/ib_axi_timeout_rd.sv
rtl/fault/ib_axi_timeout_wr_cache_w.sv
rtl/fault/ib_axi_timeout_wr_port_w.sv
rtl/fault/ib_axi_timeout_wr.sv
rtl/fault/ib_axi_timeout.sv
rtl/fault/ib_periph_timeout.sv
rtl/fault/ib_retire_wdt.sv
rtl/fault/ib_window_wdt.sv
rtl/fault/ib_fault_queue.sv
rtl/fault/ib_fault_log.sv
rtl/fault/ib_fault_esc.sv
rtl/fault/ib_fault_regs.sv
rtl/fault/ib_fault.sv

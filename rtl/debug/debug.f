rtl/debug/ib_dbg_pkg.sv
rtl/debug/ib_dbg_reg_access.sv
rtl/debug/ib_dbg_lsu_mux.sv
rtl/debug/ib_dbg_apb.sv
rtl/debug/ib_dbg_core_if.sv
rtl/debug/ib_dbg_module.sv

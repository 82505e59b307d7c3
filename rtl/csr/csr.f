rtl/csr/ib_csr_debug.sv
rtl/csr/ib_dbg_triggers.sv
rtl/csr/ib_csr.sv

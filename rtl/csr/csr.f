rtl/csr/ib_csr_debug.sv
rtl/csr/ib_dbg_triggers.sv
rtl/csr/ib_csr_pmp.sv
rtl/csr/ib_csr_nmi.sv
rtl/csr/ib_csr.sv

rtl/csr/ib_csr_pmp.sv
rtl/csr/ib_csr_nmi.sv
rtl/csr/ib_csr.sv

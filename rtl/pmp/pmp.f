rtl/pmp/ib_pmp_check.sv
rtl/pmp/ib_pmp_fetch.sv
rtl/pmp/ib_pmp_data.sv

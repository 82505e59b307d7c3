rtl/dcache/ib_dcache_pkg.sv
rtl/dcache/ib_dcache_arrays.sv
rtl/dcache/ib_dcache_lookup.sv
rtl/dcache/ib_dcache_mshr.sv
rtl/dcache/ib_dcache_wbuf.sv
rtl/dcache/ib_dcache_maint.sv
rtl/dcache/ib_dcache.sv
rtl/dcache/ib_cache_ctrl.sv

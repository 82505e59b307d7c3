rtl/icache/ib_icache_plru.sv
rtl/icache/ib_icache_arrays.sv
rtl/icache/ib_icache_tag_cmp.sv
rtl/icache/ib_icache_lfb.sv
rtl/icache/ib_icache.sv

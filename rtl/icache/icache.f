rtl/icache/ib_icache_plru.sv
rtl/icache/ib_icache_arrays.sv
rtl/icache/ib_icache_tag_cmp.sv
rtl/icache/ib_icache_lfb.sv
rtl/icache/ib_icache_walk.sv
rtl/icache/ib_icache_prefetch.sv
rtl/icache/ib_icache_way_ctrl.sv
rtl/icache/ib_icache_port.sv
rtl/icache/ib_icache.sv

rtl/icache/ib_icache_plru.sv
rtl/icache/ib_icache_lfb.sv
rtl/icache/ib_icache.sv

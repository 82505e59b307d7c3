-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/debug/debug.f
-f rtl/frontend/frontend.f
-f rtl/decode/decode.f
-f rtl/execute/execute.f
-f rtl/csr/csr.f
-f rtl/pmp/pmp.f
-f rtl/lsu/lsu.f
-f rtl/tcm/tcm.f
-f rtl/dcache/dcache.f
-f rtl/fault/fault.f
-f rtl/icache/icache.f
-f rtl/core/core.f
-f rtl/irq/irq.f
-f rtl/sysreg/sysreg.f
-f rtl/trace/trace.f
-f rtl/top/top.f

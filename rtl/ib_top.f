-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/decode/decode.f
-f rtl/execute/execute.f
-f rtl/csr/csr.f
-f rtl/pmp/pmp.f
-f rtl/lsu/lsu.f
-f rtl/tcm/tcm.f
-f rtl/core/core.f
-f rtl/top/top.f

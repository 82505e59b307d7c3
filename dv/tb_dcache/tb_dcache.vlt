// tb_dcache.vlt: Verilator waivers of the D-cache bench (dv/tb_dcache, with lint/verilator.vlt
// for the design), each with its reason.
`verilator_config

// The request, response and memory-model processes at the clock edges keep counters, queues of
// outstanding operations and the memory image with blocking assignments that the same process
// reads back at once (bench bookkeeping, not modelled hardware).
lint_off -rule BLKSEQ -file "*dv/tb_dcache/tb_dcache_*.sv"
lint_off -rule BLKSEQ -file "*dv/tb_dcache/tb_dcache_walk_model.svh"
// The error count is raised by the checking processes and cleared by the test sequence before
// a test starts.
lint_off -rule MULTIDRIVENPROC -file "*dv/tb_dcache/tb_dcache_top.sv" -match "*'errors'*"
// The bench counts error events by class and source; their address and syndrome fields are
// checked at the top level (fault log tests). The I-cache invalidate request is counted, its
// address is not used (the bench has no I-cache).
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_dcache/tb_dcache_top.sv" -match "*'err_event'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_dcache/tb_dcache_top.sv" -match "*'ic_req'*"
// Word functions of the memory image take byte addresses and ignore the offset in the word.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_dcache/tb_dcache_top.sv" -match "*'a'[1:0]*"
// The initial memory image is a hash of the address; two of its bytes are not used.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_dcache/tb_dcache_axi_mem.sv" -match "*'h'*"
// Output arguments of the register access task that a check does not need (the read data of
// an access expected to fail).
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_dcache/tb_dcache_test_ctrl.svh" -match "*'rdata'*"
// rtl/common/common.f brings the SECDED package, whose table sizes the D-cache does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ib_secded_pkg.sv"

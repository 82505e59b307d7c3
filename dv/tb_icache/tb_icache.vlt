// tb_icache.vlt: Verilator waivers of the I-cache bench (dv/tb_icache, with lint/verilator.vlt
// for the design), each with its reason.
`verilator_config

// The request and response processes at the clock edges keep counters and queues of expected
// responses with blocking assignments that the same process reads back at once (bench
// bookkeeping, not modelled hardware).
lint_off -rule BLKSEQ -file "*dv/tb_icache/tb_icache*.sv"
// The memory model answers a read-only master: of the AXI request type it reads the AR
// channel and RREADY; the write channels' fields are unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_icache/tb_icache_mem.sv" -match "*'axi_req_i'*"
// Image words are defined per aligned word: the two low address bits do not enter them.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_icache/tb_icache_pkg.sv" -match "*'addr'[1:0]*"
// rtl/common/common.f brings the SECDED package, whose table sizes the I-cache does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ib_secded_pkg.sv"

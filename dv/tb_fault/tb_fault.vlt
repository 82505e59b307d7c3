// tb_fault.vlt: Verilator waivers of the fault-collector benches (dv/tb_fault, with
// lint/verilator.vlt for the design), each with its reason. They apply to the bench files
// only; the RTL is checked as in make lint.
`verilator_config

// The benches drive their stimulus at the falling edge and clear a taken offer at the rising
// edge, in procedural blocks with blocking model updates that the same block reads back.
lint_off -rule BLKSEQ -file "*dv/tb_fault/tb_fault_*.sv"
lint_off -rule MULTIDRIVEN -file "*dv/tb_fault/tb_fault_axi.sv"
// Bench bookkeeping in int arithmetic: 16-bit limits, 8- and 16-bit register fields and
// 32-bit random draws compared with and added to int and longint counts.
lint_off -rule WIDTHEXPAND -file "*dv/tb_fault/tb_fault_*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/tb_fault/tb_fault_*.sv"
// Register read data and event fields that a check does not need, counters kept for the
// report, and constants of the register map that a bench does not use.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_fault/tb_fault_*.sv"
lint_off -rule UNUSEDPARAM -file "*dv/tb_fault/tb_fault_*.sv"
// rtl/common/common.f brings the SECDED package, whose table sizes the collector does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ib_secded_pkg.sv"

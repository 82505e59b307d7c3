// tb_exec.vlt: Verilator waivers of the execute-unit benches (dv/tb_exec, with
// lint/verilator.vlt for the design), each with its reason.
`verilator_config

// The instruction encoders take register numbers as int and use their five low bits, and
// immediates of which an encoding holds some bits only (the implied low bit of branch and
// jump offsets, the fields of a word that one immediate format takes).
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_exec/tb_decoder.sv" -match "*function variable*"
// compare() passes its flag to chk() as an inout argument, which Verilator does not count as
// a use of the variable.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_exec/tb_decoder.sv" -match "*'ok'*"
// The reference divider computes in 64 bits and returns the low word.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_exec/tb_exec_ref_pkg.sv" -match "*'r'[63:32]*"
// The checking processes at the clock edges count results and errors with blocking increments
// that the same process reads back at once (bench bookkeeping, not modelled hardware).
lint_off -rule BLKSEQ -file "*dv/tb_exec/tb_*.sv"
// The benches give their clock, stimulus and counters a value at their declaration and drive
// them from initial and always blocks (no reset of bench variables).
lint_off -rule PROCASSINIT -file "*dv/tb_exec/tb_*.sv"
// Random draws ($urandom_range, 32 bits) used as a condition, and a 32-bit cycle count added
// to a 64-bit per-class total.
lint_off -rule WIDTHTRUNC -file "*dv/tb_exec/tb_decoder.sv" -match "*URANDOMRANGE*"
lint_off -rule WIDTHEXPAND -file "*dv/tb_exec/tb_div.sv" -match "*'n'*"
// The iterative multiplier's latency depends on the sign of rs2 only.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_exec/tb_exec_ref_pkg.sv" -match "*'b'[30:0]*"

# Equivalence of mutant 36 of dv/mutants/mutants.tsv (the default of the tdata1 write value in
# ib_dbg_triggers): run by dv/mutants/run_mutant.sh inside the mutant's copy, where gold/ holds
# the original file and rtl/ the mutated one. Every field of the value is assigned after the
# default, so the module is expected to be equivalent; eqy proves it.
[gold]
read_slang --ignore-assertions -DSYNTHESIS -I rtl/pkg rtl/pkg/ib_pkg.sv rtl/pkg/ib_riscv_pkg.sv rtl/pkg/ib_if_pkg.sv rtl/debug/ib_dbg_pkg.sv gold/rtl/csr/ib_dbg_triggers.sv --top ib_dbg_triggers
prep -top ib_dbg_triggers

[gate]
read_slang --ignore-assertions -DSYNTHESIS -I rtl/pkg rtl/pkg/ib_pkg.sv rtl/pkg/ib_riscv_pkg.sv rtl/pkg/ib_if_pkg.sv rtl/debug/ib_dbg_pkg.sv rtl/csr/ib_dbg_triggers.sv --top ib_dbg_triggers
prep -top ib_dbg_triggers

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

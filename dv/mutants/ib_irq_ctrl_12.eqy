# Equivalence of mutant 12 of dv/mutants/mutants.tsv (the default of the priority-register read
# word in ib_irq_ctrl), in the channel configuration (16 sources): run by
# dv/mutants/run_mutant.sh inside the mutant's copy, where gold/ holds the original file and rtl/
# the mutated one. The read word is used only for the priority registers that exist (two words
# of eight sources each), whose eight fields are all assigned after the default; the word
# itself differs for the absent indices, so neither it nor the decode of its index is a match
# point, and eqy proves the module's outputs and state equal.
[gold]
read_slang --ignore-assertions -DSYNTHESIS -I rtl/pkg rtl/pkg/ib_pkg.sv rtl/pkg/ib_riscv_pkg.sv rtl/pkg/ib_if_pkg.sv rtl/irq/ib_irq_prio_tree.sv rtl/irq/ib_irq_stack.sv gold/rtl/irq/ib_irq_ctrl.sv dv/mutants/ib_irq_ctrl_channel.sv --top ib_irq_ctrl_channel
prep -flatten -top ib_irq_ctrl_channel

[gate]
read_slang --ignore-assertions -DSYNTHESIS -I rtl/pkg rtl/pkg/ib_pkg.sv rtl/pkg/ib_riscv_pkg.sv rtl/pkg/ib_if_pkg.sv rtl/irq/ib_irq_prio_tree.sv rtl/irq/ib_irq_stack.sv rtl/irq/ib_irq_ctrl.sv dv/mutants/ib_irq_ctrl_channel.sv --top ib_irq_ctrl_channel
prep -flatten -top ib_irq_ctrl_channel

# The word and the decode of its index are inside the read data's partition, not cut points:
# the proof needs that a priority register is selected only for an index that exists.
[match *]
gold-nomatch *prio_word*
gate-nomatch *prio_word*
gold-nomatch *prio_index*
gate-nomatch *prio_index*
gold-nomatch *prio_reg*
gate-nomatch *prio_reg*

# One partition: every matched net in one group, so that one SAT problem decides the module
# (thousands of one-bit partitions take far longer).
[collect *]
group *

# Every partition is combinational between matched registers: Yosys' SAT solver decides each.
[strategy sat]
use sat
depth 1

# Unit tests of the decoder and the execute units (ALU, branch unit, multiplier, divider).
# Each test builds with Verilator into $(BUILD)/tb/exec/<name>/ and writes the last
# "PASS <name>" or "FAIL <name>" line of its log to $(BUILD)/test/exec/<name>.result.
# The decoder test also needs riscv64-unknown-elf-as and -objdump; without them it fails.
TESTS_EXEC := alu branch mul mul_iter div div_r2 decoder

BUILD ?= build
VERILATOR ?= verilator
RISCV_PREFIX ?= riscv64-unknown-elf-
TB_EXEC_ISA := rv32imac_zicsr_zifencei_zba_zbb_zbs_zbkb_zicond_zicbom
TB_EXEC_SEED ?= 1
TB_EXEC_OBJ := $(BUILD)/tb/exec
TB_EXEC_OUT := $(BUILD)/test/exec

TB_EXEC_RTL := rtl/pkg/ib_pkg.sv rtl/pkg/ib_riscv_pkg.sv rtl/pkg/ib_if_pkg.sv \
  rtl/decode/ib_decoder.sv rtl/execute/ib_alu_clz.sv rtl/execute/ib_alu_bitmanip.sv \
  rtl/execute/ib_alu.sv rtl/execute/ib_branch_unit.sv rtl/execute/ib_mul.sv \
  rtl/execute/ib_iter_unit_sva.sv rtl/execute/ib_mul_iter.sv rtl/execute/ib_div.sv
TB_EXEC_TB := dv/tb_exec/tb_exec_ref_pkg.sv
TB_EXEC_VFLAGS := --binary --timing --assert -j 2 -Wall \
  lint/verilator.vlt dv/tb_exec/tb_exec.vlt \
  --x-initial unique --x-assign unique -Irtl/pkg
TB_EXEC_RUN_FLAGS := +verilator+seed+$(TB_EXEC_SEED) +verilator+rand+reset+2

TEST_RESULTS_UNITS += $(TESTS_EXEC:%=$(TB_EXEC_OUT)/%.result)

# Keep the simulators between runs (they are intermediate files of the result rules).
.PRECIOUS: $(TB_EXEC_OBJ)/%/Vtb

.PHONY: test-exec
test-exec: $(TESTS_EXEC:%=$(TB_EXEC_OUT)/%.result)
	@cat $^

# A test may run another test's bench with other parameters (TB_EXEC_USES_<name>).
TB_EXEC_USES_div_r2 := dv/tb_exec/tb_div.sv
TB_EXEC_USES_mul_iter := dv/tb_exec/tb_div.sv
$(TB_EXEC_OBJ)/div_r2/Vtb: $(TB_EXEC_USES_div_r2)
$(TB_EXEC_OBJ)/mul_iter/Vtb: $(TB_EXEC_USES_mul_iter)

$(TB_EXEC_OBJ)/%/Vtb: $(TB_EXEC_RTL) $(TB_EXEC_TB) dv/tb_exec/tb_%.sv \
    dv/tb_exec/tb_exec.vlt
	@mkdir -p $(@D)
	@echo "verilator: tb_$*"
	@$(VERILATOR) $(TB_EXEC_VFLAGS) --Mdir $(@D) --top-module tb_$* -o Vtb \
	  $(TB_EXEC_RTL) $(TB_EXEC_TB) $(TB_EXEC_USES_$*) dv/tb_exec/tb_$*.sv > $(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

# Run one test; a crash or a log without a verdict is a failure.
define tb_exec_verdict
grep -E '^(PASS|FAIL) ' $(TB_EXEC_OUT)/$(1).log | tail -n 1 > $(TB_EXEC_OUT)/$(1).result; \
[ -s $(TB_EXEC_OUT)/$(1).result ] \
  || echo "FAIL $(1) (no verdict, see $(TB_EXEC_OUT)/$(1).log)" > $(TB_EXEC_OUT)/$(1).result
endef

$(TB_EXEC_OUT)/%.result: $(TB_EXEC_OBJ)/%/Vtb FORCE
	@mkdir -p $(@D)
	@$< $(TB_EXEC_RUN_FLAGS) > $(@D)/$*.log 2>&1; $(call tb_exec_verdict,$*)

# Decoder: random words from the test itself, classified by the GNU disassembler.
$(TB_EXEC_OUT)/decoder.result: $(TB_EXEC_OBJ)/decoder/Vtb FORCE
	@mkdir -p $(@D)
	@set -o pipefail; d=$(TB_EXEC_OBJ)/decoder; \
	{ $< $(TB_EXEC_RUN_FLAGS) +gen=$$d/words.s \
	  && $(RISCV_PREFIX)as -march=$(TB_EXEC_ISA) -mabi=ilp32 $$d/words.s -o $$d/words.o \
	  && $(RISCV_PREFIX)objdump -d -M no-aliases,numeric $$d/words.o \
	     | awk -F'\t' '/^ *[0-9a-f]+:\t/ { gsub(/ /, "", $$2); print $$2, $$3 }' \
	     > $$d/vectors.txt; } > $(@D)/decoder.log 2>&1 \
	  || { echo "disassembler vectors could not be made"; rm -f $$d/vectors.txt; } \
	     >> $(@D)/decoder.log; \
	$< $(TB_EXEC_RUN_FLAGS) +vectors=$$d/vectors.txt >> $(@D)/decoder.log 2>&1; \
	$(call tb_exec_verdict,decoder)

FORCE:

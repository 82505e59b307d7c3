# Unit tests of the common cells (rtl/common). From the repository root:
#   make -f dv/tb_common/tb_common.mk build/test/common/<name>.result
# Each test builds with Verilator into $(BUILD)/test/common/<name>/, runs from random initial
# state on a fixed seed with assertions on, and writes its last "PASS <name>" or "FAIL <name>"
# line to the .result file; a failed build, a crash, a failed assertion (the run stops) or a
# log without a verdict gives a FAIL line.
TESTS_COMMON := tb_fifo tb_arb tb_secded tb_cdc tb_cdc_reset tb_ram tb_ram_asap7 \
  tb_instr_gen

BUILD ?= build
VERILATOR ?= verilator
TB_COMMON_SEED ?= 1
RISCV_PREFIX ?= riscv64-unknown-elf-
SPIKE ?= $(BUILD)/venv/bin/spike
TB_COMMON_OUT := $(BUILD)/test/common

# Warnings are on and fatal: lint/verilator.vlt waives for the cells what make lint waives,
# dv/tb_common/tb_common.vlt the benches' own (each with its reason).
# --no-sched-zero-delay: the testbenches have no zero delays (faster scheduling).
TB_COMMON_VFLAGS := --binary --assert --timing -Wall lint/verilator.vlt \
  dv/tb_common/tb_common.vlt --x-initial unique --x-assign unique --timescale 1ns/1ps \
  --no-sched-zero-delay -j 2
TB_COMMON_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TB_COMMON_SEED)

# Testbench files per test, after rtl/common/common.f; the top module is tb_ram for both RAM
# tests and the test's name otherwise.
TB_COMMON_DIR := dv/tb_common
TB_COMMON_FILES_tb_fifo := $(TB_COMMON_DIR)/tb_fifo_check.sv $(TB_COMMON_DIR)/tb_fifo.sv
TB_COMMON_FILES_tb_arb := $(TB_COMMON_DIR)/tb_arb_check.sv $(TB_COMMON_DIR)/tb_arb.sv
TB_COMMON_FILES_tb_secded := $(TB_COMMON_DIR)/tb_secded.sv
TB_COMMON_FILES_tb_cdc := $(TB_COMMON_DIR)/tb_cdc_fifo_check.sv $(TB_COMMON_DIR)/tb_cdc.sv
TB_COMMON_FILES_tb_cdc_reset := $(TB_COMMON_DIR)/tb_cdc_reset.sv
TB_COMMON_FILES_tb_ram := $(TB_COMMON_DIR)/tb_ram_check.sv $(TB_COMMON_DIR)/tb_ram.sv
# The macro models of the shapes tb_ram selects. The models of fakeram7_256x34 and
# fakeram7_128x64, which it does not select, are left out: with either one present Verilator
# 5.052 stops with an internal fault while it builds this bench (seen, not analysed); the
# netlist test (syn/syn.mk) reads every model with Icarus Verilog.
TB_RAM_ASAP7_MODELS := $(filter-out %/fakeram7_256x34.sv %/fakeram7_128x64.sv,\
  $(wildcard $(TB_COMMON_DIR)/asap7/*.sv))
TB_COMMON_FILES_tb_ram_asap7 := +define+IB_ASAP7 $(TB_RAM_ASAP7_MODELS) $(TB_COMMON_FILES_tb_ram)
TB_COMMON_TOP_tb_ram_asap7 := tb_ram
# The instruction-stream generator (dv/env) with the GNU binutils and Spike; its classes take
# the top-level bench's waivers (dv/tb/ib_tb.vlt).
TB_COMMON_FILES_tb_instr_gen := dv/tb/ib_tb.vlt -Irtl/pkg -Idv/env \
  rtl/pkg/ib_pkg.sv rtl/pkg/ib_riscv_pkg.sv rtl/pkg/ib_if_pkg.sv $(TB_COMMON_DIR)/tb_instr_gen.sv
TB_COMMON_RUN_tb_instr_gen := +work=$(TB_COMMON_OUT)/tb_instr_gen/work +spike=$(SPIKE) \
  +riscv_prefix=$(RISCV_PREFIX)

TEST_RESULTS_UNITS += $(TESTS_COMMON:%=$(TB_COMMON_OUT)/%.result)
# The generator's test runs Spike (made when missing by dv/dv.mk).
$(TB_COMMON_OUT)/tb_instr_gen.result: | $(SPIKE)

.PHONY: test-common
test-common: $(TESTS_COMMON:%=$(TB_COMMON_OUT)/%.result)
	@cat $^

$(TB_COMMON_OUT)/%.result: FORCE
	@mkdir -p $(TB_COMMON_OUT)/$*
	@d=$(TB_COMMON_OUT)/$*; \
	if $(VERILATOR) $(TB_COMMON_VFLAGS) -f rtl/common/common.f $(TB_COMMON_FILES_$*) \
	    --top-module $(or $(TB_COMMON_TOP_$*),$*) --Mdir $$d -o $* > $$d/build.log 2>&1; then \
	  mkdir -p $$d/work; $$d/$* $(TB_COMMON_RUN_FLAGS) $(TB_COMMON_RUN_$*) > $$d/sim.log 2>&1; \
	  grep -E '^(PASS|FAIL) ' $$d/sim.log | tail -n 1 > $@; \
	  [ -s $@ ] || echo "FAIL $* (no verdict, see $$d/sim.log)" > $@; \
	else \
	  echo "FAIL $* (build failed, see $$d/build.log)" > $@; \
	fi; \
	cat $@

FORCE:

# Unit tests of the fault collector (rtl/fault). From the repository root:
#   make -f dv/tb_fault/tb_fault.mk build/test/fault/<name>.result
# Each test builds with Verilator into $(BUILD)/test/fault/<name>/, runs from random initial
# state on a fixed seed with assertions on, and writes its last "PASS <name>" or "FAIL <name>"
# line to the .result file; a failed build, a crash, a failed assertion or a log without a
# verdict gives a FAIL line.
TESTS_FAULT := tb_fault_axi tb_fault_axi_i tb_fault_axi_wdead tb_fault_log tb_fault_wdt \
  tb_fault_pp tb_fault_queue tb_fault_esc

BUILD ?= build
VERILATOR ?= verilator
TB_FAULT_SEED ?= 1
TB_FAULT_OUT := $(BUILD)/test/fault

# Warnings are on and fatal: lint/verilator.vlt waives for the design what make lint waives,
# dv/tb_fault/tb_fault.vlt the benches' own (each with its reason).
TB_FAULT_VFLAGS := --binary --assert --timing -Wall lint/verilator.vlt dv/tb_fault/tb_fault.vlt \
  --x-initial unique --x-assign unique --timescale 1ns/1ps -j 2
TB_FAULT_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TB_FAULT_SEED)
TB_FAULT_FILES := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/fault/fault.f
# Extra bench files per test (the instruction-master variant instantiates tb_fault_axi).
TB_FAULT_EXTRA_tb_fault_axi_i := dv/tb_fault/tb_fault_axi.sv

TEST_RESULTS_UNITS += $(TESTS_FAULT:%=$(TB_FAULT_OUT)/%.result)

.PHONY: test-fault
test-fault: $(TESTS_FAULT:%=$(TB_FAULT_OUT)/%.result)
	@cat $^

$(TB_FAULT_OUT)/%.result: FORCE
	@mkdir -p $(TB_FAULT_OUT)/$*
	@d=$(TB_FAULT_OUT)/$*; \
	if $(VERILATOR) $(TB_FAULT_VFLAGS) $(TB_FAULT_FILES) $(TB_FAULT_EXTRA_$*) dv/tb_fault/$*.sv \
	    --top-module $* --Mdir $$d -o $* > $$d/build.log 2>&1; then \
	  $$d/$* $(TB_FAULT_RUN_FLAGS) > $$d/sim.log 2>&1; \
	  grep -E '^(PASS|FAIL) ' $$d/sim.log | tail -n 1 > $@; \
	  [ -s $@ ] || echo "FAIL $* (no verdict, see $$d/sim.log)" > $@; \
	else \
	  echo "FAIL $* (build failed, see $$d/build.log)" > $@; \
	fi; \
	cat $@

FORCE:

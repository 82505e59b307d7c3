# Unit testbench of the TCM controllers (ib_tcm) and the AXI slave (ib_axi_slave).
# One simulator per configuration in $(BUILD)/tb/tcm/<cfg>/; each test runs it with
# +test=<test> and writes the last "PASS <name>" or "FAIL <name>" line of its log to
# $(BUILD)/test/tcm/<name>.result, <name> being <test>_<cfg>. The perf tests print the
# measured dma_write_beats_per_cycle and dtcm_core_wait_max_cycles.
TB_TCM_TESTS := axi_basic axi_random mixed ecc ecc_guard ecc_addr reset perf
TB_TCM_CFGS := ftl channel
TESTS_TCM := $(foreach c,$(TB_TCM_CFGS),$(TB_TCM_TESTS:%=%_$(c)))

BUILD ?= build
VERILATOR ?= verilator
TB_TCM_SEED ?= 1
TB_TCM_OBJ := $(BUILD)/tb/tcm
TB_TCM_OUT := $(BUILD)/test/tcm

TB_TCM_RTL_F := rtl/pkg/pkg.f rtl/common/common.f rtl/tcm/tcm.f
TB_TCM_RTL := $(shell cat $(TB_TCM_RTL_F) 2> /dev/null | grep -v '^+')
TB_TCM_TB := dv/tb_tcm/tb_tcm_types_pkg.sv dv/tb_tcm/tb_tcm_ctrl_if.sv \
  dv/tb_tcm/tb_tcm_axi_if.sv dv/tb_tcm/tb_tcm_port_if.sv dv/tb_tcm/tb_tcm_pkg.sv \
  dv/tb_tcm/tb_tcm_top.sv
TB_TCM_CLASSES := $(wildcard dv/tb_tcm/tcm_*.sv)
TB_TCM_VFLAGS := --binary --timing --assert -j 2 -Wall \
  lint/verilator.vlt dv/tb_tcm/tb_tcm.vlt \
  --timescale 1ns/1ps --x-initial unique --x-assign unique -Idv/tb_tcm
TB_TCM_RUN_FLAGS := +verilator+seed+$(TB_TCM_SEED) +verilator+rand+reset+2

TEST_RESULTS_UNITS += $(TESTS_TCM:%=$(TB_TCM_OUT)/%.result)

.PRECIOUS: $(TB_TCM_OBJ)/%/Vtb

.PHONY: test-tcm
test-tcm: $(TESTS_TCM:%=$(TB_TCM_OUT)/%.result)
	@cat $^

$(TB_TCM_OBJ)/ftl/Vtb: TB_TCM_DEFINES :=
$(TB_TCM_OBJ)/channel/Vtb: TB_TCM_DEFINES := +define+TB_TCM_CHANNEL

$(TB_TCM_OBJ)/%/Vtb: $(TB_TCM_RTL) $(TB_TCM_TB) $(TB_TCM_CLASSES) dv/tb_tcm/tb_tcm.vlt
	@mkdir -p $(@D)
	@echo "verilator: tb_tcm ($*)"
	@$(VERILATOR) $(TB_TCM_VFLAGS) $(TB_TCM_DEFINES) --Mdir $(@D) --top-module tb_tcm_top \
	  -o Vtb $(foreach f,$(TB_TCM_RTL_F),-f $(f)) $(TB_TCM_TB) > $(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

# Run one test; a crash or a log without a verdict is a failure.
define tb_tcm_run
@mkdir -p $(TB_TCM_OUT)
@$(1) +test=$(2) $(TB_TCM_RUN_FLAGS) > $(TB_TCM_OUT)/$(3).log 2>&1; \
grep -E '^(PASS|FAIL) ' $(TB_TCM_OUT)/$(3).log | tail -n 1 > $(TB_TCM_OUT)/$(3).result; \
[ -s $(TB_TCM_OUT)/$(3).result ] \
  || echo "FAIL $(3) (no verdict, see $(TB_TCM_OUT)/$(3).log)" > $(TB_TCM_OUT)/$(3).result
endef

$(TB_TCM_OUT)/%_ftl.result: $(TB_TCM_OBJ)/ftl/Vtb FORCE
	$(call tb_tcm_run,$<,$*,$*_ftl)

$(TB_TCM_OUT)/%_channel.result: $(TB_TCM_OBJ)/channel/Vtb FORCE
	$(call tb_tcm_run,$<,$*,$*_channel)

# Unit tests of the frontend (ib_frontend): one Verilator build per configuration (ftl,
# channel) into $(BUILD)/tb/frontend/<cfg>/, one run per test; each writes the last
# "PASS <name>" or "FAIL <name>" line of its log to $(BUILD)/test/frontend/<name>.result.
# Every test runs on both configurations, except predictor_nested: its four control-transfer
# sites need four BTB ways for the reference predictor's expectations (channel has two).
# Every ftl test also runs with IB_ASAP7 (<name>_asap7): the predictor tables are then the
# fakeregfile models of dv/tb_common/asap7 behind ib_ram_1r1w (channel's stay flops).
# frontend_gshare[_channel|_asap7]: ib_gshare alone (dv/tb_frontend/tb_gshare.sv), its own build.
TB_FE_TESTS := stream throughput backpressure ecc ecc_random outside icache icache_rate1 \
  icache_rate4 predictor predictor_random rewrite
TESTS_FRONTEND := $(TB_FE_TESTS:%=frontend_%) frontend_predictor_nested \
  $(TB_FE_TESTS:%=frontend_%_channel) $(TB_FE_TESTS:%=frontend_%_asap7) \
  frontend_predictor_nested_asap7 frontend_gshare frontend_gshare_channel frontend_gshare_asap7

BUILD ?= build
VERILATOR ?= verilator
TB_FE_SEED ?= 1
TB_FE_OBJ := $(BUILD)/tb/frontend
TB_FE_OUT := $(BUILD)/test/frontend
TB_FE_FILES := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/frontend/frontend.f \
  dv/tb_frontend/fe_if.sv dv/tb_frontend/tb_frontend_pkg.sv dv/tb_frontend/fe_assertions.sv \
  dv/tb_frontend/tb_frontend.sv
TB_FE_DEPS := $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/frontend/*.sv rtl/*/*.f \
  dv/tb_frontend/*.sv dv/tb_frontend/*.svh dv/tb_frontend/*.vlt)
TB_FE_VFLAGS := --binary --timing --assert -j 2 -Wall \
  lint/verilator.vlt dv/tb_frontend/tb_frontend.vlt \
  --x-initial unique --x-assign unique -Irtl/pkg -Idv/tb_frontend
TB_FE_RUN_FLAGS := +verilator+seed+$(TB_FE_SEED) +verilator+rand+reset+2

TEST_RESULTS_UNITS += $(TESTS_FRONTEND:%=$(TB_FE_OUT)/%.result)

.PHONY: test-frontend
# Fails when any frontend test fails.
test-frontend: $(TESTS_FRONTEND:%=$(TB_FE_OUT)/%.result)
	@cat $^
	@! grep -q -v '^PASS ' $^

.PRECIOUS: $(TB_FE_OBJ)/ftl/Vtb $(TB_FE_OBJ)/channel/Vtb $(TB_FE_OBJ)/ftl_asap7/Vtb \
  $(TB_FE_OBJ)/gshare_%/Vtb
TB_FE_MACROS := $(wildcard dv/tb_common/asap7/fakeregfile_*.sv) \
  dv/tb_common/asap7/tb_asap7_regfile_model.sv

$(TB_FE_OBJ)/ftl/Vtb: $(TB_FE_DEPS)
	@mkdir -p $(@D)
	@echo "verilator: tb_frontend (ftl)"
	@$(VERILATOR) $(TB_FE_VFLAGS) --Mdir $(@D) --top-module tb_frontend -o Vtb $(TB_FE_FILES) \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

$(TB_FE_OBJ)/channel/Vtb: $(TB_FE_DEPS)
	@mkdir -p $(@D)
	@echo "verilator: tb_frontend (channel)"
	@$(VERILATOR) $(TB_FE_VFLAGS) +define+TB_FRONTEND_CHANNEL --Mdir $(@D) \
	  --top-module tb_frontend -o Vtb $(TB_FE_FILES) > $(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

# A crash or a log without a verdict is a failure.
define tb_fe_run
@mkdir -p $(TB_FE_OUT)
@$(1) +test=$(2) $(TB_FE_RUN_FLAGS) > $(TB_FE_OUT)/$(3).log 2>&1; \
grep -E '^(PASS|FAIL) ' $(TB_FE_OUT)/$(3).log | tail -n 1 > $(TB_FE_OUT)/$(3).result; \
[ -s $(TB_FE_OUT)/$(3).result ] \
  || echo "FAIL $(3) (no verdict, see $(TB_FE_OUT)/$(3).log)" > $(TB_FE_OUT)/$(3).result
endef

$(TB_FE_OBJ)/ftl_asap7/Vtb: $(TB_FE_DEPS) $(TB_FE_MACROS)
	@mkdir -p $(@D)
	@echo "verilator: tb_frontend (ftl, IB_ASAP7)"
	@$(VERILATOR) $(TB_FE_VFLAGS) +define+IB_ASAP7 --Mdir $(@D) --top-module tb_frontend -o Vtb \
	  $(TB_FE_FILES) $(TB_FE_MACROS) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

# ib_gshare alone: configuration ftl, channel or ftl with the macro models.
TB_GSHARE_DEFINES_ftl :=
TB_GSHARE_DEFINES_channel := +define+TB_FRONTEND_CHANNEL
TB_GSHARE_DEFINES_asap7 := +define+IB_ASAP7 $(TB_FE_MACROS)
TB_GSHARE_FILES := -f rtl/pkg/pkg.f -f rtl/common/common.f rtl/frontend/ib_frontend_pkg.sv \
  rtl/frontend/ib_gshare.sv dv/tb_frontend/tb_gshare.sv

$(TB_FE_OBJ)/gshare_%/Vtb: $(TB_FE_DEPS) $(TB_FE_MACROS)
	@mkdir -p $(@D)
	@echo "verilator: tb_gshare ($*)"
	@$(VERILATOR) $(TB_FE_VFLAGS) $(TB_GSHARE_DEFINES_$*) --Mdir $(@D) --top-module tb_gshare \
	  -o Vtb $(TB_GSHARE_FILES) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

$(TB_FE_OUT)/frontend_gshare.result: $(TB_FE_OBJ)/gshare_ftl/Vtb FORCE
	$(call tb_fe_run,$<,gshare,frontend_gshare)

$(TB_FE_OUT)/frontend_gshare_channel.result: $(TB_FE_OBJ)/gshare_channel/Vtb FORCE
	$(call tb_fe_run,$<,gshare,frontend_gshare_channel)

$(TB_FE_OUT)/frontend_gshare_asap7.result: $(TB_FE_OBJ)/gshare_asap7/Vtb FORCE
	$(call tb_fe_run,$<,gshare,frontend_gshare_asap7)

$(TB_FE_OUT)/frontend_%_asap7.result: $(TB_FE_OBJ)/ftl_asap7/Vtb FORCE
	$(call tb_fe_run,$<,$*,frontend_$*_asap7)

$(TB_FE_OUT)/frontend_%_channel.result: $(TB_FE_OBJ)/channel/Vtb FORCE
	$(call tb_fe_run,$<,$*,frontend_$*_channel)

$(TB_FE_OUT)/frontend_%.result: $(TB_FE_OBJ)/ftl/Vtb FORCE
	$(call tb_fe_run,$<,$*,frontend_$*)

FORCE:

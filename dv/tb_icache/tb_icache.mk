# Smoke bench of the I-cache (ib_icache): one Verilator build per configuration (ftl,
# channel) into $(BUILD)/tb/icache/<cfg>/, one run per test; each writes the last
# "PASS <name>" or "FAIL <name>" line of its log to $(BUILD)/test/icache/<name>.result.
TB_IC_TESTS := random parity parity_transient stuck stuck_tag prefetch_page maint throughput \
  walk_resume
TESTS_ICACHE := $(TB_IC_TESTS:%=icache_%) $(TB_IC_TESTS:%=icache_%_channel)

BUILD ?= build
VERILATOR ?= verilator
TB_IC_SEED ?= 1
TB_IC_OBJ := $(BUILD)/tb/icache
TB_IC_OUT := $(BUILD)/test/icache
TB_IC_FILES := -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/icache/icache.f \
  dv/tb_icache/tb_icache_pkg.sv dv/tb_icache/tb_icache_mem.sv dv/tb_icache/tb_icache.sv
TB_IC_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*.svh rtl/common/*.sv rtl/icache/*.sv \
  rtl/*/*.f dv/tb_icache/*.sv dv/tb_icache/*.svh dv/tb_icache/*.vlt)
TB_IC_VFLAGS := --binary --timing --assert -j 2 -Wall \
  lint/verilator.vlt dv/tb_icache/tb_icache.vlt \
  --x-initial unique --x-assign unique -Irtl/pkg -Idv/tb_icache
TB_IC_RUN_FLAGS := +verilator+seed+$(TB_IC_SEED) +verilator+rand+reset+2

TEST_RESULTS_UNITS += $(TESTS_ICACHE:%=$(TB_IC_OUT)/%.result)

.PHONY: test-icache
# Fails when any I-cache test fails.
test-icache: $(TESTS_ICACHE:%=$(TB_IC_OUT)/%.result)
	@cat $^
	@! grep -q -v '^PASS ' $^

.PRECIOUS: $(TB_IC_OBJ)/ftl/Vtb $(TB_IC_OBJ)/channel/Vtb

# One explicit rule per configuration, as in tb_frontend.mk: with one pattern rule for both,
# make ran the channel results with the ftl build.
$(TB_IC_OBJ)/ftl/Vtb: $(TB_IC_DEPS)
	@mkdir -p $(@D)
	@echo "verilator: tb_icache (ftl)"
	@$(VERILATOR) $(TB_IC_VFLAGS) --Mdir $(@D) --top-module tb_icache -o Vtb $(TB_IC_FILES) \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

$(TB_IC_OBJ)/channel/Vtb: $(TB_IC_DEPS)
	@mkdir -p $(@D)
	@echo "verilator: tb_icache (channel)"
	@$(VERILATOR) $(TB_IC_VFLAGS) +define+TB_ICACHE_CHANNEL --Mdir $(@D) --top-module tb_icache \
	  -o Vtb $(TB_IC_FILES) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

# A crash or a log without a verdict is a failure.
define tb_ic_run
@mkdir -p $(TB_IC_OUT)
@$(1) +test=$(2) $(TB_IC_RUN_FLAGS) > $(TB_IC_OUT)/$(3).log 2>&1; \
grep -E '^(PASS|FAIL) ' $(TB_IC_OUT)/$(3).log | tail -n 1 > $(TB_IC_OUT)/$(3).result; \
[ -s $(TB_IC_OUT)/$(3).result ] \
  || echo "FAIL $(3) (no verdict, see $(TB_IC_OUT)/$(3).log)" > $(TB_IC_OUT)/$(3).result
endef

$(TB_IC_OUT)/icache_%_channel.result: $(TB_IC_OBJ)/channel/Vtb FORCE
	$(call tb_ic_run,$<,$*,icache_$*_channel)

$(TB_IC_OUT)/icache_%.result: $(TB_IC_OBJ)/ftl/Vtb FORCE
	$(call tb_ic_run,$<,$*,icache_$*)

FORCE:

# model.mk: the reference model's standalone driver and its cross-check against Spike.
#
# $(BUILD)/model/ib_model_run runs a bare-metal ELF and writes a Spike-format commit trace.
# For every program of MODEL_SPIKE_PROGS (the directed ISA programs of dv/tests/cases/isa/ and
# the FTL benchmark kernel, built for ftl by sw/sw.mk) the result rule runs Spike and the model
# and compares the two traces with dv/scripts/spike_compare.py; it passes when Spike and the
# model both exit with code 0 and the traces match. Results: $(BUILD)/test/model/<name>.result.
# The test bench links IB_MODEL_DPI_SRCS (the model with its DPI-C checker).
BUILD ?= build
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra
MODEL_OUT := $(BUILD)/model
MODEL_HDRS := dv/model/ib_model.h dv/model/ib_elf.h dv/model/ib_irq_model.h
IB_MODEL_SRCS := dv/model/ib_model.cc dv/model/ib_model_debug.cc dv/model/ib_irq_model.cc \
  dv/model/ib_elf.cc
IB_MODEL_DPI_SRCS := $(IB_MODEL_SRCS) dv/model/ib_model_dpi.cc
MODEL_RUN := $(MODEL_OUT)/ib_model_run
MODEL_SELFTEST := $(MODEL_OUT)/ib_model_selftest

# Spike: the project's ISA with Zicntr (cycle and instret), M and U modes, the ftl memory map.
# Spike takes the ISA from the device tree, so the platform's tree gets the same string.
SPIKE ?= $(BUILD)/venv/bin/spike
DTC ?= dtc
SPIKE_ISA := rv32imac_zicntr_zicsr_zifencei_zba_zbb_zbs_zbkb_zicond_zicbom_smrnmi
MODEL_SPIKE_DTB := $(MODEL_OUT)/spike_ftl.dtb
SPIKE_FLAGS := --isa=$(SPIKE_ISA) --priv=mu --pc=0x10000000 --dtb=$(MODEL_SPIKE_DTB) \
  -m0x10000000:0x20000,0x20000000:0x20000,0x40000000:0x1000
# Spike's boot ROM retires five instructions before the program: the model's counters start
# there so that reads of mcycle and minstret agree.
MODEL_RUN_FLAGS := --itcm=0x20000 --dtcm=0x20000 --counters=5
MODEL_SPIKE_TIMEOUT := 120

MODEL_ISA_TESTS := rv32i m a c zba zbb zbs zbkb zicond csr traps
MODEL_SPIKE_PROGS := $(MODEL_ISA_TESTS:%=isa/%) ftl_bench
MODEL_RESULTS := $(foreach p,$(MODEL_SPIKE_PROGS),$(BUILD)/test/model/$(subst /,_,$(p)).result) \
  $(BUILD)/test/model/model_selftest.result
TEST_RESULTS_UNITS += $(MODEL_RESULTS)

.PHONY: model model-check
model: $(MODEL_RUN)

model-check: $(MODEL_RESULTS)
	@cat $^

$(MODEL_RUN): $(IB_MODEL_SRCS) dv/model/ib_model_run.cc $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(IB_MODEL_SRCS) dv/model/ib_model_run.cc

$(MODEL_SELFTEST): $(IB_MODEL_DPI_SRCS) dv/model/ib_model_selftest.cc $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(IB_MODEL_DPI_SRCS) dv/model/ib_model_selftest.cc

# The DPI checker replays programs recorded by a second model, with and without a changed
# field, and the platform checks that Spike cannot make (dv/model/ib_model_selftest.cc).
MODEL_SELFTEST_ELFS := $(BUILD)/sw/ftl/isa/traps.elf $(BUILD)/sw/ftl/isa/c.elf \
  $(BUILD)/sw/ftl/isa/a.elf $(BUILD)/sw/ftl/ftl_bench.elf
$(BUILD)/test/model/model_selftest.result: $(MODEL_SELFTEST) $(MODEL_SELFTEST_ELFS) FORCE
	@mkdir -p $(@D)
	@$(MODEL_SELFTEST) $(MODEL_OUT)/selftest_prog.elf $(MODEL_SELFTEST_ELFS) \
	  > $(MODEL_OUT)/selftest.log 2>&1; \
	  tail -n 1 $(MODEL_OUT)/selftest.log | grep -E '^(PASS|FAIL) ' > $@ \
	  || echo "FAIL model_selftest (crashed or no verdict)" > $@

$(MODEL_SPIKE_DTB): dv/tests/cases/spike/ftl.dts
	@mkdir -p $(@D)
	sed 's/riscv,isa = "[^"]*"/riscv,isa = "$(SPIKE_ISA)"/' $< | $(DTC) -q -I dts -O dtb -o $@

# One Spike-compared program: $(1) is its path under dv/tests/cases without the extension.
define MODEL_SPIKE_RULE
$(BUILD)/test/model/$(subst /,_,$(1)).result: $(BUILD)/sw/ftl/$(1).elf $(MODEL_RUN) \
    $(MODEL_SPIKE_DTB) dv/scripts/spike_compare.py FORCE | $(SPIKE)
	@mkdir -p $$(@D) $(MODEL_OUT)/$$(dir $(1))
	@elf=$$<; out=$(MODEL_OUT)/$(1); name=$(subst /,_,$(1)); \
	  tohost=0x$$$$($(SW_NM) $$$$elf | awk '$$$$3 == "tohost" { print $$$$1 }'); \
	  timeout $(MODEL_SPIKE_TIMEOUT) $(SPIKE) $(SPIKE_FLAGS) --log-commits $$$$elf \
	    > $$$$out.spike.out 2> $$$$out.spike.log; s=$$$$?; \
	  $(MODEL_RUN) $(MODEL_RUN_FLAGS) --trace=$$$$out.model.log $$$$elf \
	    > $$$$out.model.out 2>&1; m=$$$$?; \
	  python3 dv/scripts/spike_compare.py --tohost=$$$$tohost $$$$out.spike.log \
	    $$$$out.model.log > $$$$out.compare 2>&1; c=$$$$?; \
	  if [ $$$$s -eq 0 ] && [ $$$$m -eq 0 ] && [ $$$$c -eq 0 ]; then \
	    echo "PASS $$$$name ($$$$(head -n 1 $$$$out.compare))" > $$@; \
	  else \
	    echo "FAIL $$$$name (spike exit $$$$s, model exit $$$$m, $$$$(head -n 1 $$$$out.compare))" \
	      > $$@; \
	  fi
endef
$(foreach p,$(MODEL_SPIKE_PROGS),$(eval $(call MODEL_SPIKE_RULE,$(p))))

# Ibadan-CPU core complex. Targets: lint, test, elab, run, bench, and the sign-off checks
# coverage, formal and mutants (README.md, doc/verification.rst).
SHELL := /bin/bash
.DEFAULT_GOAL := help
CFGS := ftl channel
BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

.PHONY: help lint lint-verilator lint-slang lint-format test elab run bench clean formal
help:
	@echo "make lint | test | elab | run [PROG=<name|elf>] [CFG=ftl|channel] | bench"
	@echo "make coverage | formal | mutants   (sign-off checks, doc/verification.rst)"

# ------------------------------------------------------------------------------------------------
# lint: Verilator -Wall and slang on each shipped configuration, Verible format check
# ------------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for cfg in $(CFGS); do \
	  echo "verilator --lint-only -Wall: $$cfg"; \
	  $(VERILATOR) --lint-only -Wall --top-module ib_top lint/verilator.vlt -f rtl/$$cfg.f \
	    || exit 1; \
	done

lint-slang:
	@for cfg in $(CFGS); do \
	  echo "slang: $$cfg"; \
	  $(SLANG) --top ib_top -f rtl/$$cfg.f --error-limit=20 -Werror -q || exit 1; \
	done

lint-format:
	@echo "verible-verilog-format --verify: $(words $(SV_SOURCES)) files"
	@bad=0; for f in $(SV_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile=lint/verible_format.flags --verify $$f > /dev/null 2>&1 \
	    || { echo "needs formatting: $$f"; bad=1; }; \
	done; exit $$bad

# ------------------------------------------------------------------------------------------------
# elab: Yosys reads the whole design per configuration; fails on latches, combinational loops,
# undriven or multiply driven nets
# ------------------------------------------------------------------------------------------------
elab: $(foreach c,$(CFGS),$(BUILD)/elab/$(c).log)

$(BUILD)/elab/%.log: FORCE
	@mkdir -p $(@D)
	@echo "yosys elaboration: $*"
	@$(YOSYS) -q -l $@ -p "read_slang --ignore-assertions --top ib_top -f rtl/$*.f; \
	  hierarchy -check -top ib_top; proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert" > /dev/null || { tail -30 $@; exit 1; }

# ------------------------------------------------------------------------------------------------
# test: every self-checking test; each writes build/test/.../<name>.result (PASS or FAIL line)
# ------------------------------------------------------------------------------------------------
-include dv/tb_common/tb_common.mk
-include dv/tb_exec/tb_exec.mk
-include dv/tb_frontend/tb_frontend.mk
-include dv/tb_tcm/tb_tcm.mk
-include dv/tb_dcache/tb_dcache.mk
-include dv/tb_fault/tb_fault.mk
-include dv/tb_icache/tb_icache.mk
-include sw/sw.mk
-include dv/model/model.mk
-include dv/dv.mk
include dv/debug/debug.mk
-include syn/syn.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# Every figure of `make bench` that has a target from the requirements is a test: it passes
# when the measured figure meets its target, and fails when it misses it or is not measured.
# The programs are built first, so that the bench's own make call does not build them again
# beside the test runs.
BENCH_LOG := $(BUILD)/test/bench.log
BENCH_RESULTS := $(foreach m,$(BENCH_METRICS),$(if $(filter none,$(firstword \
  $(BENCH_TARGET_$(m)))),,$(BUILD)/test/bench/$(m).result))
TEST_RESULTS := $(BUILD)/test/lint/bad_cfg.result $(TEST_RESULTS_UNITS) $(TEST_RESULTS_TOP) \
  $(BENCH_RESULTS)

$(BENCH_LOG): $(call tb_bin,ftl) $(foreach r,$(BENCH_RUNS),$(call bench_elf,$(subst :, ,$(r)))) \
    FORCE
	@mkdir -p $(@D)
	@$(MAKE) --no-print-directory bench > $@ 2>&1 || true

$(BUILD)/test/bench/%.result: $(BENCH_LOG)
	@mkdir -p $(@D)
	@line=$$(grep -E '^$*: ' $< | tail -n 1); case "$$line" in \
	  *" pass") echo "PASS bench_$* ($$line)" ;; \
	  "") echo "FAIL bench_$* (not measured)" ;; \
	  *) echo "FAIL bench_$* ($$line)" ;; esac > $@
	@cat $@

# An illegal configuration must stop elaboration with a message naming the field.
$(BUILD)/test/lint/bad_cfg.result: FORCE
	@mkdir -p $(@D)
	@if $(SLANG) --top ib_bad_cfg_top -f rtl/ib_top.f dv/tests/cases/bad_cfg/ib_bad_cfg_top.sv \
	    > $(@D)/bad_cfg.log 2>&1; then echo "FAIL bad_cfg (elaborated)" > $@; \
	  elif grep -q 'ib_cfg_t.IcacheBytes' $(@D)/bad_cfg.log; then echo "PASS bad_cfg" > $@; \
	  else echo "FAIL bad_cfg (no message naming IcacheBytes)" > $@; fi

test:
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k $(TEST_RESULTS) || true
	@dv/scripts/summary.sh -s $(TB_SEED) dv/known_failing.txt $(TEST_RESULTS)

# ------------------------------------------------------------------------------------------------
# Sign-off checks (doc/verification.rst): make coverage (dv/dv.mk), make mutants
# (dv/mutants/mutants.mk) and make formal, every SymbiYosys proof of dv/formal; it fails on any
# result that is not a proof.
# ------------------------------------------------------------------------------------------------
formal: $(FORMAL_RESULTS)
	@for f in $^; do grep -q '^PASS ' $$f || { echo "formal: $$f is not a proof"; exit 1; }; done

clean:
	rm -rf $(BUILD)/elab $(BUILD)/test $(BUILD)/tb $(BUILD)/sw

FORCE:

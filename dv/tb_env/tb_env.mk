# tb_env.mk: unit tests of the test bench's own components (dv/env), before the top level gives
# them traffic; included by dv/dv.mk.
#   build/test/env/tb_axi_mem.result   the AXI memory agent, its error injection and checker
TB_ENV_OUT := $(BUILD)/test/env
# The waivers of the top-level bench (dv/tb/ib_tb.vlt) cover the same classes here.
TB_ENV_VFLAGS := --binary --timing -Wall --timescale 1ns/1ps -Idv/env -Idv/tb \
  $(wildcard lint/verilator.vlt) dv/tb/ib_tb.vlt dv/tb_env/tb_env.vlt
TEST_RESULTS_UNITS += $(TB_ENV_OUT)/tb_axi_mem.result

$(TB_ENV_OUT)/tb_axi_mem.result: dv/tb_env/tb_axi_mem.sv dv/tb_env/tb_axi_mem_pkg.sv dv/tb/ib_axi_if.sv \
    $(wildcard dv/env/ib_axi_*.sv dv/env/ib_mem_image.sv dv/env/ib_tb_cfg.sv) FORCE
	@mkdir -p $(TB_ENV_OUT)/tb_axi_mem
	@d=$(TB_ENV_OUT)/tb_axi_mem; \
	if $(VERILATOR) $(TB_ENV_VFLAGS) dv/tb/ib_axi_if.sv dv/tb_env/tb_axi_mem_pkg.sv \
	    dv/tb_env/tb_axi_mem.sv --top-module tb_axi_mem --Mdir $$d -o tb_axi_mem > $$d/build.log 2>&1; then \
	  $$d/tb_axi_mem +verilator+seed+1 > $$d/sim.log 2>&1; \
	  grep -E '^(PASS|FAIL) ' $$d/sim.log | tail -n 1 > $@; \
	  [ -s $@ ] || echo "FAIL tb_axi_mem (no verdict, see $$d/sim.log)" > $@; \
	else \
	  echo "FAIL tb_axi_mem (build failed, see $$d/build.log)" > $@; \
	fi; \
	cat $@

# debug.mk: the test bench's JTAG path for real debuggers (included by the Makefile after
# dv/dv.mk): the TAP and debug transport model and its remote_bitbang server (DPI-C) go into
# the top-level bench; debug_openocd drives the debug module with OpenOCD 0.12 and debug_gdb
# with gdb-multiarch through OpenOCD's GDB server (ib_test_debug_openocd, ib_test_debug_gdb).
# Both fail when the tool is not installed.
DBG_TB_SOURCES := dv/debug/ib_jtag_rbb.sv dv/debug/ib_jtag_dtm.sv
DBG_TB_CC := dv/debug/ib_rbb_server.cc
TB_SOURCES := $(DBG_TB_SOURCES) $(TB_SOURCES)
TB_MODEL_SOURCES += $(DBG_TB_CC)
$(foreach c,$(CFGS),$(call tb_bin,$(c))): $(DBG_TB_SOURCES) $(DBG_TB_CC)

# The debugger's files and the programs; the GDB test loads debug_gdb.elf over debug_gdb_boot.
DBG_CLIENT_FILES := dv/debug/openocd.cfg dv/debug/debug_openocd.tcl dv/debug/debug_gdb.gdb
$(foreach c,$(CFGS),$(BUILD)/test/top/$(c)/debug_openocd.result \
  $(BUILD)/test/top/$(c)/debug_gdb.result): $(DBG_CLIENT_FILES)
$(foreach c,$(CFGS),$(eval $(BUILD)/test/top/$(c)/debug_gdb.result: $(BUILD)/sw/$(c)/debug_gdb.elf))

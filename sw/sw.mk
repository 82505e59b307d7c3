# sw.mk: bare-metal programs. build/sw/<cfg>/<name>.elf and its disassembly .dis from
# dv/tests/cases/<name>.S or .c, linked with the start-up code and the driver of sw/ (its
# interrupt-controller part after the program, so that it moves no program code).
SW_CC ?= riscv64-unknown-elf-gcc
SW_OBJDUMP ?= riscv64-unknown-elf-objdump
SW_NM ?= riscv64-unknown-elf-nm
SW_ARCH := rv32imac_zicsr_zifencei_zba_zbb_zbs_zbkb_zicond_zicbom
SW_CFLAGS := -march=$(SW_ARCH) -mabi=ilp32 -O2 -g -Wall -Wextra -ffreestanding -fno-common \
  -Isw/include -Isw --specs=picolibc.specs
# ITCM holds code and writable data (.itcm_data) in one segment, hence no RWX warning.
SW_LDFLAGS := -nostartfiles -static -Lsw -Wl,--gc-sections -Wl,--no-warn-rwx-segments
SW_DEPS := sw/crt0.S sw/ib_drv.c sw/ib_irq_drv.c sw/ib_drv.h sw/include/ib_regs.h sw/link_common.ld
SW_DEFINE_ftl := -DIB_CFG_FTL
SW_DEFINE_channel := -DIB_CFG_CHANNEL
SW_CASES_DIR := dv/tests/cases

define SW_CFG_RULES
$(BUILD)/sw/$(1)/%.elf: $(SW_CASES_DIR)/%.S $(SW_DEPS) sw/link_$(1).ld
	@mkdir -p $$(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_DEFINE_$(1)) $(SW_LDFLAGS) -Tsw/link_$(1).ld -o $$@ \
	  sw/crt0.S sw/ib_drv.c $$< sw/ib_irq_drv.c
	$(SW_OBJDUMP) -d $$@ > $$(@:.elf=.dis)
$(BUILD)/sw/$(1)/%.elf: $(SW_CASES_DIR)/%.c $(SW_DEPS) sw/link_$(1).ld
	@mkdir -p $$(@D)
	$(SW_CC) $(SW_CFLAGS) $(SW_DEFINE_$(1)) $(SW_LDFLAGS) -Tsw/link_$(1).ld -o $$@ \
	  sw/crt0.S sw/ib_drv.c $$< sw/ib_irq_drv.c
	$(SW_OBJDUMP) -d $$@ > $$(@:.elf=.dis)
endef
$(foreach c,ftl channel,$(eval $(call SW_CFG_RULES,$(c))))

.PRECIOUS: $(BUILD)/sw/%.elf

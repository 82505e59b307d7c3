// crt0.S: start-up code for bare-metal programs on the Ibadan-CPU core complex.
//
// Clears every register, sets gp, tp and sp, installs the default trap entry in mtvec, opens
// PMP region 0 over the whole address space, sets mnstatus.NMIE (interrupts and the NMI are
// held off until then), zeroes .bss and calls main. Nothing is copied:
// the host loads .data in place into DTCM. main's return value r ends the test with tohost =
// (r << 1) | 1 (r = 0 is a pass). The trap entry
// saves the caller-saved registers and calls the hook in ib_trap_hook (sw/ib_drv.h) with mcause,
// mepc and mtval; the hook returns the address to resume at. The NMI enters at the same address
// (Smrnmi, mnstatus.NMIE = 0 there): the hook gets mncause, mnepc and 0, and the entry returns
// with mnret; it first points mnevec at an entry of its own, so that an exception inside the
// NMI handler (which goes to mnevec) is handled as an exception and returns into it with mret.
// With no hook, the test ends with code IB_EXIT_TRAP_BASE + mcause
// (IB_EXIT_IRQ_BASE + cause for an interrupt or the NMI; both nonzero modulo 256).
#include "ib_regs.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  // Registers are not reset in hardware: give every one a known value, so that a register
  // saved before it is written (the trap entry saves all caller-saved registers) is defined.
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la tp, __tls_base
  la sp, __stack_top
  la t0, ib_trap_entry
  csrw mtvec, t0
  // PMP region 0: NAPOT over the whole address space with R, W and X, so that U-mode code may
  // run and access memory (with every region OFF, U-mode has no access at all). Programs that
  // test the PMP reprogram the regions.
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  // mnstatus.NMIE (Smrnmi) resets to 0, which holds off the NMI and every interrupt and
  // makes mstatus.MPRV count as clear: the trap entry is installed, so set it. (The checker's
  // compare of this instruction's CSR write checks the reset value.)
  csrsi mnstatus, 8
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sw zero, 0(t0)
  addi t0, t0, 4
  j 1b
2:
  li a0, 0
  li a1, 0
  call main
  slli a0, a0, 1
  ori a0, a0, 1
  j ib_exit_raw

// End of test with code 0 (ib_pass) or with the code in a0 (ib_fail), for assembly tests.
  .globl ib_pass
ib_pass:
  li a0, 0
  .globl ib_fail
ib_fail:
  slli a0, a0, 1
  ori a0, a0, 1

// End of test with the tohost value in a0: the high word first, then the low word.
  .globl ib_exit_raw
ib_exit_raw:
  la t0, tohost
  sw zero, 4(t0)
  sw a0, 0(t0)
3:
  j 3b

// Restores the registers saved by the trap entry and frees its frame.
  .macro IB_TRAP_RESTORE
  lw ra, 0(sp)
  lw t0, 4(sp)
  lw t1, 8(sp)
  lw t2, 12(sp)
  lw a0, 16(sp)
  lw a1, 20(sp)
  lw a2, 24(sp)
  lw a3, 28(sp)
  lw a4, 32(sp)
  lw a5, 36(sp)
  lw a6, 40(sp)
  lw a7, 44(sp)
  lw t3, 48(sp)
  lw t4, 52(sp)
  lw t5, 56(sp)
  lw t6, 60(sp)
  addi sp, sp, 64
  .endm

// Saves the caller-saved registers in a new frame.
  .macro IB_TRAP_SAVE
  addi sp, sp, -64
  sw ra, 0(sp)
  sw t0, 4(sp)
  sw t1, 8(sp)
  sw t2, 12(sp)
  sw a0, 16(sp)
  sw a1, 20(sp)
  sw a2, 24(sp)
  sw a3, 28(sp)
  sw a4, 32(sp)
  sw a5, 36(sp)
  sw a6, 40(sp)
  sw a7, 44(sp)
  sw t3, 48(sp)
  sw t4, 52(sp)
  sw t5, 56(sp)
  sw t6, 60(sp)
  .endm

// Default trap entry (direct mode: 4-byte aligned).
  .align 2
  .globl ib_trap_entry
ib_trap_entry:
  IB_TRAP_SAVE
  // mnstatus.NMIE is 0 here only for the NMI: an exception while NMIE is 0 goes to mnevec.
  csrr t1, mnstatus
  andi t1, t1, 8
  beqz t1, ib_nmi_entry
ib_trap_exception:
  csrr a0, mcause
  csrr a1, mepc
  csrr a2, mtval
  la t0, ib_trap_hook
  lw t0, 0(t0)
  beqz t0, ib_trap_unhandled
  jalr t0
  csrw mepc, a0
  IB_TRAP_RESTORE
  mret

ib_nmi_entry:
  // An exception inside the NMI handler (hook included) enters at ib_rnmi_exc_entry. Written
  // here, not at start-up: only the NMI path needs it (mnevec, 0x7C8, doc/irq.rst "NMI").
  la t0, ib_rnmi_exc_entry
  csrw 0x7C8, t0
  csrr a0, mncause
  csrr a1, mnepc
  li a2, 0
  la t0, ib_trap_hook
  lw t0, 0(t0)
  beqz t0, ib_trap_unhandled
  jalr t0
  csrw mnepc, a0
  IB_TRAP_RESTORE
  .word 0x70200073  // mnret (Smrnmi), which the toolchain does not assemble for this ISA string

// RNMI exception entry (mnevec): an exception while mnstatus.NMIE is 0, handled as any
// exception; its mret returns into the NMI handler.
  .align 2
  .globl ib_rnmi_exc_entry
ib_rnmi_exc_entry:
  IB_TRAP_SAVE
  j ib_trap_exception


ib_trap_unhandled:
  andi t1, a0, IB_EXIT_CAUSE_MASK
  bltz a0, 4f
  addi t1, t1, IB_EXIT_TRAP_BASE
  j 5f
4:
  addi t1, t1, IB_EXIT_IRQ_BASE
5:
  slli a0, t1, 1
  ori a0, a0, 1
  j ib_exit_raw

// Hook called by the trap entry (sw/ib_drv.h); 0 = none.
  .section .bss
  .align 2
  .globl ib_trap_hook
ib_trap_hook:
  .skip 4

// End-of-test words of the host interface (64-bit each, as Spike's HTIF expects).
  .section .tohost, "aw", @progbits
  .align 3
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0

// periph_err: peripheral accesses with wait states and error answers (run with random wait
// states, +periph_wait). The sequencer registers read back what was written, also right behind
// a posted store and after a store into an error word. A load of one of the peripheral model's
// error words (0x4000_0D00..0x4000_0D0F) takes a precise load access fault (5, mtval the load's
// address) and leaves its destination unchanged; a store there retires (it is posted; the test
// bench checks its error event) and changes nothing, so a later load of the word faults again.
// fence completes behind an erroneous posted store. The hook checks cause and address (codes
// 100, 101) and skips the instruction; code = check number.
#include "ib_test.h"

#define ERR_WORD (IB_PERIPH_BASE + 0xD00)

  .section .bss
  .align 3
pe_expect:
  .skip 12                  // cause, address, trap count

#define EXPECT(cause, addr) \
  la t0, pe_expect;         \
  li t1, cause;             \
  sw t1, 0(t0);             \
  li t1, addr;              \
  sw t1, 4(t0)

#define COUNT_IS(n, code) TRAP_COUNT_IS(pe_expect, n, code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(pe_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  li s0, IB_SEQ_REG_BASE
  li s1, ERR_WORD

  // Stores and loads under wait states, a load right behind a posted store
  li t0, 0x11223344
  sw t0, 0(s0)
  lw a1, 0(s0)
  CHECK_EQ(a1, 0x11223344, 1)
  li t0, 0x55
  sb t0, 5(s0)
  li t0, 0x6677
  sh t0, 6(s0)
  lw a2, 4(s0)
  CHECK_EQ(a2, 0x66775500, 2)

  // Loads of an error word fault precisely
  li a3, 0x3c3c
  EXPECT(IB_EXC_LOAD_ACCESS, ERR_WORD)
  lw a3, 0(s1)
  CHECK_EQ(a3, 0x3c3c, 3)
  COUNT_IS(1, 4)
  EXPECT(IB_EXC_LOAD_ACCESS, ERR_WORD + 5)
  lbu a3, 5(s1)
  addi a4, a3, 1
  CHECK_EQ(a4, 0x3c3d, 5)
  COUNT_IS(2, 6)

  // A store to an error word is posted: no trap; the next accesses wait for its answer
  li t0, 0x99
  sw t0, 8(s1)
  li t0, 0xabcd
  sw t0, 8(s0)
  lw a5, 8(s0)
  CHECK_EQ(a5, 0xabcd, 7)
  COUNT_IS(2, 8)
  sh t0, 12(s1)
  fence
  EXPECT(IB_EXC_LOAD_ACCESS, ERR_WORD + 8)
  lw a3, 8(s1)
  COUNT_IS(3, 9)

  // Back-to-back loads and stores of the registers in program order
  li t0, 1
  li t1, 2
  sw t0, 16(s0)
  sw t1, 20(s0)
  lw a1, 20(s0)
  lw a2, 16(s0)
  add a3, a1, a2
  CHECK_EQ(a3, 3, 10)
  TEST_PASS

pe_hook:
  TRAP_HOOK(pe_expect, a2)

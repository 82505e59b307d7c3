// illegal_instr: reserved and unimplemented encodings raise an illegal-instruction exception
// (cause 2) with the instruction bits in mtval; the hook skips the instruction. Encodings: a
// zero halfword, a reserved compressed encoding (c.lwsp to x0), a custom-3 opcode, a
// floating-point load (no F extension), a write to the read-only mhartid, an unimplemented CSR,
// and an illegal instruction right behind an ALU instruction: an instruction with a decode
// exception is serializing (doc/backend.rst, pairing classes), so it issues alone and traps in
// slot 0 after the older one retired; the symbol ib_trap_slot0_illegal makes the test bench
// check that it did. The hook checks cause and mtval (codes 100, 101); the test checks the
// count (code = check number).
#include "ib_test.h"

  .section .bss
  .align 2
il_expect:
  .skip 12                  // cause, mtval, trap count

#define EXPECT_BITS(bits)    \
  la t0, il_expect;          \
  li t1, IB_EXC_ILLEGAL_INSTR; \
  sw t1, 0(t0);              \
  li t1, bits;               \
  sw t1, 4(t0)

#define COUNT_IS(n, code) TRAP_COUNT_IS(il_expect, n, code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(illegal_hook)

  EXPECT_BITS(0x0000)
  .hword 0x0000
  COUNT_IS(1, 1)

  EXPECT_BITS(0x4002)
  .hword 0x4002             // c.lwsp x0, 0(sp): reserved
  COUNT_IS(2, 2)

  EXPECT_BITS(0x0000007b)
  .word 0x0000007b          // custom-3 opcode
  COUNT_IS(3, 3)

  EXPECT_BITS(0x00002007)
  .word 0x00002007          // flw f0, 0(x0)
  COUNT_IS(4, 4)

  EXPECT_BITS(0xf1409073)
  csrw mhartid, ra          // read-only CSR
  COUNT_IS(5, 5)

  EXPECT_BITS(0x7ff02573)
  csrr a0, 0x7ff            // no such CSR
  COUNT_IS(6, 6)

  // Behind an ALU instruction: the older instruction retires, the illegal one traps alone
  EXPECT_BITS(0x0000007b)
  li a4, 0
  addi a4, zero, 9
ib_trap_slot0_illegal:
  .word 0x0000007b
  CHECK_EQ(a4, 9, 7)
  COUNT_IS(7, 8)

  // In a loop
  li s2, 4
1:
  EXPECT_BITS(0x00002007)
  .word 0x00002007
  addi s2, s2, -1
  bnez s2, 1b
  COUNT_IS(11, 9)
  TEST_PASS

illegal_hook:
  TRAP_HOOK(il_expect, a2)

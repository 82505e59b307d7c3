// tcm_access: data accesses to both TCMs and access faults outside them. 64 consecutive DTCM
// words (every bank) written and read back; halfwords and bytes across a word; accesses 16
// bytes apart (one bank) alternating loads and stores; the last word of DTCM; constants read
// from .rodata in ITCM (words, halfwords, bytes); ITCM data written and read back. Loads past the
// end of ITCM and DTCM and from the core-local register window (not built) raise a load access
// fault (5), a store outside every region a store access fault (7), with the address in mtval;
// the hook checks cause and address (codes 100, 101) and skips the instruction.
#include "ib_test.h"

  .section .bss
  .align 3
tcm_buf:
  .skip 256
tcm_expect:
  .skip 12                  // cause, address, trap count

  .section .rodata
  .align 2
tcm_const:
  .word 0xdeadbeef
  .word 0x0badf00d
  .hword 0x8001
  .hword 0x7ffe
  .byte 0x80, 0x01, 0xff, 0x7f

  .section .itcm_data, "aw", @progbits
  .align 3
tcm_itcm:
  .skip 32

#define EXPECT(cause, addr) \
  la t0, tcm_expect;        \
  li t1, cause;             \
  sw t1, 0(t0);             \
  li t1, addr;              \
  sw t1, 4(t0)

#define COUNT_IS(n, code) TRAP_COUNT_IS(tcm_expect, n, code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(tcm_hook)
  la s0, tcm_buf

  // 64 consecutive words: write all, then read all
  li t0, 0
  mv t1, s0
1:
  li t2, 0x01010101
  mul t3, t0, t2
  li t2, 0x5a5a5a5a
  xor t3, t3, t2
  sw t3, 0(t1)
  addi t1, t1, 4
  addi t0, t0, 1
  li t2, 64
  blt t0, t2, 1b
  li t0, 0
  mv t1, s0
  li s2, 0
2:
  lw t3, 0(t1)
  add s2, s2, t3
  addi t1, t1, 4
  addi t0, t0, 1
  li t2, 64
  blt t0, t2, 2b
  CHECK_EQ(s2, 0xf7f7f7e0, 1)

  // Halfwords and bytes across one word
  li t0, 0x8899aabb
  sw t0, 0(s0)
  lh a1, 0(s0)
  lhu a2, 2(s0)
  lb a3, 1(s0)
  lbu a4, 3(s0)
  CHECK_EQ(a1, 0xffffaabb, 2)
  CHECK_EQ(a2, 0x8899, 3)
  CHECK_EQ(a3, 0xffffffaa, 4)
  CHECK_EQ(a4, 0x88, 5)
  sb zero, 0(s0)
  sh zero, 2(s0)
  lw a1, 0(s0)
  CHECK_EQ(a1, 0x0000aa00, 6)

  // One bank: addresses 16 bytes apart, alternating
  li t0, 0x11
  sw t0, 16(s0)
  lw a1, 0(s0)
  li t0, 0x22
  sw t0, 32(s0)
  lw a2, 16(s0)
  li t0, 0x33
  sw t0, 48(s0)
  lw a3, 32(s0)
  lw a4, 48(s0)
  CHECK_EQ(a2, 0x11, 7)
  CHECK_EQ(a3, 0x22, 8)
  CHECK_EQ(a4, 0x33, 9)

  // The last word of DTCM
  li s1, IB_DTCM_BASE + IB_DTCM_BYTES - 4
  li t0, 0x1a57
  sw t0, 0(s1)
  lw a1, 0(s1)
  CHECK_EQ(a1, 0x1a57, 10)

  // Constants in ITCM (.rodata)
  la s1, tcm_const
  lw a1, 0(s1)
  lw a2, 4(s1)
  lh a3, 8(s1)
  lhu a4, 10(s1)
  lb a5, 12(s1)
  lbu a6, 14(s1)
  CHECK_EQ(a1, 0xdeadbeef, 11)
  CHECK_EQ(a2, 0x0badf00d, 12)
  CHECK_EQ(a3, 0xffff8001, 13)
  CHECK_EQ(a4, 0x7ffe, 14)
  CHECK_EQ(a5, 0xffffff80, 15)
  CHECK_EQ(a6, 0xff, 16)

  // ITCM data written and read back
  la s1, tcm_itcm
  li t0, 0xfeedface
  sw t0, 0(s1)
  li t0, 0xab
  sb t0, 5(s1)
  lw a1, 0(s1)
  lbu a2, 5(s1)
  lw a3, 4(s1)
  CHECK_EQ(a1, 0xfeedface, 17)
  CHECK_EQ(a2, 0xab, 18)
  CHECK_EQ(a3, 0x0000ab00, 19)

  // Access faults
  li a1, 0x3e3e
  EXPECT(IB_EXC_LOAD_ACCESS, IB_DTCM_BASE + IB_DTCM_BYTES)
  li s1, IB_DTCM_BASE + IB_DTCM_BYTES
  lw a1, 0(s1)
  CHECK_EQ(a1, 0x3e3e, 20)
  COUNT_IS(1, 21)
  EXPECT(IB_EXC_LOAD_ACCESS, IB_ITCM_BASE + IB_ITCM_BYTES + 8)
  li s1, IB_ITCM_BASE + IB_ITCM_BYTES
  lbu a1, 8(s1)
  COUNT_IS(2, 22)
  EXPECT(IB_EXC_LOAD_ACCESS, IB_SYSREG_BASE + 0x5000)
  li s1, IB_SYSREG_BASE + 0x5000      // system-register block 5: no target, err
  lw a1, 0(s1)
  COUNT_IS(3, 23)
  EXPECT(IB_EXC_STORE_ACCESS, 0x30000010)
  li s1, 0x30000000
  sw a1, 16(s1)
  COUNT_IS(4, 24)
  TEST_PASS

tcm_hook:
  TRAP_HOOK(tcm_expect, a2)

// pmp_user_mem.S: U-mode fetches from the cacheable Memory region under the PMP (doc/pmp.rst,
// "Fetch check": the checks of I-cache requests wait in a FIFO for their responses), run by
// ib_test_icache. Regions: 0 NAPOT over the second 4 KiB page of .mem_text (R only: no
// execution), 1 NAPOT over the whole address space (R, W, X). In U-mode:
// (1) a call into the first page runs and returns (a miss, then a hit);
// (2) a call into the denied page takes an instruction access fault (cause 1) with mepc and
//     mtval = the entry, and nothing of it retires;
// (3) a 32-bit instruction at the last halfword of the allowed page, whose upper half lies in
//     the denied page, faults with mepc = its address and mtval = its address + 2; the
//     compressed instruction before it retires;
// (4) M-mode runs the denied page (no lock: the region does not apply to M), which leaves its
//     line in the I-cache; the U-mode call of (2) then faults again on the hit.
// U-mode asks for services with ecall (a7 = 3: return in M-mode). The hook checks cause (code
// 100), mepc (101) and mtval (102) and resumes at the expectation's address.
#include "ib_test.h"
#include "pmp_expect.h"

#define DENIED_PAGE 0x80001000
#define PAGE_NAPOT_4K ((DENIED_PAGE | 0x7ff) >> 2)
#define SVC_MACHINE 3

PMP_EXPECT_RECORD

  .text
  .globl main
main:
  SET_TRAP_HOOK(hook)
  .option push
  .option norvc
  li t0, PAGE_NAPOT_4K
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | (PMP_NAPOT | PMP_R)
  csrw pmpcfg0, t0
  li s5, 0                              // round: 0 before (4), 1 after
round:
  ENTER_USER(user_main)

user_main:
  // (1) The allowed page
  li a0, 5
  call mem_ok
  CHECK_EQ(a0, 12, 1)
  li a0, 1
  call mem_ok
  CHECK_EQ(a0, 8, 2)
  // (2) The denied page
  la s2, mem_denied
  EXPECT(IB_EXC_INSTR_ACCESS, mem_denied, s2, u_denied_done)
  li a0, 0
  call mem_denied
u_denied_done:
  CHECK_EQ(a0, 0, 3)                    // nothing of mem_denied retired
  // (3) Straddling the boundary
  la s2, straddle_hi
  addi s3, s2, 2
  EXPECT(IB_EXC_INSTR_ACCESS, straddle_hi, s3, u_straddle_done)
  li a0, 0
  call straddle
u_straddle_done:
  CHECK_EQ(a0, 1, 4)                    // the compressed addi before it retired
  li a7, SVC_MACHINE
  ecall

  // M-mode
  bnez s5, done
  COUNT_IS(2, 5)
  // (4) M-mode runs the denied page: its line is now in the I-cache
  li a0, 0
  call mem_denied
  CHECK_EQ(a0, 0x77, 6)
  li s5, 1
  j round
done:
  COUNT_IS(4, 7)
  .option pop
  TEST_PASS

// Services for U-mode (ecall from U), else the checked trap of pmp_expect.
hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 5f
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  addi a0, a1, 4
  ret
5:
  PMP_EXPECT_CHECK

// ------------------------------------------------------------------------------------------------
// Code in Memory: mem_ok in the first page, straddle at its end, mem_denied in the second.
// ------------------------------------------------------------------------------------------------
  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
mem_ok:
  addi a0, a0, 3
  slli t0, a0, 0
  addi a0, t0, 4
  ret

  .org 0xffc
straddle:
  .option rvc
  c.addi a0, 1
  .option norvc
straddle_hi:
  addi a0, a0, 0x100                    // 0x8000_0ffe..0x8000_1001: upper half denied
  ret

mem_denied:
  li a0, 0x77
  ret
  .option pop

// pmp_machine.S: PMP seen from machine mode (regions 0-3, present in every configuration).
// 1. WARL fields of pmpcfg (W without R reads back clear, bits 6:5 read 0) and pmpaddr (all
//    32 bits kept, granularity 4 bytes).
// 2. An unlocked region without permissions has no effect on M-mode loads and stores.
// 3. Locked regions apply to M-mode: region 1 NAPOT (16 bytes, R) over ro_buf, region 3 TOR
//    (R) from pmpaddr2 to pmpaddr3 over tor_buf with region 2 OFF: loads pass, stores and AMOs
//    take a store access fault (cause 7, mtval = the address), the word after the TOR range
//    is writable. Writes to a locked pmpcfg byte and pmpaddr are ignored, and the locked TOR
//    region 3 also locks pmpaddr2; region 2's own pmpcfg byte stays writable.
// 4. Region 0, NAPOT (8 bytes, R, locked), denies execution of the 8 bytes at fetch_deny:
//    a function that returns just before them runs (their prefetch does not trap); a 32-bit
//    instruction whose upper half lies in them faults with mepc = its PC and mtval = PC + 2;
//    a call into them faults with mtval = the target; a 32-bit instruction that starts in
//    their last halfword faults with mtval = its PC.
// The hook checks cause (code 100), mepc (101) and mtval (102) against the expectation and
// resumes at its resume address, or, when that is 0, at the caller (the interrupted ra).
#include "ib_test.h"

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NA4 0x10
#define PMP_NAPOT 0x18
#define PMP_L 0x80

  .section .bss
  .align 2
pm_expect:
  .skip 20                  // cause, mepc, mtval, resume address, trap count

  .data
  .balign 16
free_buf:
  .word 0, 0, 0, 0
ro_buf:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
tor_buf:
  .word 0x55555555, 0x66666666
tor_end:
  .word 0

// Expect a trap of cause at the instruction at epc_label with mtval tval_reg; resume at
// resume_label (0: at the caller).
#define EXPECT(cause, epc_label, tval_reg, resume) \
  la t0, pm_expect;                                \
  li t1, cause;                                    \
  sw t1, 0(t0);                                    \
  la t1, epc_label;                                \
  sw t1, 4(t0);                                    \
  sw tval_reg, 8(t0);                              \
  la t1, resume;                                   \
  sw t1, 12(t0)

// As EXPECT, resuming at the caller.
#define EXPECT_CALL(cause, epc_label, tval_reg) \
  la t0, pm_expect;                             \
  li t1, cause;                                 \
  sw t1, 0(t0);                                 \
  la t1, epc_label;                             \
  sw t1, 4(t0);                                 \
  sw tval_reg, 8(t0);                           \
  sw zero, 12(t0)

#define COUNT_IS(n, code) \
  la t0, pm_expect;       \
  lw t1, 16(t0);          \
  CHECK_EQ(t1, n, code)

  .text
  .globl main
main:
  SET_TRAP_HOOK(pm_hook)
  // mstatus.MPRV applies only while mnstatus.NMIE is set (Smrnmi); NMIE resets to 0.
  csrsi mnstatus, 8
  .option push
  .option norvc

  // 1. WARL fields on region 0 (unlocked; the start-up code opened it over everything)
  csrw pmpcfg0, zero
  li t0, PMP_W
  csrw pmpcfg0, t0
  csrr a1, pmpcfg0
  CHECK_EQ(a1, 0, 1)
  li t0, 0x60 | PMP_NAPOT | PMP_X | PMP_W | PMP_R
  csrw pmpcfg0, t0
  csrr a1, pmpcfg0
  CHECK_EQ(a1, PMP_NAPOT | PMP_X | PMP_W | PMP_R, 2)
  li t0, 0xfedcba98
  csrw pmpaddr1, t0
  csrr a1, pmpaddr1
  CHECK_EQ(a1, 0xfedcba98, 3)

  // 2. Region 1 without permissions, unlocked, over free_buf: M-mode is not affected
  la t2, free_buf
  srli t0, t2, 2
  ori t0, t0, 1             // NAPOT 16 bytes
  csrw pmpaddr1, t0
  li t0, (PMP_NAPOT << 8) | PMP_NAPOT | PMP_X | PMP_W | PMP_R
  csrw pmpcfg0, t0
  li t1, 0x5a5a5a5a
  sw t1, 4(t2)
  lw a1, 4(t2)
  CHECK_REGS(a1, t1, 4)
  amoadd.w a2, t1, (t2)
  lw a2, 0(t2)
  CHECK_REGS(a2, t1, 5)

  // 3. Locked data regions. Addresses first, then one write of pmpcfg0 locks regions 0, 1 and
  // 3 (region 0 is set up for part 4).
  la t0, fetch_deny
  srli t0, t0, 2            // NAPOT 8 bytes: bit 0 is 0 (fetch_deny is 8-byte aligned)
  csrw pmpaddr0, t0
  la t0, ro_buf
  srli t0, t0, 2
  ori t0, t0, 1
  csrw pmpaddr1, t0
  la t0, tor_buf
  srli t0, t0, 2
  csrw pmpaddr2, t0
  la t0, tor_end
  srli t0, t0, 2
  csrw pmpaddr3, t0
  li s1, ((PMP_L | PMP_TOR | PMP_R) << 24) | ((PMP_L | PMP_NAPOT | PMP_R) << 8) | \
         (PMP_L | PMP_NAPOT | PMP_R)
  csrw pmpcfg0, s1
  csrr a1, pmpcfg0
  CHECK_REGS(a1, s1, 6)

  la s2, ro_buf
  lw a1, 8(s2)
  CHECK_EQ(a1, 0x33333333, 7)
  addi s3, s2, 4
  EXPECT(IB_EXC_STORE_ACCESS, st_ro, s3, st_ro_done)
st_ro:
  sw zero, 4(s2)
st_ro_done:
  COUNT_IS(1, 8)
  lw a1, 4(s2)
  CHECK_EQ(a1, 0x22222222, 9)
  addi s3, s2, 12
  EXPECT(IB_EXC_STORE_ACCESS, amo_ro, s3, amo_ro_done)
amo_ro:
  amoswap.w a2, zero, (s3)
amo_ro_done:
  COUNT_IS(2, 10)
  lw a1, 12(s2)
  CHECK_EQ(a1, 0x44444444, 11)

  la s2, tor_buf
  lw a1, 4(s2)
  CHECK_EQ(a1, 0x66666666, 12)
  EXPECT(IB_EXC_STORE_ACCESS, st_tor, s2, st_tor_done)
st_tor:
  sh zero, 0(s2)
st_tor_done:
  COUNT_IS(3, 13)
  la s3, tor_end
  li t1, 0x77777777
  sw t1, 0(s3)              // the word after the TOR range: no match, allowed
  lw a1, 0(s3)
  CHECK_REGS(a1, t1, 14)

  // Locked CSRs ignore writes; region 2's pmpcfg byte is not locked.
  csrw pmpcfg0, zero
  csrr a1, pmpcfg0
  CHECK_REGS(a1, s1, 15)
  li t0, PMP_R << 16
  csrs pmpcfg0, t0
  csrr a1, pmpcfg0
  or t1, s1, t0
  CHECK_REGS(a1, t1, 16)
  csrw pmpcfg0, s1          // region 2 back to OFF, R clear (the locked bytes stay)
  csrr s4, pmpaddr1
  csrw pmpaddr1, zero
  csrr a1, pmpaddr1
  CHECK_REGS(a1, s4, 17)
  csrr s4, pmpaddr2
  csrw pmpaddr2, zero       // locked by the TOR region above it
  csrr a1, pmpaddr2
  CHECK_REGS(a1, s4, 18)
  csrr s4, pmpaddr3
  csrw pmpaddr3, zero
  csrr a1, pmpaddr3
  CHECK_REGS(a1, s4, 19)
  csrr s4, pmpaddr0
  csrw pmpaddr0, zero
  csrr a1, pmpaddr0
  CHECK_REGS(a1, s4, 20)

  // 4. Execution denied in the 8 bytes at fetch_deny
  call fetch_ok
  COUNT_IS(3, 21)
  li a0, 0
  la s3, fetch_deny
  EXPECT_CALL(IB_EXC_INSTR_ACCESS, fetch_straddle, s3)
  call fetch_straddle
  COUNT_IS(4, 22)
  CHECK_EQ(a0, 0, 23)
  la s3, fetch_inside
  EXPECT_CALL(IB_EXC_INSTR_ACCESS, fetch_inside, s3)
  call fetch_inside
  COUNT_IS(5, 24)
  la s3, fetch_upper
  EXPECT_CALL(IB_EXC_INSTR_ACCESS, fetch_upper, s3)
  call fetch_upper
  COUNT_IS(6, 25)
  CHECK_EQ(a0, 0, 26)
  call fetch_after
  CHECK_EQ(a0, 4, 27)
  .option pop
  TEST_PASS

  // Code around the denied 8 bytes: fetch_ok, 6 bytes of padding, fetch_straddle (its upper
  // half at fetch_deny), the denied halfwords, fetch_upper (starts in the last denied
  // halfword) and fetch_after, which runs.
  .balign 8
  .option push
  .option rvc
fetch_ok:
  c.jr ra
  c.nop
  c.nop
  .option norvc
fetch_straddle:
  addi a0, a0, 1
fetch_deny = fetch_straddle + 2
  .option rvc
  c.jr ra
fetch_inside:
  c.jr ra
  .option norvc
fetch_upper:
  addi a0, a0, 2
  .option rvc
  c.jr ra
fetch_after:
  c.li a0, 4
  c.jr ra
  .option pop

// Checks the trap against pm_expect and resumes at the resume address, or at the caller.
  .balign 4
pm_hook:
  la t0, pm_expect
  lw t1, 0(t0)
  bne a0, t1, 1f
  lw t1, 4(t0)
  bne a1, t1, 2f
  lw t1, 8(t0)
  bne a2, t1, 3f
  lw t1, 16(t0)
  addi t1, t1, 1
  sw t1, 16(t0)
  lw a0, 12(t0)
  bnez a0, 4f
  lw a0, 0(sp)              // the interrupted ra, saved by the trap entry
4:
  ret
1:
  li a0, 100
  j ib_fail
2:
  li a0, 101
  j ib_fail
3:
  li a0, 102
  j ib_fail

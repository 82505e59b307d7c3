// pmp_user.S: PMP and privilege checks of user mode (regions 0-3, unlocked).
// Regions: 0 NA4 over nox_fn (R only: no execution), 1 NAPOT over the first 8 KiB of ITCM (R,
// X: the code), 2 NA4 over ro_word (R), 3 TOR from ro_word to u_end (R, W). Region 2 is lower
// numbered than region 3, so ro_word is read-only while the rest of the TOR range is writable.
// In U-mode: loads, stores, an AMO and LR/SC in the TOR range pass; a store, an AMO and an SC
// to ro_word take store access faults, an LR passes; a load and a store outside every region
// fault (causes 5, 7); a call to a function that returns just before nox_fn runs, a call into
// nox_fn takes an instruction access fault; mstatus, cycle, instret and time are illegal until
// mcounteren enables them (time stays illegal: TM is left clear); wfi with mstatus.TW and mret
// are illegal. In M-mode with MPRV: MPP = U applies U-mode permissions to loads and stores,
// MPP = M does not, an mret back to M keeps MPRV, and mret to U clears it. U-mode asks M-mode for services with ecall
// (a7: 1 set mcounteren to a0, 2 set mstatus.TW, 3 return in M-mode, 4 read mstatus to a0).
// The hook checks cause (code 100), mepc (101) and mtval (102) against pu_expect.
#include "ib_test.h"

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NA4 0x10
#define PMP_NAPOT 0x18
#define MSTATUS_MPRV (1 << 17)
#define MSTATUS_TW (1 << 21)
#define MSTATUS_MPP (3 << 11)
#define ITCM_NAPOT_8K ((0x10000000 >> 2) | 0x3ff)
#define SVC_COUNTEREN 1
#define SVC_TW 2
#define SVC_MACHINE 3
#define SVC_MSTATUS 4

  .data
  .balign 16
ro_word:
  .word 0xabcd0123
ubuf:
  .word 0, 0, 0
pu_expect:                  // in the TOR range: U-mode code sets expectations too
  .word 0, 0, 0, 0, 0       // cause, mepc, mtval, resume address, trap count
u_end:
other_word:
  .word 0x600dbeef

#define EXPECT(cause, epc_label, tval_reg, resume) \
  la t0, pu_expect;                                \
  li t1, cause;                                    \
  sw t1, 0(t0);                                    \
  la t1, epc_label;                                \
  sw t1, 4(t0);                                    \
  sw tval_reg, 8(t0);                              \
  la t1, resume;                                   \
  sw t1, 12(t0)

// An illegal instruction at label (4-byte aligned): mtval is its encoding.
#define EXPECT_ILLEGAL(label, resume) \
  la t2, label;                       \
  lw t2, 0(t2);                       \
  EXPECT(IB_EXC_ILLEGAL_INSTR, label, t2, resume)

#define COUNT_IS(n, code) \
  la t0, pu_expect;       \
  lw t1, 16(t0);          \
  CHECK_EQ(t1, n, code)

#define SVC(n) \
  li a7, n;    \
  ecall

  .text
  .globl main
main:
  SET_TRAP_HOOK(pu_hook)
  // mstatus.MPRV applies only while mnstatus.NMIE is set (Smrnmi); NMIE resets to 0.
  csrsi mnstatus, 8
  .option push
  .option norvc
  csrw mcounteren, zero
  la t0, nox_fn
  srli t0, t0, 2
  csrw pmpaddr0, t0
  li t0, ITCM_NAPOT_8K
  csrw pmpaddr1, t0
  la t0, ro_word
  srli t0, t0, 2
  csrw pmpaddr2, t0
  la t0, u_end
  srli t0, t0, 2
  csrw pmpaddr3, t0
  li t0, ((PMP_TOR | PMP_W | PMP_R) << 24) | ((PMP_NA4 | PMP_R) << 16) | \
         ((PMP_NAPOT | PMP_X | PMP_R) << 8) | (PMP_NA4 | PMP_R)
  csrw pmpcfg0, t0

  // Enter U-mode
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_main
  csrw mepc, t0
  mret

  .balign 4
user_main:
  la s2, ubuf
  li t1, 0x12345678
  sw t1, 0(s2)
  lw a1, 0(s2)
  CHECK_REGS(a1, t1, 1)
  amoadd.w a2, t1, (s2)
  CHECK_REGS(a2, t1, 2)
  lw a3, 0(s2)
  CHECK_EQ(a3, 0x2468acf0, 3)
  lr.w a4, (s2)
  sc.w a5, t1, (s2)
  CHECK_EQ(a5, 0, 4)

  la s3, ro_word
  lw a1, 0(s3)
  CHECK_EQ(a1, 0xabcd0123, 5)
  EXPECT(IB_EXC_STORE_ACCESS, u_st_ro, s3, u_st_ro_done)
u_st_ro:
  sw zero, 0(s3)
u_st_ro_done:
  EXPECT(IB_EXC_STORE_ACCESS, u_amo_ro, s3, u_amo_ro_done)
u_amo_ro:
  amoswap.w a2, zero, (s3)
u_amo_ro_done:
  lr.w a4, (s3)
  CHECK_EQ(a4, 0xabcd0123, 6)
  EXPECT(IB_EXC_STORE_ACCESS, u_sc_ro, s3, u_sc_ro_done)
u_sc_ro:
  sc.w a5, t1, (s3)
u_sc_ro_done:
  COUNT_IS(3, 7)
  lw a1, 0(s3)
  CHECK_EQ(a1, 0xabcd0123, 8)

  la s4, other_word
  EXPECT(IB_EXC_LOAD_ACCESS, u_ld_other, s4, u_ld_other_done)
u_ld_other:
  lw a1, 0(s4)
u_ld_other_done:
  EXPECT(IB_EXC_STORE_ACCESS, u_st_other, s4, u_st_other_done)
u_st_other:
  sw zero, 0(s4)
u_st_other_done:
  COUNT_IS(5, 9)

  // Fetch
  call u_ok_fn
  la s5, nox_fn
  EXPECT(IB_EXC_INSTR_ACCESS, nox_fn, s5, u_fetch_done)
  call nox_fn
u_fetch_done:
  COUNT_IS(6, 10)

  // CSR access and counters
  EXPECT_ILLEGAL(u_csr_mstatus, u_csr_mstatus_done)
  .balign 4
u_csr_mstatus:
  csrr a1, mstatus
u_csr_mstatus_done:
  EXPECT_ILLEGAL(u_csr_cycle, u_csr_cycle_done)
  .balign 4
u_csr_cycle:
  csrr zero, cycle
u_csr_cycle_done:
  EXPECT_ILLEGAL(u_csr_instret, u_csr_instret_done)
  .balign 4
u_csr_instret:
  csrr zero, instret
u_csr_instret_done:
  COUNT_IS(9, 11)
  li a0, 5                  // CY and IR
  SVC(SVC_COUNTEREN)
  csrr zero, cycle
  csrr zero, cycleh
  csrr zero, instret
  csrr zero, instreth
  EXPECT_ILLEGAL(u_csr_time, u_csr_time_done)
  .balign 4
u_csr_time:
  csrr zero, time
u_csr_time_done:
  COUNT_IS(10, 12)

  // wfi with TW, mret
  SVC(SVC_TW)
  EXPECT_ILLEGAL(u_wfi, u_wfi_done)
  .balign 4
u_wfi:
  wfi
u_wfi_done:
  EXPECT_ILLEGAL(u_mret, u_mret_done)
  .balign 4
u_mret:
  mret
u_mret_done:
  COUNT_IS(12, 13)
  SVC(SVC_MACHINE)

  // Machine mode with MPRV
  li t0, MSTATUS_TW
  csrc mstatus, t0
  la s3, ro_word
  la s4, other_word
  EXPECT(IB_EXC_STORE_ACCESS, m_st_ro, s3, m_st_ro_done)
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  lw a1, 0(s3)              // U permissions: R
m_st_ro:
  sw zero, 0(s3)
m_st_ro_done:
  csrr a2, mstatus          // the trap entry's mret returned to M: MPRV stays, MPP = U
  li t0, MSTATUS_MPRV | MSTATUS_MPP
  and a2, a2, t0
  CHECK_EQ(a2, MSTATUS_MPRV, 14)
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  lw a1, 0(s4)              // MPP = M: M-mode permissions
  CHECK_EQ(a1, 0x600dbeef, 15)
  EXPECT(IB_EXC_LOAD_ACCESS, m_ld_other, s4, m_ld_other_done)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
m_ld_other:
  lw a1, 0(s4)
m_ld_other_done:
  COUNT_IS(14, 16)
  // mret to U clears MPRV
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_mprv
  csrw mepc, t0
  mret
  .balign 4
user_mprv:
  SVC(SVC_MSTATUS)
  li t0, MSTATUS_MPRV
  and a0, a0, t0
  CHECK_EQ(a0, 0, 17)
  SVC(SVC_MACHINE)
  csrr a1, mstatus
  li t0, MSTATUS_MPRV
  and a1, a1, t0
  CHECK_EQ(a1, 0, 18)
  .option pop
  TEST_PASS

  // Code around the execute-denied word: u_ok_fn returns just before it.
  .balign 8
  .option push
  .option rvc
u_ok_fn:
  c.nop
  c.nop
  c.nop
  c.jr ra
nox_fn:
  c.jr ra
  c.nop
  .option pop

// Services for U-mode (ecall from U), else the checked trap of pu_expect.
  .balign 4
pu_hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 5f
  li t0, SVC_COUNTEREN
  bne a7, t0, 6f
  lw t1, 16(sp)             // the caller's a0
  csrw mcounteren, t1
  j 9f
6:
  li t0, SVC_TW
  bne a7, t0, 7f
  li t1, MSTATUS_TW
  csrs mstatus, t1
  j 9f
7:
  li t0, SVC_MACHINE
  bne a7, t0, 8f
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  j 9f
8:
  csrr t1, mstatus
  sw t1, 16(sp)             // returned in a0
9:
  addi a0, a1, 4
  ret
5:
  la t0, pu_expect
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

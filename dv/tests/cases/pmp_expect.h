// pmp_expect.h: the checked traps of the U-mode PMP programs (pmp_user_local, pmp_user_mem).
// A program keeps one expectation (cause, mepc, mtval, resume address) and a trap count in
// the record pmp_expect; its trap hook handles its own ecall services and then runs
// PMP_EXPECT_CHECK, which checks cause (code 100), mepc (101) and mtval (102) against the
// record, counts the trap and returns the resume address (sw/ib_drv.h: a0 = mcause,
// a1 = mepc, a2 = mtval).
#ifndef PMP_EXPECT_H
#define PMP_EXPECT_H

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_NAPOT 0x18
#define MSTATUS_MPRV (1 << 17)
#define MSTATUS_MPP (3 << 11)

// The record, in .data
#define PMP_EXPECT_RECORD \
  .pushsection .data;     \
  .balign 4;              \
pmp_expect:               \
  .word 0, 0, 0, 0, 0;    \
  .popsection

// A checked trap: cause, the trapping instruction's label, mtval (register), resume label.
// Uses t0, t1.
#define EXPECT(cause, epc_label, tval_reg, resume) \
  la t0, pmp_expect;                               \
  li t1, cause;                                    \
  sw t1, 0(t0);                                    \
  la t1, epc_label;                                \
  sw t1, 4(t0);                                    \
  sw tval_reg, 8(t0);                              \
  la t1, resume;                                   \
  sw t1, 12(t0)

// Enters U-mode at label (mret with MPP = U). Uses t0.
#define ENTER_USER(label)  \
  li t0, MSTATUS_MPP;      \
  csrc mstatus, t0;        \
  la t0, label;            \
  csrw mepc, t0;           \
  mret

// Fails with code unless n checked traps were taken. Uses t0, t1, t6.
#define COUNT_IS(n, code) \
  la t0, pmp_expect;      \
  lw t1, 16(t0);          \
  CHECK_EQ(t1, n, code)

#define PMP_EXPECT_CHECK \
  la t0, pmp_expect;     \
  lw t1, 0(t0);          \
  bne a0, t1, 1f;        \
  lw t1, 4(t0);          \
  bne a1, t1, 2f;        \
  lw t1, 8(t0);          \
  bne a2, t1, 3f;        \
  lw t1, 16(t0);         \
  addi t1, t1, 1;        \
  sw t1, 16(t0);         \
  lw a0, 12(t0);         \
  ret;                   \
1:                       \
  li a0, 100;            \
  j ib_fail;             \
2:                       \
  li a0, 101;            \
  j ib_fail;             \
3:                       \
  li a0, 102;            \
  j ib_fail

#endif  // PMP_EXPECT_H

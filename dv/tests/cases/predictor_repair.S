// predictor_repair: return-stack and history repair (doc/frontend.rst, "Repair"). Inside the
// measurement window, after warm-up, the test bench (ib_test_icache) requires every return
// at a symbol pred_taken_* to be predicted (at most one bubble):
//   * top-entry checkpoint: rp_func returns on either side of a data-dependent branch, and its
//     caller calls rp_leaf right after the return site. A mispredict of the branch fetches
//     the other return (a pop) and then that call (a push), which overwrites the entry that
//     held rp_func's return address; the repair restores it from the branch's checkpoint;
//   * trap and mret: rp_trap_func runs ecall before its return, and its caller calls rp_leaf
//     right after the return site; the frontend has popped for the return and pushed for
//     that call before the trap is taken in writeback. The handler (rp_handler, no calls)
//     returns with mret, and both redirects restore the return stack from the checkpoint of
//     the oldest flushed instruction, so the return is predicted after mret;
//   * coroutine swap: jalr with rd and rs1 both link registers (x1, x5) pops then pushes
//     (the unprivileged specification's return-address hints). rp_co is entered from two call
//     sites in turn, so that only the return stack, not the BTB's last target, predicts the
//     swaps back to them.
// Counts are checked (codes 1 to 5).
#include "ib_test.h"

#define PASSES 120

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  la t0, rp_handler
  csrw mtvec, t0
  li s1, 1103515245
  li s0, 1
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0
  BENCH_START

  // Top-entry checkpoint.
  li s2, PASSES
  li t2, 12345
1:
  mul s0, s0, s1
  add s0, s0, t2
  srli t1, s0, 29
  andi t1, t1, 1
  call rp_func
  call rp_leaf
  addi s2, s2, -1
  bnez s2, 1b
  CHECK_EQ(s5, PASSES, 1)
  add t3, s3, s4
  CHECK_EQ(t3, PASSES, 4)

  // Trap and mret.
  li s2, PASSES
2:
  call rp_trap_func
  call rp_leaf
  addi s2, s2, -1
  bnez s2, 2b
  CHECK_EQ(s6, PASSES, 2)
  CHECK_EQ(s5, 2 * PASSES, 5)

  // Coroutine swaps from two call sites.
  li s2, PASSES
3:
  jal t0, rp_co
pred_taken_site_a:
  jalr t0, 0(ra)
  jal t0, rp_co
pred_taken_site_b:
  jalr t0, 0(ra)
  addi s2, s2, -1
  bnez s2, 3b
  CHECK_EQ(s7, 4 * PASSES, 3)

  BENCH_STOP
  la t0, ib_trap_entry
  csrw mtvec, t0
  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS

  .option push
  .option norvc
  .balign 64
rp_func:
  beqz t1, 1f
  addi s3, s3, 1
pred_taken_rp_ret_a:
  ret
1:
  addi s4, s4, 1
  nop
pred_taken_rp_ret_b:
  ret

  .balign 64
rp_leaf:
  addi s5, s5, 1
pred_taken_rp_leaf_ret:
  ret

  .balign 64
rp_trap_func:
  addi s6, s6, 1
  ecall
pred_taken_rp_trap_ret:
  ret

  .balign 64
rp_co:
  addi s7, s7, 1
pred_taken_rp_swap:
  jalr ra, 0(t0)
  addi s7, s7, 1
pred_taken_rp_swap_back:
  jr t0

  // No calls: the return stack holds the caller's entries across the trap.
  .balign 64
rp_handler:
  csrr t3, mepc
  addi t3, t3, 4
  csrw mepc, t3
  mret
  .option pop

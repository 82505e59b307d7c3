// user_tasks.c: a small task switcher that runs three tasks in U-mode under the PMP.
//
// The kernel (M-mode) has its own trap entry: it saves every register of the running task in
// the task's control block, switches the PMP to the task's regions (region 0 NAPOT R, W over
// the task's 256-byte block, region 1 NAPOT R over a shared read-only block, region 2 NAPOT
// R, X over the ITCM), mcounteren and mstatus.TW, and returns with mret. Tasks yield with
// ecall (a7 = 1), end with ecall (a7 = 2) and are preempted by the machine timer (a quantum
// of PR_QUANTUM cycles). A task that takes an access fault is ended and its cause and mtval
// recorded.
// Task 0 (mcounteren.CY): counts in its block and reads cycle, yields 20 times, then loads a
//   word of task 1's block: load access fault.
// Task 1 (TM, IR): reads time (non-decreasing, else it reports with a7 = 3) and instret, adds
//   the shared word into its block, yields 10 times, then stores to the shared block: store
//   access fault.
// Task 2 (no counter, mstatus.TW): spins 3000 times with a wfi every 256 iterations (illegal
//   with TW: the kernel counts it, steps over it and switches tasks), is preempted by the
//   timer, reads cycle once (illegal: counted, stepped over) and ends.
// The kernel checks each task's end, the counts and the blocks' contents; every retirement is
// checked by the reference model.
#include <stdint.h>

#include "ib_drv.h"

#define UT_TASKS 3
#define UT_QUANTUM 700
#define UT_NAPOT_256 0x1fu
#define UT_NAPOT_64 0x07u
#ifdef IB_CFG_CHANNEL
#define UT_ITCM_NAPOT ((0x10000000u >> 2) | 0x3ffu)
#else
#define UT_ITCM_NAPOT ((0x10000000u >> 2) | 0x3fffu)
#endif
#define UT_CFG(perm) (0x18u | (perm))
#define UT_WFI 0x10500073u
#define UT_CSRR_CYCLE_T0 0xc00022f3u
#define UT_MSTATUS_TW (1u << 21)
#define UT_MSTATUS_MPP (3u << 11)
#define UT_MIE_MTIE (1u << 7)

enum { UT_RUNNING = 0, UT_EXITED = 1, UT_FAULTED = 2 };

// Control block: x1..x31 at [1..31], the PC at [32]; then the kernel's fields.
typedef struct {
  uint32_t regs[33];
  uint32_t state;
  uint32_t cause;
  uint32_t tval;
  uint32_t counteren;
  uint32_t tw;
  uint32_t wfi_traps;
  uint32_t csr_traps;
  uint32_t preempts;
} ut_tcb_t;

volatile uint32_t ut_blocks[UT_TASKS][64] __attribute__((aligned(256)));
volatile uint32_t ut_shared[16] __attribute__((aligned(64)));
ut_tcb_t ut_tcb[UT_TASKS];
uint32_t ut_current;
uint32_t ut_kernel_stack[256] __attribute__((aligned(16)));

void ut_task0(void);
void ut_task1(void);
void ut_task2(void);
void ut_entry(void);
void ut_start(ut_tcb_t *tcb) __attribute__((noreturn));
ut_tcb_t *ut_trap(ut_tcb_t *tcb);

static void ut_switch_to(uint32_t n) {
  ut_tcb_t *t = &ut_tcb[n];
  uint32_t block = (uint32_t)&ut_blocks[n][0];
  ut_current = n;
  __asm__ volatile("csrw pmpaddr0, %0" : : "r"((block >> 2) | UT_NAPOT_256));
  __asm__ volatile("csrw pmpaddr1, %0" : : "r"(((uint32_t)ut_shared >> 2) | UT_NAPOT_64));
  __asm__ volatile("csrw pmpaddr2, %0" : : "r"(UT_ITCM_NAPOT));
  __asm__ volatile("csrw pmpcfg0, %0" : : "r"(UT_CFG(5u) << 16 | UT_CFG(1u) << 8 | UT_CFG(3u)));
  __asm__ volatile("csrw mcounteren, %0" : : "r"(t->counteren));
  if (t->tw) {
    __asm__ volatile("csrs mstatus, %0" : : "r"(UT_MSTATUS_TW));
  } else {
    __asm__ volatile("csrc mstatus, %0" : : "r"(UT_MSTATUS_TW));
  }
}

static void ut_check_and_exit(void) {
  uint32_t code = 0;
  if (ut_tcb[0].state != UT_FAULTED || ut_tcb[0].cause != IB_EXC_LOAD_ACCESS ||
      ut_tcb[0].tval != (uint32_t)&ut_blocks[1][0])
    code = 10;
  else if (ut_blocks[0][0] != 20u)
    code = 11;
  else if (ut_tcb[1].state != UT_FAULTED || ut_tcb[1].cause != IB_EXC_STORE_ACCESS ||
           ut_tcb[1].tval != (uint32_t)&ut_shared[2])
    code = 12;
  else if (ut_blocks[1][3] != 10u * ut_shared[0])
    code = 13;
  else if (ut_tcb[2].state != UT_EXITED || ut_tcb[2].wfi_traps != 11u ||
           ut_tcb[2].csr_traps != 1u || ut_blocks[2][0] != 3000u)
    code = 14;
  else if (ut_tcb[2].preempts == 0)
    code = 15;
  ib_exit(code);
}

// The next task that has not ended after the current one, or the end of the test.
static ut_tcb_t *ut_next(void) {
  for (uint32_t i = 1; i <= UT_TASKS; i++) {
    uint32_t n = (ut_current + i) % UT_TASKS;
    if (ut_tcb[n].state == UT_RUNNING) {
      ut_switch_to(n);
      return &ut_tcb[n];
    }
  }
  ut_check_and_exit();
  return 0;
}

ut_tcb_t *ut_trap(ut_tcb_t *t) {
  uint32_t cause;
  uint32_t tval;
  __asm__ volatile("csrr %0, mcause" : "=r"(cause));
  __asm__ volatile("csrr %0, mtval" : "=r"(tval));
  if (cause == 0x80000007u) {
    ib_timer_set_compare(ib_timer_read() + UT_QUANTUM);
    t->preempts++;
    return ut_next();
  }
  switch (cause) {
    case IB_EXC_ECALL_U:
      t->regs[32] += 4u;
      if (t->regs[17] == 2u) t->state = UT_EXITED;
      if (t->regs[17] == 3u) ib_exit(20u + ut_current);
      return ut_next();
    case IB_EXC_ILLEGAL_INSTR:
      t->regs[32] += 4u;
      if (tval == UT_WFI && t->tw) {
        t->wfi_traps++;
        return ut_next();
      }
      if (tval != UT_CSRR_CYCLE_T0) ib_exit(30u + ut_current);
      t->csr_traps++;
      return t;
    case IB_EXC_INSTR_ACCESS:
    case IB_EXC_LOAD_ACCESS:
    case IB_EXC_STORE_ACCESS:
      t->state = UT_FAULTED;
      t->cause = cause;
      t->tval = tval;
      return ut_next();
    default:
      ib_exit(40u + cause);
  }
  return t;
}

int main(void) {
  static void (*const entries[UT_TASKS])(void) = {ut_task0, ut_task1, ut_task2};
  static const uint32_t counteren[UT_TASKS] = {1u, 6u, 0u};
  for (uint32_t i = 0; i < 16u; i++) ut_shared[i] = 0x1000u + i;
  for (uint32_t n = 0; n < UT_TASKS; n++) {
    ut_tcb[n].regs[32] = (uint32_t)entries[n];
    ut_tcb[n].regs[2] = (uint32_t)&ut_blocks[n][64];          // sp: top of the block
    ut_tcb[n].regs[10] = (uint32_t)&ut_blocks[n][0];          // a0: own block
    ut_tcb[n].regs[11] = (uint32_t)&ut_blocks[(n + 1u) % UT_TASKS][0];  // a1: next block
    ut_tcb[n].regs[12] = (uint32_t)ut_shared;                 // a2: shared block
    ut_tcb[n].counteren = counteren[n];
    ut_tcb[n].tw = n == 2u;
  }
  __asm__ volatile("csrw mtvec, %0" : : "r"(ut_entry));
  // Interrupts are taken only while mnstatus.NMIE is set (Smrnmi)
  __asm__ volatile("csrsi mnstatus, 8");
  __asm__ volatile("csrs mie, %0" : : "r"(UT_MIE_MTIE));
  ib_timer_set_compare(ib_timer_read() + UT_QUANTUM);
  ut_switch_to(0);
  ut_start(&ut_tcb[0]);
}

#define UT_SAVE(r, n) "  sw x" #r ", " #n "(t6)\n"
#define UT_LOAD(r, n) "  lw x" #r ", " #n "(t6)\n"
__asm__(
    ".option push\n"
    ".option norvc\n"
    ".text\n"
    // Kernel trap entry: the running task's control block is in mscratch.
    ".balign 4\n"
    ".globl ut_entry\n"
    "ut_entry:\n"
    "  csrrw t6, mscratch, t6\n"
    UT_SAVE(1, 4) UT_SAVE(2, 8) UT_SAVE(3, 12) UT_SAVE(4, 16) UT_SAVE(5, 20) UT_SAVE(6, 24)
    UT_SAVE(7, 28) UT_SAVE(8, 32) UT_SAVE(9, 36) UT_SAVE(10, 40) UT_SAVE(11, 44)
    UT_SAVE(12, 48) UT_SAVE(13, 52) UT_SAVE(14, 56) UT_SAVE(15, 60) UT_SAVE(16, 64)
    UT_SAVE(17, 68) UT_SAVE(18, 72) UT_SAVE(19, 76) UT_SAVE(20, 80) UT_SAVE(21, 84)
    UT_SAVE(22, 88) UT_SAVE(23, 92) UT_SAVE(24, 96) UT_SAVE(25, 100) UT_SAVE(26, 104)
    UT_SAVE(27, 108) UT_SAVE(28, 112) UT_SAVE(29, 116) UT_SAVE(30, 120)
    "  csrr t5, mscratch\n"
    "  sw t5, 124(t6)\n"
    "  csrr t5, mepc\n"
    "  sw t5, 128(t6)\n"
    // gp and sp of the kernel, not relaxed against the task's gp
    "  .option push\n"
    "  .option norelax\n"
    "  la gp, __global_pointer$\n"
    "  la sp, ut_kernel_stack + 1024\n"
    "  .option pop\n"
    "  mv a0, t6\n"
    "  call ut_trap\n"
    // ut_start(tcb): runs the task of tcb in U-mode.
    ".globl ut_start\n"
    "ut_start:\n"
    "  mv t6, a0\n"
    "  csrw mscratch, t6\n"
    "  li t5, 0x1800\n"
    "  csrc mstatus, t5\n"
    "  lw t5, 128(t6)\n"
    "  csrw mepc, t5\n"
    UT_LOAD(1, 4) UT_LOAD(2, 8) UT_LOAD(3, 12) UT_LOAD(4, 16) UT_LOAD(5, 20) UT_LOAD(6, 24)
    UT_LOAD(7, 28) UT_LOAD(8, 32) UT_LOAD(9, 36) UT_LOAD(10, 40) UT_LOAD(11, 44)
    UT_LOAD(12, 48) UT_LOAD(13, 52) UT_LOAD(14, 56) UT_LOAD(15, 60) UT_LOAD(16, 64)
    UT_LOAD(17, 68) UT_LOAD(18, 72) UT_LOAD(19, 76) UT_LOAD(20, 80) UT_LOAD(21, 84)
    UT_LOAD(22, 88) UT_LOAD(23, 92) UT_LOAD(24, 96) UT_LOAD(25, 100) UT_LOAD(26, 104)
    UT_LOAD(27, 108) UT_LOAD(28, 112) UT_LOAD(29, 116) UT_LOAD(30, 120)
    "  lw t6, 124(t6)\n"
    "  mret\n"
    // Task 0
    ".balign 4\n"
    ".globl ut_task0\n"
    "ut_task0:\n"
    "  li s0, 20\n"
    "1:\n"
    "  lw t0, 0(a0)\n"
    "  addi t0, t0, 1\n"
    "  sw t0, 0(a0)\n"
    "  csrr t1, cycle\n"
    "  sw t1, 4(a0)\n"
    "  li a7, 1\n"
    "  ecall\n"
    "  addi s0, s0, -1\n"
    "  bnez s0, 1b\n"
    "  lw t0, 0(a1)\n"
    "  li a7, 3\n"
    "  ecall\n"
    // Task 1
    ".balign 4\n"
    ".globl ut_task1\n"
    "ut_task1:\n"
    "  li s0, 10\n"
    "  li s1, 0\n"
    "1:\n"
    "  csrr t1, time\n"
    "  bltu t1, s1, 2f\n"
    "  mv s1, t1\n"
    "  csrr t2, instret\n"
    "  sw t2, 8(a0)\n"
    "  lw t3, 0(a2)\n"
    "  lw t4, 12(a0)\n"
    "  add t4, t4, t3\n"
    "  sw t4, 12(a0)\n"
    "  li a7, 1\n"
    "  ecall\n"
    "  addi s0, s0, -1\n"
    "  bnez s0, 1b\n"
    "  sw t1, 8(a2)\n"
    "2:\n"
    "  li a7, 3\n"
    "  ecall\n"
    // Task 2
    ".balign 4\n"
    ".globl ut_task2\n"
    "ut_task2:\n"
    "  li s0, 3000\n"
    "  li s1, 0\n"
    "1:\n"
    "  addi s1, s1, 1\n"
    "  andi t0, s0, 255\n"
    "  bnez t0, 2f\n"
    "  wfi\n"
    "2:\n"
    "  addi s0, s0, -1\n"
    "  bnez s0, 1b\n"
    "  sw s1, 0(a0)\n"
    "  csrr t0, cycle\n"
    "  li a7, 2\n"
    "  ecall\n"
    ".option pop\n");

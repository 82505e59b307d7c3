// pmp_random.h: body of the random PMP programs pmp_random_<n>.c (each defines PR_SEED).
//
// An xorshift generator seeded with PR_SEED draws, in every round, a region set for the PMP
// regions below the last: every mode (OFF with a random address, TOR, NA4, NAPOT of 8 bytes to
// the whole arena), every R/W/X combination including the reserved R = 0, W = 1, random values
// in the reserved bits [6:5], over a 256-byte data arena in DTCM or a 64-byte code arena in
// ITCM (TOR pairs form from neighbouring regions, regions overlap). The last region is NAPOT
// R, X over the whole ITCM, so that U-mode code runs where no lower region decides. Each round
// reads every region back, then runs random accesses (every size and alignment, LR/SC, AMOs,
// compressed loads and stores, fences, 128 bytes around the arena) in U-mode, in M-mode with
// mstatus.MPRV and a random MPP, and in M-mode; and random calls in U-mode into the code
// arena, whose 32-bit instructions straddle word boundaries, so that a fetch fault of a
// region boundary is met at the upper half, and whose words after the return are fetched but
// never executed. The last round locks regions (NA4, NAPOT and TOR over the data arena,
// NA4 or NAPOT over the code arena), tries to rewrite every PMP CSR, and runs the same
// accesses and calls again, from M-mode too.
// The reference model checks every retirement (register, CSR write, privilege, trap) and
// Spike's commit log is compared with the RTL's; the program itself checks its premise: every
// fault kind (instruction, load and store access, misaligned) was taken at least once.
// Traps: access and misaligned faults resume after the instruction; an instruction access
// fault in the code arena resumes at the caller's return address; one elsewhere (a region
// denies the U-mode code itself) ends the U-mode part of the round; ecall from U returns to
// M-mode. Any other trap fails with code 90.
#include <stdint.h>

#include "ib_drv.h"

#ifdef IB_CFG_CHANNEL
#define PR_REGIONS 4
#define PR_ITCM_NAPOT ((0x10000000u >> 2) | 0x3ffu)  // 8 KiB
#else
#define PR_REGIONS 16
#define PR_ITCM_NAPOT ((0x10000000u >> 2) | 0x3fffu)  // 128 KiB
#endif
#define PR_ROUNDS 12
#define PR_R 0x01u
#define PR_X 0x04u
#define PR_TOR 0x08u
#define PR_NA4 0x10u
#define PR_NAPOT 0x18u
#define PR_L 0x80u
#define PR_MSTATUS_MPP (3u << 11)
#define PR_DATA_WORDS 64u
#define PR_CODE_WORDS 16u

// The data arena is pr_buf[64..127]; the accesses reach 128 bytes either side.
volatile uint32_t pr_buf[256] __attribute__((aligned(256)));
// Traps counted by cause (0..7), by the hook.
volatile uint32_t pr_counts[8];
uint32_t pr_abort_pc;
extern char pr_code_arena[];
static uint32_t pr_state = PR_SEED;
static uint32_t pr_cfg[16];
static uint32_t pr_addr[16];
volatile uint32_t pr_sink;

// Assembly routines (below). pr_user_call runs fn(a0, a1, a2, a3) in U-mode, returns its a0.
uint32_t pr_user_call(uint32_t a0, uint32_t a1, uint32_t a2, uint32_t a3, void *fn);
uint32_t pr_access_loop(uint32_t count, uint32_t state, uint32_t arena, uint32_t mprv_mpp);
uint32_t pr_fetch_loop(uint32_t count, uint32_t state);
uint32_t pr_hook(uint32_t mcause, uint32_t mepc, uint32_t mtval);

static uint32_t pr_rand(void) {
  uint32_t x = pr_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  pr_state = x;
  return x;
}

#define PR_ADDR_CASE(n)                                                  \
  case n:                                                                \
    __asm__ volatile("csrw pmpaddr" #n ", %0" : : "r"(value) : "memory"); \
    __asm__ volatile("csrr %0, pmpaddr" #n : "=r"(back));               \
    break;
#define PR_CFG_CASE(n)                                                  \
  case n:                                                               \
    __asm__ volatile("csrw pmpcfg" #n ", %0" : : "r"(value) : "memory"); \
    __asm__ volatile("csrr %0, pmpcfg" #n : "=r"(back));                \
    break;

// Writes pmpaddr<n> and reads it back (the model checks the value read).
static void pr_write_addr(uint32_t n, uint32_t value) {
  uint32_t back = 0;
  switch (n) {
    PR_ADDR_CASE(0)
    PR_ADDR_CASE(1)
    PR_ADDR_CASE(2)
    PR_ADDR_CASE(3)
#if PR_REGIONS > 4
    PR_ADDR_CASE(4)
    PR_ADDR_CASE(5)
    PR_ADDR_CASE(6)
    PR_ADDR_CASE(7)
    PR_ADDR_CASE(8)
    PR_ADDR_CASE(9)
    PR_ADDR_CASE(10)
    PR_ADDR_CASE(11)
    PR_ADDR_CASE(12)
    PR_ADDR_CASE(13)
    PR_ADDR_CASE(14)
    PR_ADDR_CASE(15)
#endif
    default:
      break;
  }
  pr_sink = back;
}

static void pr_write_cfg(uint32_t n, uint32_t value) {
  uint32_t back = 0;
  switch (n) {
    PR_CFG_CASE(0)
#if PR_REGIONS > 4
    PR_CFG_CASE(1)
    PR_CFG_CASE(2)
    PR_CFG_CASE(3)
#endif
    default:
      break;
  }
  pr_sink = back;
}

// Region i over the data arena (code = 0) or the code arena (code = 1), mode drawn (or given).
static void pr_draw_region(uint32_t i, uint32_t code, uint32_t mode, uint32_t lock) {
  uint32_t base = code ? ((uint32_t)pr_code_arena >> 2) : ((uint32_t)&pr_buf[64] >> 2);
  uint32_t span = code ? PR_CODE_WORDS : PR_DATA_WORDS;
  uint32_t max_k = code ? 3u : 5u;
  uint32_t perm = pr_rand() & 7u;
  uint32_t addr;
  uint32_t k;
  switch (mode) {
    case 1:
      addr = base + pr_rand() % (span + 1u);
      break;
    case 2:
      addr = base + pr_rand() % span;
      break;
    case 3:
      k = pr_rand() % (max_k + 1u);
      addr = ((base + pr_rand() % span) & ~((2u << k) - 1u)) | ((1u << k) - 1u);
      break;
    default:
      addr = lock ? base + pr_rand() % span : pr_rand();
      break;
  }
  pr_addr[i] = addr;
  pr_cfg[i] = perm | (mode << 3) | (pr_rand() & 0x60u) | (lock ? PR_L : 0u);
}

// Writes the drawn set: addresses, then the configuration words; reads everything back.
static void pr_program(void) {
  for (uint32_t i = 0; i < PR_REGIONS; i++) pr_write_addr(i, pr_addr[i]);
  for (uint32_t w = 0; w < PR_REGIONS / 4u; w++) {
    uint32_t value = 0;
    for (uint32_t b = 0; b < 4u; b++) value |= (pr_cfg[4u * w + b] & 0xffu) << (8u * b);
    pr_write_cfg(w, value);
  }
}

static void pr_run(uint32_t user_count, uint32_t fetch_count, uint32_t machine_count) {
  uint32_t arena = (uint32_t)&pr_buf[64];
  uint32_t mpp = (pr_rand() & 1u) ? PR_MSTATUS_MPP : 0u;
  pr_state = pr_user_call(user_count, pr_state, arena, 0, (void *)pr_access_loop);
  pr_state = pr_user_call(fetch_count, pr_state, 0, 0, (void *)pr_fetch_loop);
  // M-mode with MPRV (bit 0 of the last argument) and a random MPP
  pr_state = pr_access_loop(user_count, pr_state, arena, mpp | 1u);
  pr_state = pr_access_loop(machine_count, pr_state, arena, 0);
  pr_state = pr_fetch_loop(fetch_count / 2u, pr_state);
}

int main(void) {
  ib_set_trap_hook(pr_hook);
  // MPRV applies only while mnstatus.NMIE is set (Smrnmi)
  __asm__ volatile("csrsi mnstatus, 8");
  for (uint32_t i = 0; i < 256u; i++) pr_buf[i] = pr_rand();
  for (uint32_t round = 0; round < PR_ROUNDS; round++) {
    for (uint32_t i = 0; i + 1u < PR_REGIONS; i++) {
      pr_draw_region(i, pr_rand() & 1u, pr_rand() & 3u, 0);
    }
    pr_addr[PR_REGIONS - 1u] = PR_ITCM_NAPOT;
    pr_cfg[PR_REGIONS - 1u] = PR_NAPOT | PR_X | PR_R;
    pr_program();
    pr_run(24, 12, 8);
  }
  // Locked round: regions 0..R-3 over the data arena (region 0 never TOR, so that no locked
  // range starts at address 0), region R-2 NA4 or NAPOT over the code arena; about half locked.
  for (uint32_t i = 0; i + 2u < PR_REGIONS; i++) {
    uint32_t mode = pr_rand() & 3u;
    if (i == 0 && mode == 1u) mode = 2u;
    pr_draw_region(i, 0, mode, pr_rand() & 1u);
  }
  pr_draw_region(PR_REGIONS - 2u, 1, 2u + (pr_rand() & 1u), 1);
  pr_cfg[PR_REGIONS - 2u] &= ~0x02u;  // no W: a fetch-side region stays readable or not
  pr_addr[PR_REGIONS - 1u] = PR_ITCM_NAPOT;
  pr_cfg[PR_REGIONS - 1u] = PR_NAPOT | PR_X | PR_R;
  pr_program();
  // Rewrites of the locked set: locked bytes and addresses (and the address below a locked TOR
  // region) keep their values, the others take the new ones (checked through the read-back).
  for (uint32_t i = 0; i + 1u < PR_REGIONS; i++) pr_write_addr(i, pr_rand());
  for (uint32_t w = 0; w < PR_REGIONS / 4u; w++) pr_write_cfg(w, pr_rand() & 0x7f7f7f7fu);
  pr_run(32, 16, 48);
  if (pr_counts[1] == 0) return 1;
  if (pr_counts[5] == 0) return 2;
  if (pr_counts[7] == 0) return 3;
  if (pr_counts[4] + pr_counts[6] == 0) return 4;
  return 0;
}

__asm__(
    ".option push\n"
    ".option norvc\n"
    ".text\n"
    // pr_user_call(a0, a1, a2, a3, fn = a4): fn runs in U-mode and returns to an ecall, which
    // brings the program back to M-mode here (or the hook's abort does).
    ".balign 4\n"
    ".globl pr_user_call\n"
    "pr_user_call:\n"
    "  addi sp, sp, -16\n"
    "  sw ra, 12(sp)\n"
    "  la t0, 1f\n"
    "  la t1, pr_abort_pc\n"
    "  sw t0, 0(t1)\n"
    "  csrw mepc, a4\n"
    "  li t0, 0x1800\n"
    "  csrc mstatus, t0\n"
    "  la ra, 2f\n"
    "  mret\n"
    "2:\n"
    "  ecall\n"
    "1:\n"
    "  lw ra, 12(sp)\n"
    "  addi sp, sp, 16\n"
    "  ret\n"
    // pr_access_loop(count, state, arena, mprv_mpp): count random accesses; bit 0 of a3 sets
    // MPRV with MPP = a3 & 0x1800 for the loop (cleared before the return). Uses no stack.
    ".balign 4\n"
    ".globl pr_access_loop\n"
    "pr_access_loop:\n"
    "  mv t6, ra\n"
    "  andi t0, a3, 1\n"
    "  beqz t0, 1f\n"
    "  li t0, 0x1800\n"
    "  csrc mstatus, t0\n"
    "  and t0, a3, t0\n"
    "  csrs mstatus, t0\n"
    "  li t0, 0x20000\n"
    "  csrs mstatus, t0\n"
    "1:\n"
    "  slli t0, a1, 13\n"
    "  xor a1, a1, t0\n"
    "  srli t0, a1, 17\n"
    "  xor a1, a1, t0\n"
    "  slli t0, a1, 5\n"
    "  xor a1, a1, t0\n"
    "  srli t1, a1, 8\n"
    "  andi t1, t1, 0x1ff\n"
    "  addi t1, t1, -128\n"
    "  bltz a1, 3f\n"
    "  andi t1, t1, -4\n"  // about half of the accesses word aligned
    "3:\n"
    "  add a5, a2, t1\n"
    "  mv a4, a1\n"
    "  srli t1, a1, 20\n"
    "  andi t1, t1, 15\n"
    "  slli t1, t1, 3\n"
    "  la t0, pr_stubs\n"
    "  add t0, t0, t1\n"
    "  jr t0\n"
    "9:\n"
    "  addi a0, a0, -1\n"
    "  bnez a0, 1b\n"
    "  andi t0, a3, 1\n"
    "  beqz t0, 5f\n"
    "  li t0, 0x20000\n"
    "  csrc mstatus, t0\n"
    "5:\n"
    "  mv a0, a1\n"
    "  mv ra, t6\n"
    "  ret\n"
    // One access per 8-byte stub, then back to the loop.
    ".balign 8\n"
    "pr_stubs:\n"
    "  lb t4, 0(a5)\n"
    "  j 9b\n"
    "  lbu t4, 0(a5)\n"
    "  j 9b\n"
    "  lh t4, 0(a5)\n"
    "  j 9b\n"
    "  lhu t4, 0(a5)\n"
    "  j 9b\n"
    "  lw t4, 0(a5)\n"
    "  j 9b\n"
    "  sb a4, 0(a5)\n"
    "  j 9b\n"
    "  sh a4, 0(a5)\n"
    "  j 9b\n"
    "  sw a4, 0(a5)\n"
    "  j 9b\n"
    "  amoadd.w t4, a4, (a5)\n"
    "  j 9b\n"
    "  amoswap.w t4, a4, (a5)\n"
    "  j 9b\n"
    "  lr.w t4, (a5)\n"
    "  j 9b\n"
    "  sc.w t4, a4, (a5)\n"
    "  j 9b\n"
    ".option rvc\n"
    "  c.lw a4, 0(a5)\n"
    "  c.nop\n"
    ".option norvc\n"
    "  j 9b\n"
    ".option rvc\n"
    "  c.sw a4, 0(a5)\n"
    "  c.nop\n"
    ".option norvc\n"
    "  j 9b\n"
    "  amomaxu.w t4, a4, (a5)\n"
    "  j 9b\n"
    "  fence rw, rw\n"
    "  j 9b\n"
    // pr_fetch_loop(count, state): count calls to random entries of the code arena.
    ".balign 4\n"
    ".globl pr_fetch_loop\n"
    "pr_fetch_loop:\n"
    "  mv t6, ra\n"
    "1:\n"
    "  slli t0, a1, 13\n"
    "  xor a1, a1, t0\n"
    "  srli t0, a1, 17\n"
    "  xor a1, a1, t0\n"
    "  slli t0, a1, 5\n"
    "  xor a1, a1, t0\n"
    "  srli t1, a1, 12\n"
    "  andi t1, t1, 15\n"
    "  slli t1, t1, 2\n"
    "  la t0, pr_entries\n"
    "  add t0, t0, t1\n"
    "  jalr ra, 0(t0)\n"
    "  addi a0, a0, -1\n"
    "  bnez a0, 1b\n"
    "  mv a0, a1\n"
    "  mv ra, t6\n"
    "  ret\n"
    ".balign 4\n"
    "pr_entries:\n"
    "  j pr_e0\n"
    "  j pr_e1\n"
    "  j pr_e2\n"
    "  j pr_e3\n"
    "  j pr_e4\n"
    "  j pr_e5\n"
    "  j pr_e6\n"
    "  j pr_e7\n"
    "  j pr_e8\n"
    "  j pr_e9\n"
    "  j pr_e10\n"
    "  j pr_e11\n"
    "  j pr_e12\n"
    "  j pr_e1\n"
    "  j pr_e5\n"
    "  j pr_e9\n"
    // Code arena: 16 words; the 32-bit instructions at offsets 2, 14, 18 and 26 straddle word
    // boundaries; the words after the return at offset 36 are fetched, never executed.
    ".balign 64\n"
    ".globl pr_code_arena\n"
    "pr_code_arena:\n"
    ".option rvc\n"
    "pr_e0: c.addi t4, 1\n"
    ".option norvc\n"
    "pr_e1: addi t4, t4, 2\n"
    ".option rvc\n"
    "pr_e2: c.addi t4, 3\n"
    ".option norvc\n"
    "pr_e3: addi t4, t4, 4\n"
    ".option rvc\n"
    "pr_e4: c.addi t4, 5\n"
    ".option norvc\n"
    "pr_e5: addi t4, t4, 6\n"
    "pr_e6: addi t4, t4, 7\n"
    ".option rvc\n"
    "pr_e7: c.addi t4, 8\n"
    "pr_e8: c.addi t4, 9\n"
    ".option norvc\n"
    "pr_e9: addi t4, t4, 10\n"
    ".option rvc\n"
    "pr_e10: c.addi t4, 11\n"
    ".option norvc\n"
    "pr_e11: addi t4, t4, 12\n"
    ".option rvc\n"
    "pr_e12: c.jr ra\n"
    "  .rept 13\n"
    "  c.nop\n"
    "  .endr\n"
    ".option norvc\n"
    // Trap hook (sw/ib_drv.h): a0 mcause, a1 mepc, a2 mtval; the trap frame is at sp (ra at 0).
    ".balign 4\n"
    ".globl pr_hook\n"
    "pr_hook:\n"
    "  bltz a0, 8f\n"
    "  li t0, 8\n"
    "  bne a0, t0, 1f\n"
    "  li t1, 0x1800\n"  // ecall from U: back to M-mode after the ecall
    "  csrs mstatus, t1\n"
    "  addi a0, a1, 4\n"
    "  ret\n"
    "1:\n"
    "  li t0, 8\n"
    "  bgeu a0, t0, 8f\n"
    "  la t1, pr_counts\n"
    "  slli t2, a0, 2\n"
    "  add t1, t1, t2\n"
    "  lw t2, 0(t1)\n"
    "  addi t2, t2, 1\n"
    "  sw t2, 0(t1)\n"
    "  li t0, 1\n"
    "  bne a0, t0, 2f\n"
    "  la t1, pr_code_arena\n"
    "  bltu a1, t1, 3f\n"
    "  addi t1, t1, 64\n"
    "  bgeu a1, t1, 3f\n"
    "  lw a0, 0(sp)\n"  // fault in the code arena: back to the caller
    "  ret\n"
    "3:\n"
    "  li t1, 0x1800\n"  // the U-mode code itself denied: end the U-mode part
    "  csrs mstatus, t1\n"
    "  la t1, pr_abort_pc\n"
    "  lw a0, 0(t1)\n"
    "  ret\n"
    "2:\n"
    "  li t0, 4\n"
    "  bltu a0, t0, 8f\n"
    "  lhu t2, 0(a1)\n"  // access or misaligned fault: resume after the instruction
    "  andi t2, t2, 3\n"
    "  li t3, 3\n"
    "  addi a0, a1, 2\n"
    "  bne t2, t3, 4f\n"
    "  addi a0, a1, 4\n"
    "4:\n"
    "  ret\n"
    "8:\n"
    "  li a0, 90\n"
    "  j ib_fail\n"
    ".option pop\n");

// icache_tmo.S: the instruction master's missing response and its timeout, and refill errors
// while fence.i waits (run by ib_test_icache; doc/fault.rst, "AXI timeout unit"; doc/icache.rst,
// "AXI4 instruction master" and "fence.i"). AXI_TMO_I = LIMIT. The parts run in the order (2),
// (3), (1), (4). NMI_EN.UNC is on at reset for (2) and (3), so that each uncorrected event
// raises the NMI there; the NMI handler at the mtvec base acknowledges it in the collector,
// counts and returns with mnret. For (1) and (4) it is masked (and stays so: a mask of UNC is
// not undone before the core reset): an NMI taken before the faulting fetch reaches writeback
// would let the fetch be done again after mnret. Each log entry is compared in every field but
// the AXI ID.
// (1) A call into a cold line whose refill the memory answers only 4 x LIMIT cycles after its
//     AR: the timeout unit completes it with SLVERR at the limit, the fetch takes a precise
//     instruction access fault (mepc = mtval = the entry), one uncorrected ERR_SRC_AXI_TIMEOUT
//     entry (syndrome SLVERR, the AR address, master 1). After the late response has been
//     dropped the same call runs.
// (2) The same missing response on the line after a cold function: the prefetch of that line
//     times out, with its entry (the line address) and an NMI, whose handler's first
//     instruction the test bench requires within LIMIT + 16 cycles of the AR handshake, and
//     nothing traps.
// (3) fence.i right after a call whose line's successor is prefetched with SLVERR, once with
//     the error 150 cycles after its AR (during the D-cache clean of the fence.i sequence) and
//     once 1500 cycles after it (the invalidation is accepted while the burst is open, which
//     the test bench counts): one ERR_SRC_AXI_READ entry each, with its NMI; the function in
//     that line then misses again and runs, nothing traps.
// (4) INJ_AXI's missing response on the instruction master: the address never leaves the
//     unit; the fetch faults, the entry has syndrome SLVERR | injected | never accepted.
#include "icache_mailbox.h"
#include "nmi_entry.h"

#define LIMIT 64
#define KIND_LATE 2
#define FC_NMI_EN 0x008
#define FC_STATUS 0x000
#define FC_INJ_AXI 0x070
#define NMI_EN_FATAL_WDT 0xC
#define LOG_POP 1
#define LOG_CLEAR 2
#define INFO_NO_ID 0xBF7F0F31
#define INFO(cls, src, syn, master) \
  ((1 << 31) | ((cls) << 28) | ((src) << 24) | ((syn) << 16) | (master))
#define CLASS_UNC 2
#define SRC_AXI_TIMEOUT 9
#define SRC_AXI_READ 15
#define RESP_SLV 2
#define SYN_INJECTED 4
#define SYN_NOT_ACCEPTED 16
#define MB_OP_NMI_TIME 38
#define MB_OP_OVERLAP 39

  .data
  .balign 4
nmi_count: .word 0

  .text
  .globl main
main:
  addi sp, sp, -16
  sw ra, 12(sp)
  SET_TRAP_HOOK(ecc_hook)
  la t0, nmi_entry
  csrw mtvec, t0
  li s1, FC_BASE
  li t0, LIMIT
  sw t0, FC_AXI_TMO_I(s1)
  li t0, LOG_CLEAR
  sw t0, FC_LOG_CTRL(s1)

  // (2) A missing response on a prefetched line: no trap, the NMI
  la s0, pf_next
  AXI_INJECT(s0, 32, KIND_LATE | (LIMIT << 16), 1, 20)
  TRAP_EXPECT(91f)
  call pf_fn
  CHECK_EQ(a0, 22, 21)
  li a1, 1
  li a2, 22
  call wait_nmi
  li a1, INFO(CLASS_UNC, SRC_AXI_TIMEOUT, RESP_SLV, 1)
  mv a2, s0
  li a3, 23
  call log_expect
  CHECK_NO_TRAP(25)
  li a0, MB_OP_NMI_TIME
  call mb_call
  li t0, 16
  bgtu a0, t0, 93f                      // none measured (all ones) or beyond the bound
  li a1, 8 * LIMIT
  call spin

  // (3) Refill errors while fence.i waits
  li t0, 4 * LIMIT * 40                 // no timeout of the slow error bursts below
  sw t0, FC_AXI_TMO_I(s1)
  la s0, fi_next1
  AXI_INJECT(s0, 32, AXI_KIND_SLVERR | (150 << 16), 1, 40)
  TRAP_EXPECT(91f)
  call fi_fn1
  CHECK_EQ(a0, 44, 41)
  fence.i
  call fi_next1
  CHECK_EQ(a0, 55, 42)
  li a1, 2
  li a2, 43
  call wait_nmi
  li a1, INFO(CLASS_UNC, SRC_AXI_READ, RESP_SLV, 1)
  mv a2, s0
  li a3, 44
  call log_expect
  CHECK_NO_TRAP(46)

  li a0, MB_OP_OVERLAP
  call mb_call
  mv s2, a0
  la s0, fi_next2
  AXI_INJECT(s0, 32, AXI_KIND_SLVERR | (1500 << 16), 1, 50)
  call fi_fn2
  CHECK_EQ(a0, 66, 51)
  fence.i
  li a0, MB_OP_OVERLAP
  call mb_call
  beq a0, s2, 92f                       // the invalidation came while the burst was open
  call fi_next2
  CHECK_EQ(a0, 77, 52)
  li a1, 2000
  call spin
  li a1, 3
  li a2, 53
  call wait_nmi
  li a1, INFO(CLASS_UNC, SRC_AXI_READ, RESP_SLV, 1)
  mv a2, s0
  li a3, 54
  call log_expect
  CHECK_NO_TRAP(56)

  // Mask NMI_EN.UNC for (1) and (4); the limit of (1) and (4)
  li t0, NMI_EN_FATAL_WDT
  sw t0, FC_NMI_EN(s1)
  li t0, LIMIT
  sw t0, FC_AXI_TMO_I(s1)

  // (1) A missing response on the correct path
  la s0, tmo_fn
  AXI_INJECT(s0, 32, KIND_LATE | (LIMIT << 16), 1, 1)
  POISON(s0, 4, 1, 2)
  TRAP_EXPECT(10f)
  call tmo_fn
  li a0, 3
  j ib_fail
10:
  CHECK_TRAP(CAUSE_FETCH_ACCESS, s0, 4)
  la t0, trap_log
  lw t1, TRAP_EPC(t0)
  CHECK_REGS(t1, s0, 7)
  li a1, INFO(CLASS_UNC, SRC_AXI_TIMEOUT, RESP_SLV, 1)
  mv a2, s0
  li a3, 9
  call log_expect
  POISON(s0, 4, 0, 11)
  li a1, 8 * LIMIT
  call spin                             // the late response arrives and is dropped
  TRAP_EXPECT(91f)
  call tmo_fn
  CHECK_EQ(a0, 11, 12)
  CHECK_NO_TRAP(13)

  // (4) INJ_AXI: the instruction master's missing response, forced in the timeout unit
  la s0, inj_fn
  POISON(s0, 4, 1, 30)
  li t0, 3
  sw t0, FC_INJ_AXI(s1)
  lw t0, FC_INJ_AXI(s1)                 // the store has reached the collector
  TRAP_EXPECT(30f)
  call inj_fn
  li a0, 31
  j ib_fail
30:
  CHECK_TRAP(CAUSE_FETCH_ACCESS, s0, 32)
  li a1, INFO(CLASS_UNC, SRC_AXI_TIMEOUT, RESP_SLV | SYN_INJECTED | SYN_NOT_ACCEPTED, 1)
  mv a2, s0
  li a3, 36
  call log_expect
  POISON(s0, 4, 0, 38)
  TRAP_EXPECT(91f)
  call inj_fn
  CHECK_EQ(a0, 33, 39)

  lw ra, 12(sp)
  addi sp, sp, 16
  TEST_PASS
91:
  li a0, 90
  j ib_fail
92:
  li a0, 92
  j ib_fail
93:
  li a0, 93
  j ib_fail

// Waits (bounded) until nmi_count reaches a1, then requires it equal: else fails with a2.
wait_nmi:
  li t2, 20000
1:
  la t0, nmi_count
  lw t1, 0(t0)
  bgeu t1, a1, 2f
  addi t2, t2, -1
  bnez t2, 1b
2:
  bne t1, a1, 3f
  ret
3:
  mv a0, a2
  j ib_fail

// About a1 loop passes of register arithmetic only.
spin:
  addi a1, a1, -1
  bnez a1, spin
  ret

// Waits (bounded) for one log entry, then requires exactly one whose LOG_INFO equals a1 in
// every field but the ID and whose LOG_ADDR equals a2; pops it. Fails with a3 (+1, +2).
log_expect:
  li t2, 4000
1:
  lw t0, FC_STATUS(s1)
  srli t0, t0, 8
  andi t0, t0, 0xff
  bnez t0, 2f
  addi t2, t2, -1
  bnez t2, 1b
  j 4f
2:
  li t2, 60
3:
  addi t2, t2, -1
  bnez t2, 3b
  lw t0, FC_STATUS(s1)
  srli t0, t0, 8
  andi t0, t0, 0xff
  li t1, 1
  bne t0, t1, 4f
  lw t0, FC_LOG_INFO(s1)
  li t1, INFO_NO_ID
  and t0, t0, t1
  bne t0, a1, 5f
  lw t0, FC_LOG_ADDR(s1)
  bne t0, a2, 6f
  li t0, LOG_POP
  sw t0, FC_LOG_CTRL(s1)
  ret
4:
  mv a0, a3
  j ib_fail
5:
  addi a0, a3, 1
  j ib_fail
6:
  addi a0, a3, 2
  j ib_fail

// The mtvec base: an NMI is counted and returns with mnret; an exception goes on to the
// start-up code's entry and the hook.
NMI_ENTRY_ACK(nmi_entry, nmi_count)

  MB_FUNCTIONS

// ------------------------------------------------------------------------------------------------
// Code in Memory, each function at the start of a line of its own, 256 bytes apart (beyond the
// prefetch chain of the one before).
// ------------------------------------------------------------------------------------------------
  .section .mem_text, "ax", @progbits
  .option push
  .option norvc
  .balign 32
tmo_fn:
  li a0, 11
  ret
  .balign 256
pf_fn:
  li a0, 22
  ret
  .balign 32
pf_next:
  li a0, 23
  ret
  .balign 256
inj_fn:
  li a0, 33
  ret
  .balign 256
fi_fn1:
  li a0, 44
  ret
  .balign 32
fi_next1:
  li a0, 55
  ret
  .balign 256
fi_fn2:
  li a0, 66
  ret
  .balign 32
fi_next2:
  li a0, 77
  ret
  .option pop

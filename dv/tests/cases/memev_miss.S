// memev_miss: D-cache load misses with independent pairs around them, under the reference
// model (test bench test prog, the data memory at a fixed latency of 60 cycles: dv/dv.mk).
// Each case first makes its lines absent (stores, then cbo.flush) or present (a load), then
// runs one aligned block whose values the program checks:
//  1 a miss followed by independent ALU pairs and a consumer of the load
//  2 a miss, then a second miss to another set (two MSHRs in ftl; channel's one MSHR makes
//    the second wait), with independent pairs between them and consumers after
//  3 hit under miss: a miss, then a load of a present line and its consumer (which must
//    complete with the miss outstanding), then the consumer of the miss
//  4 a miss, a second load to the same line (attaches to the refill) and a DTCM store and
//    load between them
// The whole D-cache is flushed at the end, so that the memory image is compared.
#include "dcache_test.h"

#define LINE_A 0x80050000
#define LINE_B 0x80050420          // another set
#define LINE_C 0x80050840          // another set
#define VAL_A 0xa1a1a1a1
#define VAL_B 0xb2b2b2b2
#define VAL_C 0xc3c3c3c3

  DC_LOG_SPACE

  .section .bss
  .p2align 3
d_words:
  .skip 64

// Stores value into word 0 and word 4 (value + 4) of the line at reg and writes it back
// (uses t0).
#define PREP_ABSENT(reg, value) \
  li t0, value;                 \
  sw t0, 0(reg);                \
  addi t0, t0, 4;               \
  sw t0, 16(reg);               \
  cbo.flush (reg);              \
  fence

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)
  li s1, LINE_A
  li s2, LINE_B
  li s3, LINE_C
  la s4, d_words

  // ------------------------------------------------------------- 1: one miss
  PREP_ABSENT(s1, VAL_A)
  li t3, 1
  li t4, 2
  .p2align 3
  lw t1, 0(s1)             // miss
  addi t3, t3, 10
  addi t4, t4, 20
  xor t5, t3, t4
  slli t6, t3, 2
  add a4, t1, t3           // consumer
  CHECK_EQ(t1, VAL_A, 10)
  CHECK_EQ(t5, 11 ^ 22, 11)
  CHECK_EQ(t6, 44, 12)
  CHECK_EQ(a4, VAL_A + 11, 13)

  // ------------------------------------------------------------- 2: two misses
  PREP_ABSENT(s1, VAL_A)
  PREP_ABSENT(s2, VAL_B)
  li t3, 3
  .p2align 3
  lw t1, 0(s1)             // miss
  addi t3, t3, 1
  addi t4, zero, 7
  lw t2, 16(s2)            // second miss
  addi t5, t3, 1
  mul t6, t4, t3
  add a4, t1, t2           // consumers of both
  sub a5, t2, t1
  CHECK_EQ(a4, VAL_A + VAL_B + 4, 20)
  CHECK_EQ(a5, VAL_B + 4 - VAL_A, 21)
  CHECK_EQ(t5, 5, 22)
  CHECK_EQ(t6, 28, 23)

  // ------------------------------------------------------------- 3: hit under miss
  PREP_ABSENT(s1, VAL_A)
  li t0, VAL_C
  sw t0, 0(s3)
  lw t0, 0(s3)             // LINE_C present
  fence
  .p2align 3
  lw t1, 0(s1)             // miss
  addi t4, zero, 9
  lw t2, 0(s3)             // hit under the miss
  add t5, t2, t4           // its consumer
  xori t6, t5, 0x55
  add a4, t1, t5           // consumer of the miss
  CHECK_EQ(t5, VAL_C + 9, 30)
  CHECK_EQ(t6, (VAL_C + 9) ^ 0x55, 31)
  CHECK_EQ(a4, VAL_A + VAL_C + 9, 32)

  // ------------------------------------------------------------- 4: attach, DTCM between
  PREP_ABSENT(s2, VAL_B)
  li t3, 0x1234
  .p2align 3
  lw t1, 0(s2)             // miss
  addi t3, t3, 1
  sw t3, 0(s4)             // DTCM store under the miss
  addi t4, t3, 1
  lw t2, 16(s2)            // same line: waits for the refill
  addi t5, t4, 1
  lw t6, 0(s4)             // DTCM load (forwarded or read)
  add a4, t1, t2
  CHECK_EQ(t1, VAL_B, 40)
  CHECK_EQ(t2, VAL_B + 4, 41)
  CHECK_EQ(t6, 0x1235, 42)
  CHECK_EQ(a4, VAL_B + VAL_B + 4, 43)
  CHECK_EQ(t5, 0x1237, 44)
  LOG_COUNT_IS(0, 50)

  DC_FLUSH_ALL
  TEST_PASS

  DC_HOOK

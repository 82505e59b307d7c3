// dcache_port: data accesses to the three regions behind the D-cache port (doc/dcache.rst,
// doc/architecture.rst "Memory map"). Stores and loads of every size and sign in Memory,
// Uncached memory and Device, each load followed at once by a dependent instruction; LR, SC
// and every AMO in Memory; LR, SC, AMO and cbo.clean in Uncached memory and Device, which
// raise an access fault (LR cause 5, SC, AMO and cbo cause 7, mtval the address) and leave
// the destination unchanged; cbo.clean, cbo.flush and cbo.inval of Memory lines; a load of
// Memory in the pair after an illegal instruction (its D-cache response is dropped by the
// flush, then the load runs again after the hook); fence and fence.i. Expected values are
// the program's own constants. The test ends with a whole-cache flush through the
// cache-control registers, so that the memory comparison at the end sees every store.
#include "dcache_test.h"

#define WORD_A 0x80F17F02

  DC_LOG_SPACE

// Stores WORD_A at off(base) and checks every load size and sign of it, then a byte and a
// halfword store merged into the word. code .. code + 9.
#define SIZES(base, off, code)      \
  li t2, WORD_A;                    \
  sw t2, off(base);                 \
  lw a1, off(base);                 \
  addi a2, a1, 1;                   \
  CHECK_EQ(a2, WORD_A + 1, code)    \
  lh a1, off(base);                 \
  CHECK_EQ(a1, 0x7F02, code + 1)    \
  lh a1, (off + 2)(base);           \
  CHECK_EQ(a1, 0xFFFF80F1, code + 2) \
  lhu a1, (off + 2)(base);          \
  CHECK_EQ(a1, 0x80F1, code + 3)    \
  lb a1, (off + 3)(base);           \
  CHECK_EQ(a1, 0xFFFFFF80, code + 4) \
  lbu a1, (off + 3)(base);          \
  CHECK_EQ(a1, 0x80, code + 5)      \
  lb a1, (off + 1)(base);           \
  CHECK_EQ(a1, 0x7F, code + 6)      \
  li t2, 0x55;                      \
  sb t2, off(base);                 \
  li t2, 0x1234;                    \
  sh t2, (off + 2)(base);           \
  lw a1, off(base);                 \
  CHECK_EQ(a1, 0x12347F55, code + 7) \
  li t2, 0xA5;                      \
  sb t2, (off + 5)(base);           \
  lbu a1, (off + 5)(base);          \
  CHECK_EQ(a1, 0xA5, code + 8)      \
  lhu a1, (off + 4)(base);          \
  srli a1, a1, 8;                   \
  CHECK_EQ(a1, 0xA5, code + 9)

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)
  li s1, IB_MEM_BASE
  li s2, IB_UNCACHED_BASE
  li s3, IB_DEVICE_BASE

  SIZES(s1, 0x40, 10)
  SIZES(s2, 0x40, 30)
  SIZES(s3, 0x40, 50)

  // AMOs in Memory: old value in rd, new value in memory
  li t2, 10
  sw t2, 0x80(s1)
  addi s4, s1, 0x80
  li a5, 5
  amoadd.w a3, a5, (s4)
  CHECK_EQ(a3, 10, 70)
  li a5, 0x77
  amoswap.w a3, a5, (s4)
  CHECK_EQ(a3, 15, 71)
  li a5, 0x100
  amoor.w a3, a5, (s4)
  CHECK_EQ(a3, 0x77, 72)
  li a5, 0x1F0
  amoand.w a3, a5, (s4)
  CHECK_EQ(a3, 0x177, 73)
  li a5, 0xFF
  amoxor.w a3, a5, (s4)
  CHECK_EQ(a3, 0x170, 74)
  li a5, -1
  amomax.w a3, a5, (s4)
  CHECK_EQ(a3, 0x18F, 75)
  amomaxu.w a3, a5, (s4)
  CHECK_EQ(a3, 0x18F, 76)
  li a5, 5
  amomin.w a3, a5, (s4)
  CHECK_EQ(a3, 0xFFFFFFFF, 77)
  amominu.w a3, a5, (s4)
  CHECK_EQ(a3, 0xFFFFFFFF, 78)
  lw a3, 0(s4)
  CHECK_EQ(a3, 5, 79)

  // LR and SC in Memory: a reserved SC succeeds, the next one fails and writes nothing
  addi s4, s1, 0x84
  li t2, 0x42
  sw t2, 0(s4)
  lr.w a3, (s4)
  CHECK_EQ(a3, 0x42, 80)
  li a5, 0x99
  sc.w a4, a5, (s4)
  CHECK_EQ(a4, 0, 81)
  lw a3, 0(s4)
  CHECK_EQ(a3, 0x99, 82)
  li a5, 0x66
  sc.w a4, a5, (s4)
  CHECK_EQ(a4, 1, 83)
  lw a3, 0(s4)
  CHECK_EQ(a3, 0x99, 84)

  // Cache-block operations on Memory lines: the data stays (clean and flush write it back)
  cbo.clean (s1)
  addi s4, s1, 0x80
  cbo.flush (s4)
  lw a3, 0(s4)
  CHECK_EQ(a3, 5, 85)
  addi s4, s1, 0x200
  cbo.inval (s4)        // a line never written: nothing is lost
  lw a3, 0x40(s1)
  CHECK_EQ(a3, 0x12347F55, 86)

  // Atomics and cbo outside Memory fault; the destination keeps its value
  li a3, 0x33
  lr.w a3, (s2)
  sc.w a3, a3, (s2)
  amoadd.w a3, a3, (s2)
  amoswap.w a3, a3, (s2)
  lr.w a3, (s3)
  sc.w a3, a3, (s3)
  amoor.w a3, a3, (s3)
  cbo.clean (s2)
  cbo.flush (s3)
  CHECK_EQ(a3, 0x33, 87)

  // A load in the pair after an illegal instruction: flushed with its response outstanding
  li t2, 0x0BADF00D
  sw t2, 0x100(s1)
  .align 3
  .word 0xffffffff
  nop
  lw a4, 0x100(s1)
  CHECK_EQ(a4, 0x0BADF00D, 88)

  fence
  fence.i
  fence rw, rw

  // The log
  LOG_COUNT_IS(10, 90)
  LOG_IS(0, IB_EXC_LOAD_ACCESS, IB_UNCACHED_BASE, 100)
  LOG_IS(1, IB_EXC_STORE_ACCESS, IB_UNCACHED_BASE, 102)
  LOG_IS(2, IB_EXC_STORE_ACCESS, IB_UNCACHED_BASE, 104)
  LOG_IS(3, IB_EXC_STORE_ACCESS, IB_UNCACHED_BASE, 106)
  LOG_IS(4, IB_EXC_LOAD_ACCESS, IB_DEVICE_BASE, 108)
  LOG_IS(5, IB_EXC_STORE_ACCESS, IB_DEVICE_BASE, 110)
  LOG_IS(6, IB_EXC_STORE_ACCESS, IB_DEVICE_BASE, 112)
  LOG_IS(7, IB_EXC_STORE_ACCESS, IB_UNCACHED_BASE, 114)
  LOG_IS(8, IB_EXC_STORE_ACCESS, IB_DEVICE_BASE, 116)
  la t0, dc_log
  lw t1, (8 * 9)(t0)
  CHECK_EQ(t1, IB_EXC_ILLEGAL_INSTR, 118)

  DC_FLUSH_ALL
  TEST_PASS

  DC_HOOK

// dcache_lines: the line states of the D-cache (doc/dcache.rst, "Lookup decisions", "MSHRs,
// refill and install", "Maintenance"). Lines of one set are 8 KiB apart in both
// configurations (ftl: set [12:5]; channel: set [10:5]), so NWAYS + 2 lines of a set force
// evictions. The program covers: a store miss into an invalid way, load and store hits on
// clean and dirty lines, load and store misses whose victim is clean or dirty (write-back),
// cbo.clean, cbo.flush and cbo.inval on dirty, clean and absent lines, loads after each
// (refetch from memory), the dirty eviction racing a cbo.clean, cbo.flush and cbo.inval of the
// victim (the line must be written back once and not lost), a load miss followed by a hit
// and by a second miss (hit under miss, one or two MSHRs), and code written into Memory by
// stores, made visible by fence.i and executed, twice. Expected values are the program's own;
// the reference model checks every retirement and the memory comparison at the end follows
// the whole-cache flush.
#include "dcache_test.h"

#ifdef IB_CFG_CHANNEL
#define NWAYS 2
#else
#define NWAYS 4
#endif
#define SET_STRIDE 0x2000
#define LINES_BASE 0x80010000
// The value stored in word w of line k of a set at offset set_off.
#define VAL(set_off, k, w) (0x10000000 + ((set_off) << 12) + ((k) << 8) + (w))

  DC_LOG_SPACE

// s1 = base of line k of the set at set_off (uses t0).
#define LINE(reg, set_off, k) \
  li reg, LINES_BASE + (set_off) + (k) * SET_STRIDE

// Stores VAL into words 0 and 7 of line k.
#define STORE_LINE(set_off, k)            \
  LINE(s1, set_off, k);                   \
  li t2, VAL(set_off, k, 0);              \
  sw t2, 0(s1);                           \
  li t2, VAL(set_off, k, 7);              \
  sw t2, 28(s1)

// Loads words 0 and 7 of line k and checks them against VAL (or 0 when never written).
#define CHECK_LINE(set_off, k, code)      \
  LINE(s1, set_off, k);                   \
  lw a1, 0(s1);                           \
  CHECK_EQ(a1, VAL(set_off, k, 0), code)  \
  lw a1, 28(s1);                          \
  CHECK_EQ(a1, VAL(set_off, k, 7), code + 1)

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)

  // ---------------------------------------------------------------- set 0x000: the states
  // Store misses fill the invalid ways (write-allocate); the lines are dirty.
  .set k, 0
  .rept NWAYS
  STORE_LINE(0x000, k)
  .set k, k + 1
  .endr
  // Load hits on dirty lines
  CHECK_LINE(0x000, 0, 10)
  CHECK_LINE(0x000, NWAYS - 1, 12)
  // cbo.clean of a dirty line: written back, stays cached and clean; load and store hits on it
  LINE(s1, 0x000, 0)
  cbo.clean (s1)
  CHECK_LINE(0x000, 0, 14)
  li t2, VAL(0x000, 0, 0)
  sw t2, 0(s1)              // store hit on a clean line: dirty again, same data
  // A load miss with a dirty victim, then a store miss with a dirty or clean victim
  CHECK_EQ(zero, 0, 16)
  LINE(s1, 0x000, NWAYS)
  lw a1, 4(s1)
  CHECK_EQ(a1, 0, 17)       // never written: memory's zero
  STORE_LINE(0x000, NWAYS)
  STORE_LINE(0x000, NWAYS + 1)
  // Every line of the set again: misses, with dirty victims, write-backs and refetches
  .set k, 0
  .rept NWAYS + 2
  CHECK_LINE(0x000, k, 20 + 2 * k)
  .set k, k + 1
  .endr
  // cbo.flush of every line (dirty, clean or absent), then loads: refetched from memory
  .set k, 0
  .rept NWAYS + 2
  LINE(s1, 0x000, k)
  cbo.flush (s1)
  .set k, k + 1
  .endr
  .set k, 0
  .rept NWAYS + 2
  CHECK_LINE(0x000, k, 40 + 2 * k)
  .set k, k + 1
  .endr
  // cbo.inval of clean lines (and of an absent one): nothing is lost, the next load refetches
  LINE(s1, 0x000, 0)
  cbo.inval (s1)
  LINE(s1, 0x000, 1)
  cbo.inval (s1)
  LINE(s1, 0x000, NWAYS + 7)
  cbo.inval (s1)
  CHECK_LINE(0x000, 0, 60)
  CHECK_LINE(0x000, 1, 62)
  // A byte store miss: the other bytes of the word come from memory
  LINE(s1, 0x000, NWAYS + 1)
  cbo.flush (s1)
  li t2, 0xEE
  sb t2, 1(s1)
  lw a1, 0(s1)
  CHECK_EQ(a1, (VAL(0x000, NWAYS + 1, 0) & 0xFFFF00FF) | 0xEE00, 64)
  li t2, VAL(0x000, NWAYS + 1, 0)
  sw t2, 0(s1)

  // ---------------------------------------------------------------- the eviction races
  // In an empty set: NWAYS dirty lines, loads of lines 1..NWAYS-1 (line 0 is the least
  // recently used), then an access to line NWAYS that evicts line 0 and at once the cbo of
  // line 0 while its victim copy or write-back is in flight.
#define RACE(set_off, evict_load, cbo_insn, twice, code) \
  .set k, 0;                                   \
  .rept NWAYS;                                 \
  STORE_LINE(set_off, k);                      \
  .set k, k + 1;                               \
  .endr;                                       \
  .set k, 1;                                   \
  .rept NWAYS - 1;                             \
  CHECK_LINE(set_off, k, code);                \
  .set k, k + 1;                               \
  .endr;                                       \
  LINE(s1, set_off, NWAYS);                    \
  LINE(s2, set_off, 0);                        \
  li t2, VAL(set_off, NWAYS, 0);               \
  .if evict_load;                              \
  lw a3, 0(s1);                                \
  .else;                                       \
  sw t2, 0(s1);                                \
  .endif;                                      \
  cbo_insn (s2);                               \
  .if twice;                                   \
  cbo_insn (s2);                               \
  .endif;                                      \
  lw a2, 0(s1);                                \
  CHECK_LINE(set_off, 0, code + 2);            \
  .set k, 0;                                   \
  .rept NWAYS;                                 \
  LINE(s1, set_off, k);                        \
  cbo.flush (s1);                              \
  .set k, k + 1;                               \
  .endr;                                       \
  CHECK_LINE(set_off, 0, code + 4)

  RACE(0x020, 0, cbo.clean, 0, 70)    // store miss evicts, clean races
  RACE(0x040, 0, cbo.flush, 0, 80)    // store miss evicts, flush races
  RACE(0x060, 0, cbo.inval, 0, 90)    // store miss evicts, inval must not drop it
  RACE(0x080, 1, cbo.clean, 0, 100)   // load miss evicts, clean races
  RACE(0x0A0, 0, cbo.clean, 1, 110)   // store miss evicts, two cleans back to back

  // ---------------------------------------------------------------- hit under miss
  // Line A (set 0x0C0) cached; B (set 0x0E0) and C (set 0x100) not: a miss then a hit, and
  // two misses in a row (two MSHRs in ftl, one in channel).
  STORE_LINE(0x0C0, 0)
  STORE_LINE(0x0E0, 0)
  STORE_LINE(0x100, 0)
  LINE(s1, 0x0E0, 0)
  cbo.flush (s1)
  LINE(s1, 0x100, 0)
  cbo.flush (s1)
  LINE(s1, 0x0E0, 0)
  LINE(s2, 0x0C0, 0)
  LINE(s3, 0x100, 0)
  lw a1, 0(s1)              // miss
  lw a2, 0(s2)              // hit under the miss
  lw a3, 28(s3)             // a second miss
  lw a4, 28(s1)             // the first line, word 7: from the line buffer or the array
  CHECK_EQ(a1, VAL(0x0E0, 0, 0), 120)
  CHECK_EQ(a2, VAL(0x0C0, 0, 0), 121)
  CHECK_EQ(a3, VAL(0x100, 0, 7), 122)
  CHECK_EQ(a4, VAL(0x0E0, 0, 7), 123)
  cbo.flush (s1)
  cbo.flush (s3)
  lw a1, 4(s1)              // miss
  add a5, a1, a1            // its use at once
  lw a3, 0(s3)              // a second miss behind it
  CHECK_EQ(a5, 0, 124)
  CHECK_EQ(a3, VAL(0x100, 0, 0), 125)

  // ---------------------------------------------------------------- code in Memory
  // Two instructions (li a0, n; ret) stored into Memory, fence.i, called; then rewritten.
  li s1, LINES_BASE + 0x8000
  li t2, 0x05A00513         // addi a0, zero, 0x5A
  sw t2, 0(s1)
  li t2, 0x00008067         // jalr zero, 0(ra)
  sw t2, 4(s1)
  fence.i
  li a0, 0
  jalr ra, 0(s1)
  CHECK_EQ(a0, 0x5A, 130)
  li t2, 0x0A500513         // addi a0, zero, 0xA5
  sw t2, 0(s1)
  fence.i
  li a0, 0
  jalr ra, 0(s1)
  CHECK_EQ(a0, 0xA5, 131)

  LOG_COUNT_IS(0, 140)
  DC_FLUSH_ALL
  TEST_PASS

  DC_HOOK

// ecc_scrub: errors found by the background scrubber (test bench test ecc,
// dv/env/ib_test_ecc.sv), injected through the mailbox (ecc_mailbox.h). The scrubber reads
// one word every TcmScrubInterval (1024) cycles in word-address order from the start of each
// TCM (doc/tcm.rst, "Scrubber"), so it reaches word 18 of ITCM about 18,000 cycles and word
// 40 of DTCM about 40,000 cycles after the TCMs are initialized; the program starts a few
// thousand cycles after that. Injected at the start of the program:
//  ITCM word 18 (0x1000_0048), single-bit: start-up code that ran once and is not fetched again
//  ITCM word 20 (0x1000_0050), double-bit: likewise
//  DTCM word 40 (0x2000_00a0), single-bit, and DTCM word 42 (0x2000_00a8), double-bit: inside
//    this program's scrub_area, which nothing else reads
// For each the program waits for the scrubber's event (at most 200,000 cycles) and checks it:
// the single-bit errors corrected, written back and reported once with the scrubber as source,
// the double-bit errors reported as uncorrected. A core load of the DTCM single-bit word then
// gives its data with no further event.
#include "ecc_mailbox.h"

  // No linker relaxation, as in the other ecc_ programs.
  .option norelax

#define ITCM_SINGLE (IB_ITCM_BASE + 0x48)
#define ITCM_DOUBLE (IB_ITCM_BASE + 0x50)
#define DTCM_SINGLE (IB_DTCM_BASE + 0xa0)
#define DTCM_DOUBLE (IB_DTCM_BASE + 0xa8)
#define WAIT_CYCLES 200000
#define PAT_A 0x3c3c5aa5
#define PAT_B 0x600dcafe

  .section .bss
  .p2align 3
scrub_area:
  .skip 0x400
scrub_area_end:

  .text
  .globl main
main:
  SET_TRAP_HOOK(ecc_hook)
  // NMI_EN.UNC is on at reset (doc/fault.rst); this program takes no NMI for its uncorrected
  // events: mask it (FATAL | WDT stay).
  li t0, 0x50002008
  li t1, 0xC
  sw t1, 0(t0)
  TRAP_EXPECT(fail_trap)
  // The DTCM words must lie in scrub_area
  li s2, DTCM_SINGLE
  li s3, DTCM_DOUBLE
  la t0, scrub_area
  bgeu s2, t0, 1f
  li a0, 1
  j ib_fail
1:
  la t0, scrub_area_end
  bltu s3, t0, 2f
  li a0, 2
  j ib_fail
2:
  li t0, PAT_A
  sw t0, 0(s2)
  li t0, PAT_B
  sw t0, 0(s3)
  li s0, ITCM_SINGLE
  li s1, ITCM_DOUBLE
  INJECT(s0, 1, 10)
  INJECT(s1, 2, 11)
  INJECT(s2, 1, 12)
  INJECT(s3, 2, 13)

  WAIT_EVENT(s0, SRC_ITCM_SCRUB, WAIT_CYCLES, 20)
  CHECK_EVENTS(s0, SRC_ITCM_SCRUB, 1, 0, 0, 21)
  CHECK_EVENTS(s0, SRC_ITCM_FETCH, 0, 0, 0, 22)
  WAIT_EVENT(s1, SRC_ITCM_SCRUB, WAIT_CYCLES, 23)
  CHECK_EVENTS(s1, SRC_ITCM_SCRUB, 0, 1, 0, 24)
  WAIT_EVENT(s2, SRC_DTCM_SCRUB, WAIT_CYCLES, 30)
  CHECK_EVENTS(s2, SRC_DTCM_SCRUB, 1, 0, 0, 31)
  WAIT_EVENT(s3, SRC_DTCM_SCRUB, WAIT_CYCLES, 32)
  CHECK_EVENTS(s3, SRC_DTCM_SCRUB, 0, 1, 0, 33)

  lw t1, 0(s2)
  CHECK_EQ(t1, PAT_A, 40)
  CHECK_EVENTS(s2, SRC_DTCM_CORE, 0, 0, 0, 41)
  CHECK_EVENTS(s2, SRC_DTCM_SCRUB, 1, 0, 0, 42)
  CHECK_NO_TRAP(43)
  TEST_PASS

fail_trap:
  li a0, 99
  j ib_fail

  MB_FUNCTIONS

// nmi_csr.S: the Smrnmi CSRs as registers (doc/registers.rst): mncause and mnscratch hold the
// 32 bits written, mnepc holds them with bit 0 zero, and each is written at its own address
// only: a write of mnscratch, mnepc or mnstatus leaves mncause as it was, and a write of
// mncause leaves mnscratch. mnstatus is written back with the value read (NMIE stays set, as
// the start-up code left it). Every read is also compared with the reference model. Not
// compared with Spike (not in TESTS_SPIKE): the register model of mncause is this design's.
#include "isa/isa_test.h"

TEST_BEGIN
  li a1, 0x80000005
  csrw mncause, a1
  csrr a3, mncause
  CHECK(1, a3, 0x80000005)
  li a1, 0x12345678
  csrw mnscratch, a1
  csrr a3, mncause
  CHECK(2, a3, 0x80000005)
  csrr a3, mnscratch
  CHECK(3, a3, 0x12345678)
  li a1, 0x10000103
  csrw mnepc, a1
  csrr a3, mncause
  CHECK(4, a3, 0x80000005)
  csrr a3, mnepc
  CHECK(5, a3, 0x10000102)
  csrr a2, mnstatus
  csrw mnstatus, a2
  csrr a3, mncause
  CHECK(6, a3, 0x80000005)
  li a1, 0x0000000b
  csrw mncause, a1
  csrr a3, mnscratch
  CHECK(7, a3, 0x12345678)
  csrr a3, mncause
  CHECK(8, a3, 0x0000000b)
TEST_END

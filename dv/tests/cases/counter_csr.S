// counter_csr.S: minstreth as a register (RISC-V privileged specification, "Machine Hardware
// Performance Monitor"; doc/registers.rst): a write of minstreth sets the high half, and a
// write of minstret leaves it as it was (the low half is small, so the increment does not
// carry into it). Every read is also compared with the reference model. Not compared with
// Spike (not in TESTS_SPIKE), like the other programs that write the counters.
#include "isa/isa_test.h"

TEST_BEGIN
  li a1, 0x0000005a
  csrw minstreth, a1
  csrr a3, minstreth
  CHECK(1, a3, 0x5a)
  csrw minstret, x0
  csrr a3, minstreth
  CHECK(2, a3, 0x5a)
  li a1, 0x00000a5a
  csrw minstreth, a1
  csrr a3, minstreth
  CHECK(3, a3, 0xa5a)
  csrw minstreth, x0
  csrr a3, minstreth
  CHECK(4, a3, 0)
TEST_END

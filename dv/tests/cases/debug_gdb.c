// debug_gdb.c: the program GDB loads into ITCM and DTCM in the debug_gdb test
// (dv/env/ib_test_debug_gdb.sv, dv/debug/debug_gdb.gdb). main fills ib_gdb_squares with the
// squares of 0..9 and passes their sum (285) to ib_gdb_checkpoint, where GDB stops and reads
// the argument and the array; main then ends with code 0 if ib_gdb_result holds the sum.
#include <stdint.h>

#define IB_GDB_COUNT 10

volatile uint32_t ib_gdb_result;
uint32_t ib_gdb_squares[IB_GDB_COUNT];

__attribute__((noinline)) void ib_gdb_checkpoint(uint32_t sum) {
  ib_gdb_result = sum;
}

int main(void) {
  uint32_t sum = 0;
  for (uint32_t i = 0; i < IB_GDB_COUNT; i++) {
    ib_gdb_squares[i] = i * i;
    sum += ib_gdb_squares[i];
  }
  ib_gdb_checkpoint(sum);
  return (ib_gdb_result == 285) ? 0 : 1;
}

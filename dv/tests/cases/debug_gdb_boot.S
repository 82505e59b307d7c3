// debug_gdb_boot.S: the program the debug_gdb test starts the core with
// (dv/env/ib_test_debug_gdb.sv): it spins at ib_gdb_idle until GDB halts the core, loads
// debug_gdb.elf over it and starts that program at its entry point.
  .text
  .globl main
main:
  .globl ib_gdb_idle
ib_gdb_idle:
  j ib_gdb_idle

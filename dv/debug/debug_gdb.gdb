# debug_gdb.gdb: the debug_gdb test's GDB script (dv/env/ib_test_debug_gdb.sv), run by
# gdb-multiarch in batch mode on debug_gdb.elf after `target extended-remote` to OpenOCD's GDB
# server. It loads the program into ITCM and DTCM over the debugger (system-bus writes),
# stops at ib_gdb_checkpoint (a software breakpoint: OpenOCD writes ebreak into ITCM), reads
# the argument and a variable against the program's known values, stops again at the end of
# test (ib_exit_raw, the tohost write of crt0) with a0 = 1 (code 0), and lets the program end.
# A mismatch ends GDB with status 1.
set pagination off
set confirm off
set print pretty off
monitor halt
load
if $pc != _start
  echo FAIL: pc is not the entry point after load\n
  quit 1
end
break ib_gdb_checkpoint
continue
if $pc < ib_gdb_checkpoint || $pc > ib_gdb_checkpoint + 8
  echo FAIL: not stopped in ib_gdb_checkpoint\n
  quit 1
end
print sum
if sum != 285
  echo FAIL: sum\n
  quit 1
end
print ib_gdb_squares
if ib_gdb_squares[9] != 81 || ib_gdb_squares[3] != 9
  echo FAIL: ib_gdb_squares\n
  quit 1
end
finish
print ib_gdb_result
if ib_gdb_result != 285
  echo FAIL: ib_gdb_result\n
  quit 1
end
delete
break ib_exit_raw
continue
if $a0 != 1
  echo FAIL: end-of-test code\n
  quit 1
end
delete
echo PASS: debug_gdb script\n
monitor resume
detach
quit 0

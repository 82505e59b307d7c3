# debug_openocd.tcl: the debug_openocd test's OpenOCD script (dv/env/ib_test_debug_openocd.sv),
# run against dv/tests/cases/debug_openocd.S. The test bench sets the program's addresses
# (ib_sym_*) and the hart ID before dv/debug/openocd.cfg. Every value read is compared with
# the program's known state or with what the script wrote; the first mismatch ends OpenOCD with
# an error status. Register reads use -force, so they reach the target, not OpenOCD's cache.

# GPR names in OpenOCD, x1..x31
set ib_gprs {ra sp gp tp t0 t1 t2 fp s1 a0 a1 a2 a3 a4 a5 a6 a7 s2 s3 s4 s5 s6 s7 s8 s9 s10 s11}
lappend ib_gprs t3 t4 t5 t6

proc ib_fail {msg} {
  echo "FAIL: $msg"
  shutdown error
  error $msg
}

proc ib_expect {what got expected} {
  if {$got != $expected} {
    ib_fail [format "%s: read 0x%08x, expected 0x%08x" $what $got $expected]
  }
  echo [format "ok %s = 0x%08x" $what $got]
}

proc ib_reg {name} {
  return [dict get [ib.cpu get_reg -force [list $name]] $name]
}

proc ib_set_reg {name value} {
  ib.cpu set_reg [dict create $name $value]
}

proc ib_mem {addr width} {
  return [lindex [read_memory $addr $width 1] 0]
}

init

# Halt at the spin loop; the halt came from haltreq (dcsr.cause 3) in M-mode.
halt 60000
if {[ib.cpu curstate] ne "halted"} {
  ib_fail "the hart did not halt"
}
ib_expect "pc at the spin loop" [ib_reg pc] $ib_sym_wait
set dcsr [ib_reg dcsr]
ib_expect "dcsr.debugver" [expr {($dcsr >> 28) & 0xf}] 4
ib_expect "dcsr.cause" [expr {($dcsr >> 6) & 0x7}] 3
ib_expect "priv" [ib_reg priv] 3

# Every GPR: the program's values, then the debugger's.
set n 1
foreach r $ib_gprs {
  ib_expect "x$n ($r)" [ib_reg $r] [expr {(0xA5000000 + $n * 0x00010101) & 0xffffffff}]
  incr n
}
set n 1
foreach r $ib_gprs {
  ib_set_reg $r [expr {(0x3C000000 + $n * 0x00020003) & 0xffffffff}]
  incr n
}
set n 1
foreach r $ib_gprs {
  ib_expect "x$n ($r) written" [ib_reg $r] [expr {(0x3C000000 + $n * 0x00020003) & 0xffffffff}]
  incr n
}
ib_expect "zero" [ib_reg zero] 0

# CSRs: the specification's values, the program's, and scratch registers written and read.
ib_expect "misa" [ib_reg misa] 0x40101107
ib_expect "mhartid" [ib_reg mhartid] $ib_hart_id
ib_expect "mvendorid" [ib_reg mvendorid] 0
ib_expect "mtvec" [ib_reg mtvec] $ib_sym_trap
ib_expect "mstatus" [ib_reg mstatus] 0
ib_set_reg mscratch 0x1234abcd
ib_expect "mscratch" [ib_reg mscratch] 0x1234abcd
ib_set_reg mepc 0x10000101
ib_expect "mepc (bit 0 reads 0)" [ib_reg mepc] 0x10000100
ib_set_reg dscratch0 0x0badf00d
ib_expect "dscratch0" [ib_reg dscratch0] 0x0badf00d
ib_set_reg dscratch1 0xfeedc0de
ib_expect "dscratch1" [ib_reg dscratch1] 0xfeedc0de
set c0 [ib_reg mcycle]
set c1 [ib_reg mcycle]
if {$c1 == $c0} {
  ib_fail "mcycle does not count in debug mode with dcsr.stopcount 0"
}

# Memory through system-bus access: the program's data, then words, halfwords and bytes.
ib_expect "ib_ocd_data" [ib_mem $ib_sym_data 32] 0x13579bdf
ib_expect "ib_ocd_data + 4" [ib_mem [expr {$ib_sym_data + 4}] 32] 0x2468ace0
ib_expect "ib_ocd_data + 2 (16 bits)" [ib_mem [expr {$ib_sym_data + 2}] 16] 0x1357
ib_expect "ib_ocd_data + 1 (8 bits)" [ib_mem [expr {$ib_sym_data + 1}] 8] 0x9b
write_memory $ib_sym_buf 32 {0xcafef00d 0x11111111}
write_memory [expr {$ib_sym_buf + 4}] 16 {0xbeef}
write_memory [expr {$ib_sym_buf + 6}] 8 {0x5a 0xc3}
ib_expect "ib_ocd_buf" [ib_mem $ib_sym_buf 32] 0xcafef00d
ib_expect "ib_ocd_buf + 4" [ib_mem [expr {$ib_sym_buf + 4}] 32] 0xc35abeef
set words [read_memory $ib_sym_data 32 2]
ib_expect "block read, word 0" [lindex $words 0] 0x13579bdf
ib_expect "block read, word 1" [lindex $words 1] 0x2468ace0

# A hardware breakpoint (a trigger) on ib_ocd_target; resume at ib_ocd_check.
bp $ib_sym_target 4 hw
ib_set_reg pc $ib_sym_check
resume
wait_halt 120000
ib_expect "pc at the breakpoint" [ib_reg pc] $ib_sym_target
ib_expect "dcsr.cause (trigger)" [expr {([ib_reg dcsr] >> 6) & 0x7}] 2
ib_expect "a0 at the breakpoint" [ib_reg a0] 0x600dcafe

# One single step over the first instruction of ib_ocd_target. OpenOCD 0.12 steps with the
# breakpoint's trigger still set (it takes triggers out only for watchpoints), and the trigger
# fires before the instruction: remove the breakpoint first, as GDB does.
rbp $ib_sym_target
step
ib_expect "pc after the step" [ib_reg pc] $ib_sym_step_next
ib_expect "a0 after the step" [ib_reg a0] 0x600dcaff
ib_expect "dcsr.cause (step)" [expr {([ib_reg dcsr] >> 6) & 0x7}] 4

# Let the program check the rest and end.
resume
echo "PASS: debug_openocd script"
shutdown

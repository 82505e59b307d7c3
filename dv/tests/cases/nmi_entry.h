// nmi_entry.h: an entry at the mtvec base for assembly tests that take resumable NMIs
// (Smrnmi, doc/backend.rst: the NMI vector is the mtvec base; mnstatus.NMIE is 0 in the NMI
// handler and 1 in an exception handler). NMI_ENTRY(label, counter) places the entry at label:
// an NMI increments the word at counter and returns with mnret; an exception goes on to the
// start-up code's entry (ib_trap_entry) and its hook. Uses the stack (8 bytes).
#ifndef NMI_ENTRY_H
#define NMI_ENTRY_H

#ifndef MNRET
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073
#endif

#define NMI_ENTRY(label, counter) \
  .balign 4;                      \
label:                            \
  addi sp, sp, -8;                \
  sw t0, 0(sp);                   \
  csrr t0, mnstatus;              \
  andi t0, t0, 8;                 \
  bnez t0, 1f;                    \
  sw t1, 4(sp);                   \
  la t1, counter;                 \
  lw t0, 0(t1);                   \
  addi t0, t0, 1;                 \
  sw t0, 0(t1);                   \
  lw t1, 4(sp);                   \
  lw t0, 0(sp);                   \
  addi sp, sp, 8;                 \
  MNRET;                          \
1:                                \
  lw t0, 0(sp);                   \
  addi sp, sp, 8;                 \
  j ib_trap_entry

#endif  // NMI_ENTRY_H

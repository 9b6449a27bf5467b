#ifndef PRIV_TEST_H
#define PRIV_TEST_H

#include "enc_test.h"

#define MSTATUS_SIE    0x2
#define MSTATUS_MIE    0x8
#define MSTATUS_SPP    0x100
#define MSTATUS_MPP_S  0x800
#define MSTATUS_TVM    0x100000
#define MSTATUS_TW     0x200000
#define MSTATUS_TSR    0x400000
#define IRQ_SSI_BIT    0x2
#define IRQ_STI_BIT    0x20
#define IRQ_MACHINE    0xaaa
#define IRQ_SUPERVISOR 0x222

// Stop with a failure code when a register does not hold a label's address
#define CHECK_LABEL(reg, label, code) \
  la t4, label;                       \
  beq reg, t4, 1f;                    \
  li a0, code;                        \
  j enc_exit;                         \
1:

// Leave M for the mode in MPP at a label
#define MRET_TO(mpp, label) \
  li t0, MSTATUS_MPP;       \
  csrc mstatus, t0;         \
  li t0, mpp;               \
  csrs mstatus, t0;         \
  la t0, label;             \
  csrw mepc, t0;            \
  mret

// One PMP entry over all memory, so that S and U reach it
#define OPEN_PMP     \
  li t0, -1;         \
  csrw pmpaddr0, t0; \
  li t0, 0x1f;       \
  csrw pmpcfg0, t0

  # Trap handlers
  # Each keeps to t5 and t6. An exception leaves its cause in t6 and resumes
  # after the 4-byte instruction that trapped. An ECALL comes back in the
  # handler's own mode, and the S handler sends an ECALL from U back to S
  # when a7 is 1. An interrupt leaves its cause in t6 and its epc in t5, and
  # the handler turns off every enable its mode reaches.
  .text
  .option push
  .option norvc
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  bltz t6, 2f
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  li t5, 8
  bltu t6, t5, 1f
  li t5, 11
  bgtu t6, t5, 1f
  li t5, MSTATUS_MPP
  csrs mstatus, t5
1:
  mret
2:
  li t5, IRQ_MACHINE
  csrc mie, t5
  csrr t5, mepc
  mret

  .align 2
s_handler:
  csrr t6, scause
  bltz t6, 2f
  csrr t5, sepc
  addi t5, t5, 4
  csrw sepc, t5
  li t5, 8
  bne t6, t5, 1f
  li t5, 1
  bne a7, t5, 1f
  li t5, MSTATUS_SPP
  csrs sstatus, t5
1:
  sret
2:
  li t5, IRQ_SUPERVISOR
  csrc sie, t5
  csrr t5, sepc
  sret
  .option pop

#endif

#ifndef H_TEST_H
#define H_TEST_H

#include "enc_test.h"

#define MSTATUS_SIE        0x2
#define MSTATUS_MIE        0x8
#define MSTATUS_SPIE       0x20
#define MSTATUS_TVM        0x100000
#define MSTATUS_TW         0x200000
#define MSTATUS_TSR        0x400000
#define MSTATUS_FS         0x6000
#define HSTATUS_GVA        0x40
#define HSTATUS_HU         0x200
#define HSTATUS_VTVM       0x100000
#define HSTATUS_VTW        0x200000
#define HSTATUS_VTSR       0x400000
#define HIP_VSSIP          0x4
#define HIP_VSTIP          0x40
#define HIP_VSEIP          0x400
#define HIP_VS_ALL         0x444
#define CAUSE_ILLEGAL      2
#define CAUSE_BREAKPOINT   3
#define CAUSE_LOAD_ACCESS  5
#define CAUSE_ECALL_U      8
#define CAUSE_ECALL_HS     9
#define CAUSE_ECALL_VS     10
#define CAUSE_ECALL_M      11
#define CAUSE_LOAD_PAGE    13
#define CAUSE_STORE_PAGE   15
#define CAUSE_VIRTUAL      22
#define CAUSE_INTERRUPT    0x8000000000000000

#ifdef __ASSEMBLER__

  .option arch, +h

// Stop with a failure code when a register does not hold a label's address
#define CHECK_LABEL(reg, label, code) \
  la t4, label;                       \
  beq reg, t4, 1f;                    \
  li a0, code;                        \
  j enc_exit;                         \
1:

// Stop with a failure code when the bits of a mask in a register differ
#define CHECK_BITS(reg, mask, expected, code) \
  li t4, mask;                                \
  and t4, reg, t4;                            \
  li t3, expected;                            \
  beq t4, t3, 1f;                             \
  li a0, code;                                \
  j enc_exit;                                 \
1:

// One PMP entry over all memory, so that every mode reaches it
#define OPEN_PMP     \
  li t0, -1;         \
  csrw pmpaddr0, t0; \
  li t0, 0x1f;       \
  csrw pmpcfg0, t0

// Leave M for a privilege and V at a label
#define M_ENTER(mpp, mpv, label) \
  li t0, MSTATUS_MPP | MSTATUS_MPV; \
  csrc mstatus, t0;                 \
  li t0, (mpp << 11) | (mpv << 39); \
  csrs mstatus, t0;                 \
  la t0, label;                     \
  csrw mepc, t0;                    \
  mret

// Leave HS (or M) by SRET for a privilege and V at a label. SPIE is
// cleared so that HS keeps SIE off through the traps that follow.
#define HS_ENTER(spp, spv, label)     \
  li t0, MSTATUS_SPP | MSTATUS_SPIE;  \
  csrc sstatus, t0;               \
  li t0, spp << 8;                \
  csrs sstatus, t0;               \
  li t0, HSTATUS_SPV;             \
  csrc hstatus, t0;               \
  li t0, spv << 7;                \
  csrs hstatus, t0;               \
  la t0, label;                   \
  csrw sepc, t0;                  \
  sret

// Leave VS for VU at a label
#define VS_ENTER_VU(label) \
  li t0, MSTATUS_SPP;      \
  csrc sstatus, t0;        \
  la t0, label;            \
  csrw sepc, t0;           \
  sret

// Trap handlers of M, HS and VS. Only t5 and t6 are used. Each reads the
// trap CSRs of its level, so the comparison checks them, and leaves the
// cause in t6. An exception resumes after the 4-byte instruction that
// trapped, and an environment call comes back in the handler's own mode.
// An interrupt leaves its epc in t5 and turns off the enable of its cause.
// The HS handler reads the trapping instruction with HLVX.HU when s10 is
// set.
  .text
  .option push
  .option norvc
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t5, mtval
  csrr t5, CSR_MTVAL2
  csrr t5, CSR_MTINST
  csrr t5, mstatus
  csrr t5, mepc
  csrr t6, mcause
  bltz t6, 2f
  addi t5, t5, 4
  csrw mepc, t5
  addi t5, t6, -CAUSE_ECALL_U
  sltiu t5, t5, 4
  beqz t5, 1f
  li t5, MSTATUS_MPP
  csrs mstatus, t5
1:
  mret
2:
  li t5, 1
  sll t5, t5, t6
  csrc mie, t5
  csrr t5, mepc
  mret

  .align 2
  .globl h_hs_trap
h_hs_trap:
  csrr t5, stval
  csrr t5, htval
  csrr t5, htinst
  csrr t5, hstatus
  csrr t5, sstatus
  csrr t5, sepc
  csrr t6, scause
  bltz t6, 3f
  beqz s10, 1f
  hlvx.hu t6, (t5)
  csrr t6, scause
1:
  addi t5, t5, 4
  csrw sepc, t5
  addi t5, t6, -CAUSE_ECALL_U
  sltiu t5, t5, 3
  beqz t5, 2f
  li t5, MSTATUS_SPP
  csrs sstatus, t5
  li t5, HSTATUS_SPV
  csrc hstatus, t5
2:
  sret
3:
  li t5, 1
  sll t5, t5, t6
  csrc sie, t5
  csrc hie, t5
  csrr t5, sepc
  sret

  .align 2
  .globl h_vs_trap
h_vs_trap:
  csrr t5, stval
  csrr t5, sstatus
  csrr t5, sepc
  csrr t6, scause
  bltz t6, 2f
  addi t5, t5, 4
  csrw sepc, t5
  addi t5, t6, -CAUSE_ECALL_U
  bnez t5, 1f
  li t5, MSTATUS_SPP
  csrs sstatus, t5
1:
  sret
2:
  li t5, 1
  sll t5, t5, t6
  csrc sie, t5
  csrr t5, sepc
  sret
  .option pop

// Trap vectors, data and start of a program
#define H_SETUP                \
  OPEN_PMP;                    \
  la t0, h_hs_trap;            \
  csrw stvec, t0;              \
  la t0, h_vs_trap;            \
  csrw vstvec, t0;             \
  li t0, 7;                    \
  csrw mcounteren, t0;         \
  csrw hcounteren, t0;         \
  csrw scounteren, t0;         \
  li s10, 0

#endif
#endif

#include "enc_test.h"

#define MSTATUS_MPP_S 0x800
#define FCSR_FRM_SHIFT 5
#define CAUSE_ILLEGAL 2

// Leave M for S at a label
#define MRET_S(label)     \
  li t0, MSTATUS_MPP;     \
  csrc mstatus, t0;       \
  li t0, MSTATUS_MPP_S;   \
  csrs mstatus, t0;       \
  la t0, label;           \
  csrw mepc, t0;          \
  mret

// A dynamic-rounding op that must trap as illegal, with its own bits in the
// trap value that the handler copied to t3
#define EXPECT_ILLEGAL(code, ...) \
  li t6, 0;                      \
  li t3, 0;                      \
2:                               \
  __VA_ARGS__;                   \
  ENC_CHECK(t6, CAUSE_ILLEGAL, code) \
  la t0, 2b;                     \
  lwu t0, 0(t0);                 \
  beq t3, t0, 3f;                \
  li a0, code + 100;             \
  j enc_exit;                    \
3:

// A dynamic-rounding op that must not trap
#define EXPECT_LEGAL(code, ...) \
  li t6, 0;                    \
  __VA_ARGS__;                 \
  ENC_CHECK(t6, 0, code)

// Every reserved frm, through frm and through fcsr, against each FP pipe
#define RESERVED_CASES(base)                         \
  csrwi frm, 5;                                      \
  EXPECT_ILLEGAL(base + 1, fadd.d f3, f1, f2)        \
  EXPECT_ILLEGAL(base + 2, fmadd.s f4, f1, f2, f1)   \
  csrwi frm, 6;                                      \
  EXPECT_ILLEGAL(base + 3, fdiv.d f3, f1, f2)        \
  EXPECT_ILLEGAL(base + 4, fsqrt.s f4, f2)           \
  csrwi frm, 7;                                      \
  EXPECT_ILLEGAL(base + 5, fcvt.w.d a2, f1)          \
  EXPECT_ILLEGAL(base + 6, fcvt.s.d f4, f1)          \
  li t0, 5 << FCSR_FRM_SHIFT;                        \
  csrw fcsr, t0;                                     \
  EXPECT_ILLEGAL(base + 7, fmul.d f3, f1, f2)        \
  li t0, 6 << FCSR_FRM_SHIFT;                        \
  csrw fcsr, t0;                                     \
  EXPECT_ILLEGAL(base + 8, fcvt.l.d a3, f2)          \
  fsrmi 7;                                           \
  EXPECT_ILLEGAL(base + 9, fsub.s f4, f1, f2)        \
  fsrmi 4;                                           \
  EXPECT_LEGAL(base + 10, fadd.d f5, f1, f2)         \
  csrwi frm, 5;                                      \
  EXPECT_LEGAL(base + 11, fadd.d f5, f1, f2, rne)    \
  csrwi frm, 0

  # Trap handlers
  # Each keeps to t3, t5 and t6. An exception leaves its cause in t6 and its
  # trap value in t3, and resumes after the instruction that trapped. An
  # ECALL from S comes back in M.
  .text
  .option norvc
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  csrr t3, mtval
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  li t5, 9
  bne t6, t5, 1f
  li t5, MSTATUS_MPP
  csrs mstatus, t5
1:
  mret

  .align 2
s_handler:
  csrr t6, scause
  csrr t3, stval
  csrr t5, sepc
  addi t5, t5, 4
  csrw sepc, t5
  sret

  .globl main
main:
  mv s11, ra
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  la t0, s_handler
  csrw stvec, t0
  csrw medeleg, zero
  li t0, 0x3ff8000000000000
  fmv.d.x f1, t0
  li t0, 0x4008000000000000
  fmv.d.x f2, t0

  # M mode
  RESERVED_CASES(0)

  # S mode, trapping to M
  MRET_S(10f)
10:
  RESERVED_CASES(20)
  ecall
  ENC_CHECK(t6, 9, 40)

  # S mode, trapping to S
  li t0, 1 << CAUSE_ILLEGAL
  csrw medeleg, t0
  MRET_S(11f)
11:
  RESERVED_CASES(50)
  ecall
  ENC_CHECK(t6, 9, 70)
  csrw medeleg, zero

  mv ra, s11
  li a0, 0
  ret

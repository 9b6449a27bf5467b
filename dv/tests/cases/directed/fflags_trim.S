#include "enc_test.h"
#define ROUNDS 4
  .option norvc
  .text

  # Four rounds of a loop whose closing branch waits on a divide and is
  # predicted not taken at first, so the FP op after it shares its group on
  # the wrong path. The op's flags must not reach fflags while the loop
  # runs. Every read of fflags is stored, and their OR is left in a1. The
  # groups are the fflags read alone, the store with the pointer step, the
  # divide with its two users, and the counter step, the branch and the FP
  # op.
  .macro FLAG_LOOP buffer, op:vararg
  csrrwi zero, fflags, 0
  li s2, ROUNDS
  la s5, \buffer
  li a1, 0
1:
  csrr a0, fflags
  sd a0, 0(s5)
  addi s5, s5, 8
  divu a2, s3, s4
  sub a2, a2, a2
  add s2, s2, a2
  addi s2, s2, -1
  bnez s2, 1b
  \op
  la s5, \buffer
  li s2, ROUNDS
2:
  ld a0, 0(s5)
  or a1, a1, a0
  addi s5, s5, 8
  addi s2, s2, -1
  bnez s2, 2b
  .endm

  .globl main
main:
  li s3, 1000003
  li s4, 7
  li t0, 0x7ff8000000000000
  fmv.d.x f1, t0
  li t0, 0x3ff0000000000000
  fmv.d.x f2, t0
  fmv.d.x f3, zero
  li t0, 0x3c30000000000000
  fmv.d.x f4, t0

  # Invalid: fcvt.l.d of a NaN
  FLAG_LOOP reads_invalid, fcvt.l.d a3, f1, rtz
  csrr a4, fflags
  ENC_CHECK(a1, 0, 1)
  ENC_CHECK(a4, 0x10, 2)

  # Divide by zero
  FLAG_LOOP reads_divide, fdiv.d f5, f2, f3
  csrr a4, fflags
  ENC_CHECK(a1, 0, 3)
  ENC_CHECK(a4, 0x08, 4)

  # Inexact: 1 + 2^-60
  FLAG_LOOP reads_inexact, fadd.d f6, f2, f4
  csrr a4, fflags
  ENC_CHECK(a1, 0, 5)
  ENC_CHECK(a4, 0x01, 6)

  ENC_PASS

  .data
  .align 3
reads_invalid:
  .skip 8 * ROUNDS
reads_divide:
  .skip 8 * ROUNDS
reads_inexact:
  .skip 8 * ROUNDS

#include "enc_test.h"

  # Every AMO with rd equal to rs2, in both widths: the old memory value
  # lands in the register that also supplied the operand.
  .text
  .globl main
main:
  la s0, words
  addi s1, s0, 8
  li a1, 5
  amoswap.d a1, a1, (s0)
  ENC_CHECK(a1, 100, 1)
  li a1, 7
  amoadd.d.aq a1, a1, (s0)
  ENC_CHECK(a1, 5, 2)
  li a1, 3
  amoxor.w.rl a1, a1, (s1)
  ENC_CHECK(a1, 200, 3)
  li a1, -1
  amoand.d.aqrl a1, a1, (s0)
  ENC_CHECK(a1, 12, 4)
  li a1, 1
  amoor.w a1, a1, (s1)
  ENC_CHECK(a1, 203, 5)
  li a1, -4
  amomin.d a1, a1, (s0)
  ENC_CHECK(a1, 12, 6)
  li a1, 9
  amomax.w a1, a1, (s1)
  ENC_CHECK(a1, 203, 7)
  li a1, 2
  amominu.d a1, a1, (s0)
  ENC_CHECK(a1, -4, 8)
  li a1, 500
  amomaxu.w a1, a1, (s1)
  ENC_CHECK(a1, 203, 9)
  ld a2, 0(s0)
  ENC_CHECK(a2, 2, 10)
  lw a3, 0(s1)
  ENC_CHECK(a3, 500, 11)
  li a0, 0
  ret

  .data
  .align 6
words:
  .dword 100
  .dword 200

#include "enc_test.h"
  .text
  .globl main
main:
  li a0, 0x8000000000000000
  li a1, -1
  li a2, 0x00000000ffffffff
  li a3, 7
  mul t0, a2, a2
  mulh t1, a0, a1
  mulhsu t2, a1, a2
  mulhu t3, a2, a1
  mulw t4, a2, a3
  div s1, a0, a1
  divu s2, a0, a3
  rem s3, a0, a1
  remu s4, a2, a3
  div s5, a3, zero
  rem s6, a3, zero
  divw s7, a2, a3
  divuw s8, a2, a3
  remw s9, a0, a1
  remuw s10, a2, zero
  mul s11, s1, s2
  div a4, s11, a3
  mulhu a5, a4, a4
  li a0, 0
  ret

#include "enc_test.h"

  # SC with rd equal to rs2, in both widths: the register that supplied the
  # data receives the result code
  .text
  .globl main
main:
  la s0, words
  addi s1, s0, 8

  # Successful doubleword SC
  lr.d a1, (s0)
  addi a1, a1, 11
  sc.d a1, a1, (s0)
  ENC_CHECK(a1, 0, 1)
  ld a2, 0(s0)
  ENC_CHECK(a2, 111, 2)

  # Failing SC, no reservation left
  li a1, 77
  sc.d a1, a1, (s0)
  ENC_CHECK(a1, 1, 3)
  ld a2, 0(s0)
  ENC_CHECK(a2, 111, 4)

  # Word SC, then one right behind the producer of its data
  lr.w a3, (s1)
  addi a3, a3, -1
  sc.w a3, a3, (s1)
  ENC_CHECK(a3, 0, 5)
  lw a4, 0(s1)
  ENC_CHECK(a4, 199, 6)
  lr.w a3, (s1)
  li a3, 42
  sc.w.rl a3, a3, (s1)
  ENC_CHECK(a3, 0, 7)
  lw a4, 0(s1)
  ENC_CHECK(a4, 42, 8)
  li a0, 0
  ret

  .data
  .align 6
words:
  .dword 100
  .dword 200

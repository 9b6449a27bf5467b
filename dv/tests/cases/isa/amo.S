#include "enc_test.h"
  .text
  .globl main
main:
  la s0, word
  addi s6, s0, 8
  li a0, 5
  amoswap.d a1, a0, (s0)
  amoadd.d a2, a0, (s0)
  amoxor.d a3, a0, (s0)
  amoand.d a4, a0, (s0)
  amoor.d a5, a0, (s0)
  amomin.d a6, a0, (s0)
  amomax.d a7, a0, (s0)
  amominu.w t0, a0, (s0)
  amomaxu.w t1, a0, (s0)
  amoadd.w t2, a0, (s6)
  ld t3, 0(s0)
  # LR and SC, the second SC fails without a reservation
  lr.d t4, (s0)
  addi t4, t4, 1
  sc.d s1, t4, (s0)
  sc.d s2, t4, (s0)
  lr.w s3, (s6)
  sc.w s4, a0, (s6)
  ld s5, 0(s0)
  fence
  li a0, 0
  ret
  .data
  .align 6
word:
  .dword 0x100, 0x200

#include "enc_test.h"
  .text
  .globl main
main:
  la s0, data
  li a0, 1
  ecall
  mv a1, t6
  ebreak
  mv a2, t6
  .word 0
  mv a3, t6
  ld a4, 3(s0)
  mv a5, t6
  sw a0, 2(s0)
  mv a6, t6
  csrr a7, mepc
  # A fault behind a branch that resolves taken
  li t0, 1
  bnez t0, 1f
  ld t1, 1(s0)
1:
  # Fault in the last slot of a group after a load
  ld t2, 0(s0)
  addi t3, t2, 1
  ecall
  li a0, 0
  ret
  .data
  .align 6
data:
  .dword 0x1234, 0x5678

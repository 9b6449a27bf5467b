#include "enc_test.h"
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li a1, 40
  # Loop with an inner data-dependent branch
1:
  andi a2, a1, 3
  beqz a2, 2f
  addi a0, a0, 1
2:
  blt a1, zero, 3f
  bge a1, a0, 4f
3:
  addi a0, a0, 100
4:
  bltu a0, a1, 5f
  addi a0, a0, 2
5:
  bgeu a1, a0, 6f
  addi a0, a0, -1
6:
  addi a1, a1, -1
  bnez a1, 1b
  # Calls and returns
  call leaf
  call leaf
  la a3, leaf
  jalr a3
  jal t0, 7f
7:
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
leaf:
  addi a0, a0, 3
  ret

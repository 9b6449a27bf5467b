#include "enc_test.h"
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  # Write an instruction, then run it after FENCE.I
  la s0, patch
  la t0, template
  lw t1, 0(t0)
  sw t1, 0(s0)
  fence.i
  li a0, 0
  call patch
  mv s1, a0
  fence rw, rw
  fence
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret
template:
  addi a0, a0, 42
  .data
  .align 6
patch:
  .word 0x00000013
  .word 0x00008067

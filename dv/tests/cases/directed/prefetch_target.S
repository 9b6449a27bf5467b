#include "enc_test.h"
#define CALLS_TRAIN 4
#define CALLS_COLD  6

  # A routine whose jump leaves for the line 0x1000 on, called until the
  # BTB holds the jump, then called right after FENCE.I. Run with the L2
  # answering the routine's first line after 320 cycles: the predicted
  # target must be read as a prefetch while that line is still on the bus.
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a2, 0
  li a3, 3
  la s1, prefetch_routine

  li s2, CALLS_TRAIN
1:
  jalr ra, s1
  addi s2, s2, -1
  bnez s2, 1b

  li s2, CALLS_COLD
2:
  fence.i
  jalr ra, s1
  addi s2, s2, -1
  bnez s2, 2b

  ENC_CHECK(a2, (CALLS_TRAIN + CALLS_COLD) * 340 * 3, 1)
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Placed at 0x8070_0000 by the link
  .section .prefetch_far, "ax"
prefetch_routine:
  .rept 40
  add a2, a2, a3
  .endr
  jal x0, prefetch_target

  .org 0x1000
prefetch_target:
  .rept 300
  add a2, a2, a3
  .endr
  ret

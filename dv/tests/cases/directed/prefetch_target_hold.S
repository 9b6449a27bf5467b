#include "enc_test.h"
#define CALLS_TRAIN 4
#define CALLS_HOLD  6
#define IO_TRAIN    0x40000000
#define IO_MARK     0x40000040
#define SET_STRIDE  0x2000
#define SET_LINES   8

  # A cached routine holds fetch behind six dependent divides and an I/O
  # store, then runs 140 adds and jumps to the line 0x1000 on, which eight
  # other lines of its set have pushed out of the I-cache. The predicted
  # target must be read during the hold, after the last of those lines and
  # ahead of the I/O store to IO_MARK that ends the hold. The first store to
  # IO_MARK, after the training calls, only marks their end.
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a2, 0
  li a3, 3
  la s1, prefetch_routine

  li a5, IO_TRAIN
  li s2, CALLS_TRAIN
1:
  jalr ra, s1
  addi s2, s2, -1
  bnez s2, 1b
  li a5, IO_MARK
  sd a2, 0(a5)

  li s2, CALLS_HOLD
2:
  # Eight lines of the target's set, each a return
  la s3, prefetch_target
  li s4, SET_LINES
3:
  li t0, SET_STRIDE
  add s3, s3, t0
  jalr ra, s3
  addi s4, s4, -1
  bnez s4, 3b
  jalr ra, s1
  addi s2, s2, -1
  bnez s2, 2b

  ENC_CHECK(a2, (CALLS_TRAIN + CALLS_HOLD) * 440 * 3, 1)
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Placed at 0x8070_0000 by the link
  .section .prefetch_far, "ax"
prefetch_routine:
  li a4, -1
  li t0, 3
  .rept 6
  divu a4, a4, t0
  .endr
  sd a4, 0(a5)
  .rept 140
  add a2, a2, a3
  .endr
  jal x0, prefetch_target

  .org 0x1000
prefetch_target:
  .rept 300
  add a2, a2, a3
  .endr
  ret

  .set stride, 1
  .rept SET_LINES
  .org 0x1000 + stride * SET_STRIDE
  ret
  .set stride, stride + 1
  .endr

#include "enc_test.h"
#define BLOCKS 8

  # Eight linked pointers written at s1 and chased from a0 at once
  .macro store_block
  addi t0, s1, 8
  sd t0, 0(s1)
  addi t0, s1, 16
  sd t0, 8(s1)
  addi t0, s1, 24
  sd t0, 16(s1)
  addi t0, s1, 32
  sd t0, 24(s1)
  addi t0, s1, 40
  sd t0, 32(s1)
  addi t0, s1, 48
  sd t0, 40(s1)
  addi t0, s1, 56
  sd t0, 48(s1)
  addi t0, s1, 64
  sd t0, 56(s1)
  .endm

  .macro chase_block
  .rept 8
  ld a0, 0(a0)
  .endr
  .endm

  .text
  .globl main
main:
  la s1, nodes
  mv a0, s1
  fence

  # The stores of a block cannot complete before the older chase does, so
  # the next chase finds them in the store queue. The last block is measured.
  .rept BLOCKS - 1
  store_block
  chase_block
  addi s1, s1, 64
  .endr
  store_block
ENC_MARK(ltu_sq_begin)
  chase_block
ENC_MARK(ltu_sq_end)
  addi s1, s1, 64
  sub a0, a0, s1
  ret
  .data
  .align 6
nodes:
  .zero 64 * (BLOCKS + 1)

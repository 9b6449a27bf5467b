#include "enc_test.h"
#define ENTRIES 256
  .text
  .globl main
main:
  # Random directions from a linear congruential generator
  la s0, random_bits
  li t0, ENTRIES
  li t1, 12345
  li t2, 6364136223846793005
1:
  mul t1, t1, t2
  addi t1, t1, 1
  srli t3, t1, 63
  sb t3, 0(s0)
  addi s0, s0, 1
  addi t0, t0, -1
  bnez t0, 1b
  fence

  # Same loop over random and over constant directions
  la a1, random_bits
  li a3, ENTRIES
  li a2, 0
ENC_MARK(restart_random_begin)
2:
  lbu t0, 0(a1)
  beqz t0, 3f
  addi a2, a2, 1
3:
  addi a1, a1, 1
  addi a3, a3, -1
  bnez a3, 2b
ENC_MARK(restart_random_end)
  la a1, constant_bits
  li a3, ENTRIES
ENC_MARK(restart_fixed_begin)
4:
  lbu t0, 0(a1)
  beqz t0, 5f
  addi a2, a2, 1
5:
  addi a1, a1, 1
  addi a3, a3, -1
  bnez a3, 4b
ENC_MARK(restart_fixed_end)
  li a0, 0
  ret
  .data
  .align 6
random_bits:
  .zero ENTRIES
constant_bits:
  .zero ENTRIES

#include "enc_test.h"
#define ROUNDS 32

  # LR/SC increments of one doubleword while the race agent adds its own.
  # How often an SC fails depends on the agent, so the loop is a free region
  # and only its end is compared; the agent checks the final sum.
  .text
  .globl main
main:
  la s0, enc_race_word
  li s1, ROUNDS / 2
  .globl enc_free_sc_race_begin
enc_free_sc_race_begin:
1:
  lr.d t0, (s0)
  addi t0, t0, 1
  sc.d t1, t0, (s0)
  bnez t1, 1b
2:
  lr.w.aq t0, (s0)
  addi t0, t0, 1
  sc.w.rl t1, t0, (s0)
  bnez t1, 2b
  addi s1, s1, -1
  bnez s1, 1b
  .globl enc_free_sc_race_end
enc_free_sc_race_end:
  li t0, 0
  li t1, 0
  li a0, 0
  ret

  .data
  .align 6
  .globl enc_race_word
enc_race_word:
  .dword 0x100
  .globl enc_race_count
enc_race_count:
  .dword ROUNDS

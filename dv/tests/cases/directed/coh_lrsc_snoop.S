#include "enc_test.h"
#define ROUNDS 64
#define RETRY_BOUND 4

  # A constrained LR/SC loop while the L2 snoops the reserved line every few
  # cycles. The LR holds those snoops for a bounded time, so every round
  # must succeed within RETRY_BOUND failed SCs. A round that needs more
  # leaves the free region at a label the reference never reaches.
  .text
  .globl main
main:
  la s0, enc_race_word
  li s1, ROUNDS
  li s4, RETRY_BOUND
  .globl enc_free_lrsc_begin
enc_free_lrsc_begin:
1:
  li s3, 0
2:
  lr.d t0, (s0)
  addi t0, t0, 1
  sc.d t1, t0, (s0)
  beqz t1, 3f
  addi s3, s3, 1
  blt s3, s4, 2b
  j lrsc_starved
3:
  addi s1, s1, -1
  bnez s1, 1b
  .globl enc_free_lrsc_end
enc_free_lrsc_end:
  li t0, 0
  li t1, 0
  li s3, 0
  ld a1, 0(s0)
  ENC_CHECK(a1, 0x100 + ROUNDS, 2)
  li a0, 0
  ret

lrsc_starved:
  li a0, 1
  j enc_exit

  .data
  .align 6
  .globl enc_race_word
enc_race_word:
  .dword 0x100
  .globl enc_race_count
enc_race_count:
  .dword ROUNDS

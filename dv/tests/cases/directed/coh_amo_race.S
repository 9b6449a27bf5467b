#include "enc_test.h"
#define ROUNDS 32

  # Every AMO width and ordering on one doubleword. With the race agent on,
  # the L2 takes the line and adds one after its snoop, often while an AMO
  # holds the line, and checks the sum of both sides at the end.
  .text
  .globl main
main:
  la s0, enc_race_word
  li s1, ROUNDS / 4
  li t1, 1
1:
  amoadd.d x0, t1, (s0)
  amoadd.w.aq x0, t1, (s0)
  amoadd.d.rl x0, t1, (s0)
  amoadd.w.aqrl x0, t1, (s0)
  addi s1, s1, -1
  bnez s1, 1b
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

#include "enc_test.h"
#define PASSES 3
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  li s1, 0

  # Routine A trains its loop branch taken, which sets the surprise-table
  # bit of that halfword. C and B put a branch on the same halfword 32 KiB
  # and 16 KiB further on: the BTB has never seen them, so decode follows
  # the table. C's branch is taken once, as guessed; B's is not taken, so
  # its guess is wrong and the branch is installed not taken.
1:
  call routine_a
  call routine_a
  call routine_c
  call routine_b
  addi s0, s0, -1
  bnez s0, 1b

  ENC_CHECK(s1, PASSES * (2 * 3 + 2 + 1), 1)
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .balign 0x4000
routine_a:
  li t0, 3
2:
  addi s1, s1, 1
  addi t0, t0, -1
  bnez t0, 2b
  ret

  .balign 0x4000
routine_b:
  li t0, 1
3:
  addi s1, s1, 1
  addi t0, t0, -1
  bnez t0, 3b
  ret

  .balign 0x4000
routine_c:
  li t0, 2
4:
  addi s1, s1, 1
  addi t0, t0, -1
  bnez t0, 4b
  ret

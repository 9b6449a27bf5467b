#include "enc_test.h"
#define ROUNDS 64
  .option norvc
  .text
  .globl main
main:
  la s0, data
  la s7, bits
  li s3, 0x9e3779b97f4a7c15
  li s4, 0
  li s8, 0
  li s9, 0
  li s10, ROUNDS
  li s11, 0

loop:
  # Next random word (xorshift)
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi a1, s3, 1
  andi a2, s3, 2
  andi a3, s3, 4
  andi a5, s3, 8
  andi a6, s3, 16
  andi a7, s3, 32
  lbu a4, 0(s7)
  addi s7, s7, 1

  # Expected count, without branches
  snez t1, a1
  add s8, s8, t1
  snez t1, a2
  slli t1, t1, 1
  add s8, s8, t1
  snez t1, a3
  slli t1, t1, 2
  add s8, s8, t1
  snez t1, a4
  slli t1, t1, 3
  add s8, s8, t1

  # Branch in slot 0
  j 10f
10:
  beqz a1, 11f
  addi s4, s4, 1
11:
  # Branch in slot 1
  j 12f
12:
  addi s9, s9, 1
  beqz a2, 13f
  addi s4, s4, 2
13:
  # Branch in slot 2
  j 14f
14:
  addi s9, s9, 1
  addi s9, s9, 1
  beqz a3, 15f
  addi s4, s4, 4
15:
  # Branch in slot 2 on loaded data, resolving late
  j 16f
16:
  addi s9, s9, 1
  addi s9, s9, 1
  beqz a4, 17f
  addi s4, s4, 8
17:
  # Store before the branch: STA and STD fill slots 0 and 1
  j 18f
18:
  sd s4, 8(s0)
  beqz a5, 19f
  addi s9, s9, 3
19:

  # Last-slot branch against its prediction while the load in slot 0 faults
  # (misaligned, Bare mode)
  j 20f
20:
  ld t2, 4(s0)
  addi s9, s9, 1
  bnez a6, 21f
  addi s9, s9, 5
21:
  ENC_CHECK(t6, 4, 1)
  li t6, 0
  addi s11, s11, 1

  # The same with the faulting load in the group before
  ld t2, 4(s0)
  j 22f
22:
  addi s9, s9, 1
  addi s9, s9, 1
  bnez a7, 23f
  addi s9, s9, 7
23:
  ENC_CHECK(t6, 4, 2)
  li t6, 0
  addi s11, s11, 1

  # The same with the load address from a divide, so the branch resolves
  # first and the fault comes after the redirect
  li t0, 1
  div t3, s0, t0
  j 24f
24:
  ld t2, 4(t3)
  addi s9, s9, 1
  bnez a6, 25f
  addi s9, s9, 9
25:
  ENC_CHECK(t6, 4, 3)
  li t6, 0
  addi s11, s11, 1

  addi s10, s10, -1
  bnez s10, loop

  # Branch outcomes against the count without branches, and trap count
  beq s4, s8, 30f
  li a0, 4
  j enc_exit
30:
  ENC_CHECK(s11, 3 * ROUNDS, 5)
  li a0, 0
  ret

  .data
  .align 6
data:
  .dword 0x0123456789abcdef, 0
  .align 6
bits:
  .byte 1, 0, 0, 1, 1, 1, 0, 1, 0, 0, 1, 0, 1, 1, 0, 0
  .byte 0, 1, 1, 1, 0, 1, 0, 0, 1, 0, 0, 0, 1, 1, 1, 0
  .byte 1, 1, 0, 1, 0, 0, 0, 1, 1, 0, 1, 1, 0, 1, 0, 1
  .byte 0, 0, 1, 0, 1, 1, 1, 0, 0, 1, 0, 1, 1, 0, 0, 1

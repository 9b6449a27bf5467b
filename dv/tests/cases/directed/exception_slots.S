#include "enc_test.h"
  .option norvc
  .text
  .globl main
main:
  la s0, data
  li s1, 2
  li s2, 0

  # Each case sits after a taken jump, behind 0, 1 or 2 ALU ops. Serializers
  # and decode exceptions are grouped alone by the IDU; a misaligned load or
  # store shares its group and is replayed alone after the scalar flush.
  # The second pass runs with the jumps in the BTB.
pass:
  # Illegal instruction
  j 10f
10:
  .word 0
  ENC_CHECK(t6, 2, 1)
  li t6, 0
  j 11f
11:
  addi s2, s2, 1
  .word 0xffffffff
  ENC_CHECK(t6, 2, 2)
  li t6, 0
  j 12f
12:
  addi s2, s2, 1
  addi s2, s2, 1
  .word 0
  ENC_CHECK(t6, 2, 3)
  li t6, 0

  # Misaligned load
  j 13f
13:
  ld t0, 4(s0)
  addi s2, s2, 1
  addi s2, s2, 1
  ENC_CHECK(t6, 4, 4)
  li t6, 0
  j 14f
14:
  addi s2, s2, 1
  lw t0, 2(s0)
  addi s2, s2, 1
  ENC_CHECK(t6, 4, 5)
  li t6, 0
  j 15f
15:
  addi s2, s2, 1
  addi s2, s2, 1
  lh t0, 1(s0)
  ENC_CHECK(t6, 4, 6)
  li t6, 0

  # ECALL
  j 16f
16:
  ecall
  ENC_CHECK(t6, 11, 7)
  li t6, 0
  j 17f
17:
  addi s2, s2, 1
  ecall
  ENC_CHECK(t6, 11, 8)
  li t6, 0
  j 18f
18:
  addi s2, s2, 1
  addi s2, s2, 1
  ecall
  ENC_CHECK(t6, 11, 9)
  li t6, 0

  # EBREAK
  j 19f
19:
  ebreak
  ENC_CHECK(t6, 3, 10)
  li t6, 0
  j 20f
20:
  addi s2, s2, 1
  ebreak
  ENC_CHECK(t6, 3, 11)
  li t6, 0
  j 21f
21:
  addi s2, s2, 1
  addi s2, s2, 1
  ebreak
  ENC_CHECK(t6, 3, 12)
  li t6, 0

  # Misaligned store: STA and STD take slots 0 and 1, or 1 and 2
  j 22f
22:
  sd s2, 4(s0)
  addi s2, s2, 1
  ENC_CHECK(t6, 6, 13)
  li t6, 0
  j 23f
23:
  addi s2, s2, 1
  sw s2, 2(s0)
  ENC_CHECK(t6, 6, 14)
  li t6, 0

  # Two faulting loads in one group
  j 24f
24:
  ld t0, 4(s0)
  ld t1, 12(s0)
  addi s2, s2, 1
  ENC_CHECK(t6, 4, 15)
  li t6, 0

  addi s1, s1, -1
  bnez s1, pass

  ENC_CHECK(s2, 36, 16)
  li a0, 0
  ret

  .data
  .align 6
data:
  .dword 0x0123456789abcdef, 0xfedcba9876543210

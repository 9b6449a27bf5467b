#include "enc_test.h"
#define CASES 24
  .option norvc
  .text
  .globl main
main:
  la s0, data
  li s1, 0
  li s2, 0
  li s3, 2

  # Misaligned load and a JAL the BTB has never seen, in one fetch block.
  # Each copy jumps to its own target, so every JAL is new on the first pass.
pass:
  .rept CASES
  .balign 16
  ld t0, 4(s0)
  j 10f
  .skip 8
  .balign 16
10:
  addi s1, s1, 1
  add s2, s2, t6
  li t6, 0
  .endr

  # Load in the middle slot, the JAL last
  .rept CASES
  .balign 16
  addi s1, s1, 1
  ld t0, 4(s0)
  j 11f
  .skip 4
  .balign 16
11:
  add s2, s2, t6
  li t6, 0
  .endr

  # Second pass with the JALs known
  addi s3, s3, -1
  beqz s3, done
  j pass
done:

  # Every misaligned load trapped exactly once
  ENC_CHECK(s1, 4 * CASES, 1)
  ENC_CHECK(s2, 16 * CASES, 2)
  li a0, 0
  ret

  .data
  .align 6
data:
  .dword 0x1122334455667788, 0x99aabbccddeeff00

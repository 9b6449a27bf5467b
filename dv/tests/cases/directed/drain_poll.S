#include "enc_test.h"
#define ROUNDS 3000
  .option norvc
  .text
  .globl main
main:
  la s0, flags
  li s2, 0
  # Warm the flag lines and the loop branch
  li s1, 64
  jal ra, poll

  # One store to the first flag
  li t0, 1
  sd t0, 0(s0)

  # Loads to the eight flags, all in the flag's bank, and no further store
  li s1, ROUNDS
  jal ra, poll

  # The store is visible after FENCE
  fence
  ld s2, 0(s0)
  ENC_CHECK(s2, 1, 1)
  ENC_CHECK(a0, 1, 2)
  ENC_CHECK(a7, 0, 3)
  li a0, 0
  j enc_exit

  # Eight loads a round, one per flag line
  .balign 64
poll:
  ld a0, 0(s0)
  ld a1, 64(s0)
  ld a2, 128(s0)
  ld a3, 192(s0)
  ld a4, 256(s0)
  ld a5, 320(s0)
  ld a6, 384(s0)
  ld a7, 448(s0)
  addi s1, s1, -1
  bnez s1, poll
  ret

  # Each flag at the start of its own line
  .data
  .align 6
flags:
  .rept 8
  .dword 0
  .balign 64
  .endr

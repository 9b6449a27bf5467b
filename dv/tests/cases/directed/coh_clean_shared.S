#include "enc_test.h"
#define ROUNDS 64
#define LINES 12
#define WAY_STRIDE 4096

  # Stores to one line while the L2 sends it CleanShared every few cycles,
  # then the line is evicted by eleven others of its set and read back.
  # CleanShared must leave the core unique, or its later WriteBack is
  # dropped and the reload returns old data.
  .text
  .globl main
main:
  la s0, enc_race_word
  li s1, 0
1:
  addi s1, s1, 1
  sd s1, 0(s0)
  sd s1, 24(s0)
  ld t0, 24(s0)
  li t1, 40
2:
  addi t1, t1, -1
  bnez t1, 2b
  li t2, ROUNDS
  blt s1, t2, 1b

  # Evict it and read it back
  la t0, conflicts
  li t1, LINES - 1
3:
  sd t1, 0(t0)
  li t3, WAY_STRIDE
  add t0, t0, t3
  addi t1, t1, -1
  bnez t1, 3b
  ld a1, 0(s0)
  ld a2, 24(s0)
  ENC_CHECK(a1, ROUNDS, 2)
  li a0, 0
  ret

  .bss
  .align 12
  .globl enc_race_word
enc_race_word:
  .zero WAY_STRIDE
conflicts:
  .zero WAY_STRIDE * LINES

  .data
  .globl enc_race_count
enc_race_count:
  .dword ROUNDS

#include "enc_test.h"
#define LINKS 64
  .text
  .globl main
main:
  # Ring of eight pointers, warmed into the cache by one lap
  la s0, ring
  li t0, 8
  mv t1, s0
1:
  addi t2, t1, 8
  sd t2, 0(t1)
  mv t1, t2
  addi t0, t0, -1
  bnez t0, 1b
  sd s0, -8(t1)
  mv a0, s0
  .rept 8
  ld a0, 0(a0)
  .endr
  fence

ENC_MARK(ltu_cache_begin)
  .rept LINKS
  ld a0, 0(a0)
  .endr
ENC_MARK(ltu_cache_end)
  sub a0, a0, s0
  ret
  .data
  .align 6
ring:
  .zero 64

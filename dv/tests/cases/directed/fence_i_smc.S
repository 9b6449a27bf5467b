#include "enc_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  # Warm routine: run once so its line is in the I-cache
  call warm
  ENC_CHECK(a0, 1, 1)

  # Patch the warm routine and a routine in a line never fetched
  la s0, warm
  la t0, tmpl_warm
  lw t1, 0(t0)
  sw t1, 0(s0)
  la s1, cold
  la t0, tmpl_cold
  lw t1, 0(t0)
  sw t1, 0(s1)
  lw t1, 4(t0)
  sw t1, 4(s1)
  fence.i
  call warm
  ENC_CHECK(a0, 2, 2)
  call cold
  ENC_CHECK(a0, 12, 3)

  # Patch the routine run just before, now warm too
  la t0, tmpl_cold2
  lw t1, 0(t0)
  sw t1, 0(s1)
  fence.i
  call cold
  ENC_CHECK(a0, 22, 4)

  # Store and FENCE.I at the end of a cold line, patched code in the next
  # cold line: its fill is in flight when FENCE.I runs
  la s2, inflight1_code
  la t0, tmpl_inflight1
  lw t1, 0(t0)
  li a0, -1
  j inflight1
inflight1_back:
  ENC_CHECK(a0, 5, 5)

  # FENCE.I followed by a jump to a cold patched line that fetch reaches
  # before FENCE.I executes
  la s2, inflight2_code
  la t0, tmpl_inflight2
  lw t1, 0(t0)
  li a0, -1
  j inflight2
inflight2_back:
  ENC_CHECK(a0, 6, 6)

  # Same again with the jump target patched by two stores
  la s2, inflight3_code
  la t0, tmpl_cold
  lw t1, 0(t0)
  lw t2, 4(t0)
  li a0, -1
  j inflight3
inflight3_back:
  ENC_CHECK(a0, 12, 7)

  mv ra, s11
  li a0, 0
  ret

  # New code
tmpl_warm:
  li a0, 2
tmpl_cold:
  li a0, 11
  addi a0, a0, 1
tmpl_cold2:
  li a0, 21
tmpl_inflight1:
  li a0, 5
tmpl_inflight2:
  li a0, 6

  # Warm routine
  .balign 64
warm:
  li a0, 1
  ret

  # Cold store and FENCE.I at the end of the line
  .balign 64
  .skip 128
  .skip 48
inflight1:
  sw t1, 0(s2)
  fence.i
  nop
  nop
inflight1_code:
  li a0, 0
  j inflight1_back

  .balign 64
  .skip 128
inflight2:
  sw t1, 0(s2)
  fence.i
  j inflight2_code

  .balign 64
  .skip 128
inflight3:
  sw t1, 0(s2)
  sw t2, 4(s2)
  fence.i
  j inflight3_code

  # Lines never fetched before their patch
  .balign 64
  .skip 192
inflight2_code:
  li a0, 0
  j inflight2_back

  .balign 64
  .skip 192
inflight3_code:
  li a0, 0
  nop
  j inflight3_back

  .balign 64
  .skip 192
cold:
  li a0, 7
  nop
  ret
  .balign 64
  .skip 128

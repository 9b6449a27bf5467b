#include "enc_test.h"
  .text
  .globl main
main:
  la s0, window
  li a0, 0x1122334455667788
  sd a0, 0(s0)
  sw a0, 8(s0)
  sh a0, 12(s0)
  sb a0, 14(s0)
  # Forwarding from several older stores
  sb a0, 17(s0)
  sh a0, 18(s0)
  sw a0, 20(s0)
  ld a1, 16(s0)
  lw a2, 4(s0)
  lwu a3, 4(s0)
  lh a4, 6(s0)
  lhu a5, 6(s0)
  lb a6, 7(s0)
  lbu a7, 7(s0)
  ld t0, 8(s0)
  # Load waiting on store data from a long op
  li t1, 1234567
  li t2, 89
  div t3, t1, t2
  sd t3, 24(s0)
  ld t4, 24(s0)
  add t4, t4, t4
  # Stores to one line, then another set
  sd t4, 64(s0)
  li s5, 4096
  add s5, s5, s0
  sd t4, 64(s5)
  ld s1, 64(s0)
  ld s2, 64(s5)
  fld f1, 0(s0)
  fsd f1, 32(s0)
  flw f2, 8(s0)
  fsw f2, 40(s0)
  ld s3, 32(s0)
  lw s4, 40(s0)
  li a0, 0
  ret
  .data
  .align 12
window:
  .zero 8192

#include "enc_test.h"
  .text
  .globl main
main:
  li a0, 0x5a5a
  csrw mscratch, a0
  csrr a1, mscratch
  csrrs a2, mscratch, a0
  csrrc a3, mscratch, a0
  csrrwi a4, mscratch, 17
  csrrsi a5, mscratch, 8
  csrrci a6, mscratch, 1
  csrr a7, mhartid
  csrr t0, mstatus
  csrwi frm, 3
  csrr t1, frm
  csrr t2, fcsr
  csrw fflags, 0x1f
  csrr t3, fflags
  csrr t4, mtvec
  csrw mepc, a0
  csrr s1, mepc
  li s2, 0x8
  csrw medeleg, s2
  csrr s3, medeleg
  csrw medeleg, zero
  csrr s4, mcycle
  csrr s5, instret
  li a0, 0
  ret

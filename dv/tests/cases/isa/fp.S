#include "enc_test.h"
  .text
  .globl main
main:
  li a0, 3
  li a1, -7
  fcvt.d.l f0, a0
  fcvt.d.l f1, a1
  fadd.d f2, f0, f1
  fsub.d f3, f0, f1
  fmul.d f4, f0, f1
  fdiv.d f5, f0, f1
  fsqrt.d f6, f0
  fmadd.d f7, f0, f1, f2
  fmsub.d f8, f0, f1, f2
  fnmadd.d f9, f0, f1, f2
  fnmsub.d f10, f0, f1, f2
  fmin.d f11, f0, f1
  fmax.d f12, f0, f1
  fsgnj.d f13, f0, f1
  fsgnjn.d f14, f0, f1
  fsgnjx.d f15, f1, f1
  feq.d a2, f0, f1
  flt.d a3, f1, f0
  fle.d a4, f0, f0
  fclass.d a5, f5
  fcvt.s.d f16, f5
  fcvt.d.s f17, f16
  fcvt.w.d a6, f5
  fcvt.lu.d a7, f4
  fmv.x.d t0, f6
  fmv.d.x f18, a1
  fcvt.s.w f19, a1
  fadd.s f20, f19, f19
  fmul.s f21, f20, f19
  fdiv.s f22, f21, f20
  fsqrt.s f23, f22
  fmv.x.w t1, f23
  fcvt.wu.s t2, f22
  csrr t3, fflags
  li a0, 0
  ret

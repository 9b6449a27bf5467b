#include "directed/h_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  H_SETUP
  li t0, 1 << CAUSE_ECALL_VS
  csrw medeleg, t0

  # VS tables one to one, supervisor pages
  li a0, SATP_MODE_SV39
  li a1, 1
  call enc_build_tables
  mv s0, a0

  # Different values in the VS and HS registers
  li t0, 0x222
  csrw mideleg, t0
  li t0, HIP_VS_ALL
  csrw hideleg, t0
  li t0, MSTATUS_SUM | MSTATUS_SPIE
  csrw vsstatus, t0
  li t0, MSTATUS_MXR
  csrs sstatus, t0
  li t0, 0x222
  csrw vsie, t0
  li t0, 0x20
  csrw sie, t0
  li t0, 0x1111
  csrw vsscratch, t0
  li t0, 0x2222
  csrw sscratch, t0
  li t0, 0x80001000
  csrw vsepc, t0
  li t0, 0x80002000
  csrw sepc, t0
  li t0, 5
  csrw vscause, t0
  li t0, 7
  csrw scause, t0
  li t0, 0x1234
  csrw vstval, t0
  li t0, 0x5678
  csrw stval, t0
  csrw vsatp, s0
  csrw satp, zero
  hfence.vvma

  # The supervisor addresses reach the VS registers in VS
  M_ENTER(1, 1, 10f)
10:
  csrr a1, sstatus
  csrr a2, sie
  csrr a3, stvec
  csrr a4, sscratch
  csrr a5, sepc
  csrr a6, scause
  csrr a7, stval
  csrr s2, sip
  csrr s3, satp
  CHECK_BITS(a1, MSTATUS_SUM | MSTATUS_MXR | MSTATUS_SPIE, MSTATUS_SUM | MSTATUS_SPIE, 1)
  ENC_CHECK(a2, 0x222, 2)
  CHECK_LABEL(a3, h_vs_trap, 3)
  ENC_CHECK(a4, 0x1111, 4)
  ENC_CHECK(a5, 0x80001000, 5)
  ENC_CHECK(a6, 5, 6)
  ENC_CHECK(a7, 0x1234, 7)
  bne s3, s0, fail_8

  # Writes through the supervisor addresses
  li t0, 0x3333
  csrw sscratch, t0
  li t0, 0x80003000
  csrw sepc, t0
  li t0, 9
  csrw scause, t0
  li t0, 0x9abc
  csrw stval, t0
  li t0, 0x2
  csrw sie, t0
  li t0, MSTATUS_SUM
  csrc sstatus, t0
  li t0, MSTATUS_MXR
  csrs sstatus, t0
  li t0, ENC_RUN_ASID << SATP_ASID_SHIFT
  xor s4, s0, t0
  li t0, 2 << SATP_ASID_SHIFT
  or s4, s4, t0
  csrw satp, s4
  csrr s5, satp
  csrrw a1, sscratch, zero
  csrrs a2, scause, zero
  csrrc a3, sie, zero
  csrrsi a4, sie, 0x2

  # A pending VSSI through sip, with its enable off
  csrsi sip, 0x2
  csrr a5, sip
  csrci sie, 0x2
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 9)

  # Back in HS: the VS registers hold the guest's writes
  csrr a1, vsscratch
  csrr a2, vsepc
  csrr a3, vscause
  csrr a4, vstval
  csrr a5, vsie
  csrr a6, vsstatus
  csrr a7, vsatp
  csrr s2, hvip
  csrr s3, hip
  csrr s6, hie
  ENC_CHECK(a1, 0, 10)
  ENC_CHECK(a2, 0x80003000, 11)
  ENC_CHECK(a3, 9, 12)
  ENC_CHECK(a4, 0x9abc, 13)
  ENC_CHECK(a5, 0, 14)
  CHECK_BITS(a6, MSTATUS_SUM | MSTATUS_MXR, MSTATUS_MXR, 15)
  bne a7, s4, fail_16
  ENC_CHECK(s2, HIP_VSSIP, 17)
  ENC_CHECK(s6, 0, 18)

  # and the HS registers their own values
  csrr a1, sscratch
  csrr a2, sstatus
  csrr a3, sie
  csrr a4, stvec
  csrr a5, satp
  ENC_CHECK(a1, 0x2222, 19)
  CHECK_BITS(a2, MSTATUS_SUM | MSTATUS_MXR, MSTATUS_MXR, 20)
  ENC_CHECK(a3, 0x20, 21)
  CHECK_LABEL(a4, h_hs_trap, 22)
  ENC_CHECK(a5, 0, 23)

  # Hypervisor registers from HS
  csrr a1, hstatus
  csrr a2, hedeleg
  csrr a3, hideleg
  csrr a4, hcounteren
  csrr a5, hgeie
  csrr a6, hgeip
  csrr a7, htimedelta
  csrr s2, henvcfg
  ENC_CHECK(a3, HIP_VS_ALL, 24)
  ENC_CHECK(a5, 0, 25)
  ENC_CHECK(a6, 0, 26)
  li t0, -1
  csrw hgeie, t0
  csrr a5, hgeie
  ENC_CHECK(a5, 0, 27)
  li t0, 0x3f000
  csrs hstatus, t0
  csrr a1, hstatus
  CHECK_BITS(a1, 0x3f000, 0, 28)
  li t0, 0x3f000
  csrc hstatus, t0
  li t0, 0x123456789
  csrw htimedelta, t0
  csrr a7, htimedelta
  csrw htimedelta, zero
  li t0, HIP_VSSIP
  csrc hvip, t0
  csrr s2, hvip
  csrr s3, vsip
  ENC_CHECK(s2, 0, 29)

  # Up to M
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 30)
  csrw vsatp, zero
  csrw hideleg, zero
  csrw mideleg, zero
  mv ra, s11
  li a0, 0
  ret

fail_8:
  li a0, 8
  j enc_exit
fail_16:
  li a0, 16
  j enc_exit

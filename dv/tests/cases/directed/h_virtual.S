#include "directed/h_test.h"
  .option norvc

// Run one instruction and stop with a failure code unless it trapped with
// the cause given, zero for none
#define EXPECT(cause, code, ...) \
  li t6, 0;                      \
  __VA_ARGS__;                   \
  ENC_CHECK(t6, cause, code)

  .text
  .globl main
main:
  mv s11, ra
  H_SETUP
  li t0, (1 << CAUSE_ILLEGAL) | (1 << CAUSE_ECALL_U) | (1 << CAUSE_ECALL_VS) | (1 << CAUSE_VIRTUAL)
  csrw medeleg, t0
  csrw hcounteren, zero
  la s0, h_data
  fld fa0, 0(s0)
  fld fa1, 8(s0)

  # VS with every trap bit clear
  M_ENTER(1, 1, 10f)
10:
  EXPECT(CAUSE_VIRTUAL, 1, csrr a1, hstatus)
  EXPECT(CAUSE_VIRTUAL, 2, csrr a1, hedeleg)
  EXPECT(CAUSE_VIRTUAL, 3, csrw hvip, zero)
  EXPECT(CAUSE_VIRTUAL, 4, csrr a1, hgatp)
  EXPECT(CAUSE_VIRTUAL, 5, csrr a1, vsstatus)
  EXPECT(CAUSE_VIRTUAL, 6, csrr a1, vsatp)
  EXPECT(CAUSE_VIRTUAL, 7, csrr a1, htimedelta)
  EXPECT(CAUSE_VIRTUAL, 8, csrr a1, hgeip)
  EXPECT(CAUSE_ILLEGAL, 9, csrr a1, mstatus)
  EXPECT(CAUSE_ILLEGAL, 10, csrr a1, mscratch)
  EXPECT(CAUSE_ILLEGAL, 11, csrr a1, CSR_MTVAL2)
  EXPECT(CAUSE_VIRTUAL, 12, hlv.d a1, (s0))
  EXPECT(CAUSE_VIRTUAL, 13, hlvx.hu a1, (s0))
  EXPECT(CAUSE_VIRTUAL, 14, hsv.d a1, (s0))
  EXPECT(CAUSE_VIRTUAL, 15, hfence.vvma)
  EXPECT(CAUSE_VIRTUAL, 16, hfence.gvma)
  EXPECT(CAUSE_VIRTUAL, 17, rdcycle a1)
  EXPECT(CAUSE_VIRTUAL, 18, rdtime a1)
  EXPECT(CAUSE_VIRTUAL, 19, rdinstret a1)
  EXPECT(0, 20, sfence.vma)
  EXPECT(0, 21, csrr a1, satp)
  EXPECT(0, 22, csrr a1, sscratch)
  EXPECT(CAUSE_ILLEGAL, 23, fadd.d fa2, fa0, fa1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 24)

  # VS with VTSR, VTW and VTVM, the counters open, and FP on at both levels
  li t0, 7
  csrw hcounteren, t0
  li t0, HSTATUS_VTSR | HSTATUS_VTW | HSTATUS_VTVM
  csrs hstatus, t0
  li t0, MSTATUS_FS_INITIAL
  csrs vsstatus, t0
  HS_ENTER(1, 1, 11f)
11:
  EXPECT(CAUSE_VIRTUAL, 25, sret)
  EXPECT(CAUSE_VIRTUAL, 26, wfi)
  EXPECT(CAUSE_VIRTUAL, 27, sfence.vma)
  EXPECT(CAUSE_VIRTUAL, 28, csrr a1, satp)
  EXPECT(CAUSE_VIRTUAL, 29, csrw satp, zero)
  EXPECT(0, 30, rdcycle a1)
  EXPECT(0, 31, fadd.d fa2, fa0, fa1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 32)

  # The FP write dirtied both levels
  csrr a1, vsstatus
  csrr a2, sstatus
  CHECK_BITS(a1, MSTATUS_FS, MSTATUS_FS, 33)
  CHECK_BITS(a2, MSTATUS_FS, MSTATUS_FS, 34)
  li t0, HSTATUS_VTSR | HSTATUS_VTW | HSTATUS_VTVM
  csrc hstatus, t0

  # FP off in HS is off in VS too
  li t0, MSTATUS_FS
  csrc sstatus, t0
  HS_ENTER(1, 1, 12f)
12:
  EXPECT(CAUSE_ILLEGAL, 35, fadd.d fa2, fa0, fa1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 36)
  li t0, MSTATUS_FS_INITIAL
  csrs sstatus, t0

  # Up to M for TW and a counter closed by mcounteren
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 37)
  li t0, MSTATUS_TW
  csrs mstatus, t0
  li t0, 6
  csrw mcounteren, t0
  M_ENTER(1, 1, 13f)
13:
  EXPECT(CAUSE_ILLEGAL, 38, rdcycle a1)
  EXPECT(CAUSE_ILLEGAL, 39, wfi)
  EXPECT(0, 40, rdtime a1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 41)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 42)

  # VU with TW, and scounteren closed
  li t0, 7
  csrw mcounteren, t0
  csrw scounteren, zero
  M_ENTER(0, 1, 14f)
14:
  EXPECT(CAUSE_ILLEGAL, 43, wfi)
  EXPECT(CAUSE_VIRTUAL, 44, rdcycle a1)
  EXPECT(CAUSE_VIRTUAL, 45, rdinstret a1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 46)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 47)

  # VU with TW clear, scounteren open and hcounteren closed for cycle
  li t0, MSTATUS_TW
  csrc mstatus, t0
  li t0, 7
  csrw scounteren, t0
  li t0, 6
  csrw hcounteren, t0
  M_ENTER(0, 1, 15f)
15:
  EXPECT(CAUSE_VIRTUAL, 48, sret)
  EXPECT(CAUSE_VIRTUAL, 49, sfence.vma)
  EXPECT(CAUSE_VIRTUAL, 50, wfi)
  EXPECT(CAUSE_VIRTUAL, 51, csrr a1, sstatus)
  EXPECT(CAUSE_VIRTUAL, 52, csrw sscratch, zero)
  EXPECT(CAUSE_VIRTUAL, 53, csrr a1, satp)
  EXPECT(CAUSE_VIRTUAL, 54, csrr a1, sip)
  EXPECT(CAUSE_VIRTUAL, 55, csrr a1, stvec)
  EXPECT(CAUSE_VIRTUAL, 56, csrr a1, hstatus)
  EXPECT(CAUSE_VIRTUAL, 57, csrr a1, vsstatus)
  EXPECT(CAUSE_ILLEGAL, 58, csrr a1, mstatus)
  EXPECT(CAUSE_ILLEGAL, 59, mret)
  EXPECT(CAUSE_VIRTUAL, 60, hlv.d a1, (s0))
  EXPECT(CAUSE_VIRTUAL, 61, hsv.d a1, (s0))
  EXPECT(CAUSE_VIRTUAL, 62, hfence.vvma)
  EXPECT(CAUSE_VIRTUAL, 63, hfence.gvma)
  EXPECT(CAUSE_VIRTUAL, 64, rdcycle a1)
  EXPECT(0, 65, rdtime a1)
  EXPECT(0, 66, fadd.d fa2, fa0, fa1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 67)

  # U without HU: hypervisor instructions and CSRs are illegal
  HS_ENTER(0, 0, 16f)
16:
  EXPECT(CAUSE_ILLEGAL, 68, hlv.d a1, (s0))
  EXPECT(CAUSE_ILLEGAL, 69, hlvx.hu a1, (s0))
  EXPECT(CAUSE_ILLEGAL, 70, hsv.d a1, (s0))
  EXPECT(CAUSE_ILLEGAL, 71, hfence.vvma)
  EXPECT(CAUSE_ILLEGAL, 72, hfence.gvma)
  EXPECT(CAUSE_ILLEGAL, 73, csrr a1, hstatus)
  EXPECT(CAUSE_ILLEGAL, 74, csrr a1, vsstatus)
  EXPECT(CAUSE_ILLEGAL, 75, sret)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 76)

  # HS with TVM: HFENCE.GVMA, hgatp and satp are illegal, HFENCE.VVMA is not
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 77)
  li t0, MSTATUS_TVM
  csrs mstatus, t0
  M_ENTER(1, 0, 17f)
17:
  EXPECT(CAUSE_ILLEGAL, 78, hfence.gvma)
  EXPECT(0, 79, hfence.vvma)
  EXPECT(CAUSE_ILLEGAL, 80, csrr a1, hgatp)
  EXPECT(CAUSE_ILLEGAL, 81, csrr a1, satp)
  EXPECT(CAUSE_ILLEGAL, 82, sfence.vma)
  EXPECT(0, 83, csrr a1, vsatp)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 84)
  li t0, MSTATUS_TVM
  csrc mstatus, t0

  mv ra, s11
  li a0, 0
  ret

  .data
  .align 3
h_data:
  .double 1.5
  .double 2.25

#include "directed/h_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  H_SETUP
  li t0, (1 << CAUSE_ILLEGAL) | (1 << CAUSE_ECALL_U) | (1 << CAUSE_ECALL_VS) | (1 << CAUSE_VIRTUAL)
  csrw medeleg, t0
  li t0, HIP_VS_ALL
  csrw hideleg, t0

  # VS with VTW: WFI is a virtual instruction
  li t0, HSTATUS_VTW
  csrs hstatus, t0
  M_ENTER(1, 1, 10f)
10:
  li t6, 0
  wfi
  ENC_CHECK(t6, CAUSE_VIRTUAL, 1)
  csrr a1, sepc
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 2)
  csrr a1, stval

  # VS without VTW: WFI wakes on a VSSI that the guest's SIE masks, and
  # setting SIE takes it
  li t0, HSTATUS_VTW
  csrc hstatus, t0
  li t0, HIP_VSSIP
  csrw hvip, t0
  li t0, 0x2
  csrw vsie, t0
  csrw vsstatus, zero
  HS_ENTER(1, 1, 11f)
11:
  li t6, 0
  wfi
  ENC_CHECK(t6, 0, 3)
  csrsi sstatus, MSTATUS_SIE
12:
  li t4, CAUSE_INTERRUPT | 1
  bne t6, t4, fail_4
  CHECK_LABEL(t5, 12b, 5)
  csrci sstatus, MSTATUS_SIE
  csrci sip, 0x2

  # VU: WFI is a virtual instruction with VTW clear and with it set
  VS_ENTER_VU(13f)
13:
  li t6, 0
  wfi
  ENC_CHECK(t6, CAUSE_VIRTUAL, 6)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 7)
  li t0, HSTATUS_VTW
  csrs hstatus, t0
  HS_ENTER(0, 1, 14f)
14:
  li t6, 0
  wfi
  ENC_CHECK(t6, CAUSE_VIRTUAL, 9)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 10)

  # HS ignores VTW: WFI wakes on a VSSI kept in HS with SIE off
  csrw hideleg, zero
  li t0, HIP_VSSIP
  csrw hie, t0
  csrw hvip, t0
  li t6, 0
  wfi
  ENC_CHECK(t6, 0, 11)
  csrsi sstatus, MSTATUS_SIE
15:
  li t4, CAUSE_INTERRUPT | 2
  bne t6, t4, fail_12
  CHECK_LABEL(t5, 15b, 13)
  csrci sstatus, MSTATUS_SIE
  csrw hvip, zero
  li t0, HSTATUS_VTW
  csrc hstatus, t0

  # TW makes WFI illegal in VS and VU, whatever VTW says
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 14)
  li t0, MSTATUS_TW
  csrs mstatus, t0
  M_ENTER(1, 1, 16f)
16:
  li t6, 0
  wfi
  ENC_CHECK(t6, CAUSE_ILLEGAL, 15)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 16)
  li t0, HSTATUS_VTW
  csrs hstatus, t0
  HS_ENTER(0, 1, 17f)
17:
  li t6, 0
  wfi
  ENC_CHECK(t6, CAUSE_ILLEGAL, 17)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 18)
  li t0, HSTATUS_VTW
  csrc hstatus, t0

  # Up to M
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 19)
  li t0, MSTATUS_TW
  csrc mstatus, t0
  csrw hie, zero
  mv ra, s11
  li a0, 0
  ret

fail_4:
  li a0, 4
  j enc_exit
fail_12:
  li a0, 12
  j enc_exit

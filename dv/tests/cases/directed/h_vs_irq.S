#include "directed/h_test.h"
  .option norvc

// Stop with a failure code unless the handler took an interrupt of a code
// with its epc at a label
#define CHECK_IRQ(code, label, fail) \
  li t4, CAUSE_INTERRUPT | code;     \
  beq t6, t4, 1f;                    \
  li a0, fail;                       \
  j enc_exit;                        \
1:                                   \
  CHECK_LABEL(t5, label, fail)

  .text
  .globl main
main:
  mv s11, ra
  H_SETUP
  li t0, (1 << CAUSE_ECALL_U) | (1 << CAUSE_ECALL_VS)
  csrw medeleg, t0
  li t0, HIP_VS_ALL
  csrw hideleg, t0

  # VSSI from hvip, taken in VS when the guest sets SIE, with the
  # supervisor code
  li t0, HIP_VSSIP
  csrw hvip, t0
  li t0, 0x2
  csrw vsie, t0
  csrw vsstatus, zero
  M_ENTER(1, 1, 10f)
10:
  li t6, 0
  csrsi sstatus, MSTATUS_SIE
11:
  CHECK_IRQ(1, 11b, 1)
  csrci sstatus, MSTATUS_SIE
  csrci sip, 0x2
  csrr a1, sie
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 2)
  csrr a1, hvip
  ENC_CHECK(a1, 0, 3)

  # All three at the SRET into VS with SIE set, taken in the order VSEI,
  # VSSI, VSTI, each handler run turning its own enable off
  li t0, HIP_VS_ALL
  csrw hvip, t0
  li t0, 0x222
  csrw vsie, t0
  li t0, MSTATUS_SIE
  csrs vsstatus, t0
  li t6, 0
  HS_ENTER(1, 1, 12f)
12:
  CHECK_IRQ(5, 12b, 4)
  csrr a1, sie
  ENC_CHECK(a1, 0, 5)
  csrci sstatus, MSTATUS_SIE
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 6)

  # VSTI taken in VU whatever the guest's SIE
  li t0, HIP_VSTIP
  csrw hvip, t0
  li t0, 0x20
  csrw vsie, t0
  li t6, 0
  HS_ENTER(0, 1, 13f)
13:
  CHECK_IRQ(5, 13b, 7)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 8)
  csrw hvip, zero

  # VSSI taken in VU
  li t0, HIP_VSSIP
  csrw hvip, t0
  li t0, 0x2
  csrw vsie, t0
  li t6, 0
  HS_ENTER(0, 1, 20f)
20:
  CHECK_IRQ(1, 20b, 20)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 21)
  csrw hvip, zero

  # VSEI pending through VS and VU, taken in VU once vsie enables it
  li t0, HIP_VSEIP
  csrw hvip, t0
  csrw vsie, zero
  li t6, 0
  HS_ENTER(1, 1, 14f)
14:
  VS_ENTER_VU(15f)
15:
  ENC_CHECK(t6, 0, 9)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 10)
  li t0, 0x200
  csrw vsie, t0
  HS_ENTER(0, 1, 16f)
16:
  CHECK_IRQ(9, 16b, 11)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 12)
  csrw hvip, zero

  # Not delegated by hideleg: VSSI goes to HS with its own code, taken in
  # VS and VU whatever the HS SIE
  csrw hideleg, zero
  li t0, HIP_VSSIP
  csrw hie, t0
  csrw hvip, t0
  li t6, 0
  HS_ENTER(1, 1, 17f)
17:
  CHECK_IRQ(2, 17b, 13)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 14)
  li t0, HIP_VSSIP
  csrw hie, t0
  li t6, 0
  HS_ENTER(0, 1, 18f)
18:
  CHECK_IRQ(2, 18b, 15)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 16)

  # In HS the same interrupt waits for SIE
  li t0, HIP_VSSIP
  csrw hie, t0
  li t6, 0
  nop
  ENC_CHECK(t6, 0, 17)
  csrsi sstatus, MSTATUS_SIE
19:
  CHECK_IRQ(2, 19b, 18)
  csrci sstatus, MSTATUS_SIE
  csrw hvip, zero
  csrw hie, zero

  # Up to M
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 19)
  csrw hideleg, zero
  mv ra, s11
  li a0, 0
  ret

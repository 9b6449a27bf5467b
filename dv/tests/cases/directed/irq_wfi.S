#include "directed/priv_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  OPEN_PMP
  la t0, s_handler
  csrw stvec, t0

  # WFI wakes on an interrupt pending and enabled in mie with MIE off
  li t0, IRQ_SSI_BIT
  csrw mie, t0
  csrs mip, t0
  li t6, 0
  wfi
  ENC_CHECK(t6, 0, 1)

  # Setting MIE takes the interrupt after the CSR write, with the table
  # empty behind its refetch
  csrsi mstatus, MSTATUS_MIE
10:
  li t0, IRQ_SSI_BIT
  csrc mip, t0
  li t4, 0x8000000000000001
  bne t6, t4, fail_1
  CHECK_LABEL(t5, 10b, 2)
  csrci mstatus, MSTATUS_MIE

  # STI delegated and raised by M is taken in S at the first instruction
  # after the MRET to U
  li t0, IRQ_STI_BIT
  csrw mideleg, t0
  csrw mie, t0
  csrs mip, t0
  li t6, 0
  MRET_TO(0, 11f)
11:
  li t4, 0x8000000000000005
  bne t6, t4, fail_3
  CHECK_LABEL(t5, 11b, 4)
  ecall
  ENC_CHECK(t6, 8, 5)
  li t0, IRQ_STI_BIT
  csrc mip, t0

  # In S, WFI wakes on the delegated SSI with SIE off, and setting SIE
  # takes it
  li t0, IRQ_SSI_BIT
  csrw mideleg, t0
  csrw mie, t0
  csrs mip, t0
  li t6, 0
  MRET_TO(MSTATUS_MPP_S, 12f)
12:
  wfi
  ENC_CHECK(t6, 0, 6)
  csrsi sstatus, MSTATUS_SIE
13:
  li t4, 0x8000000000000001
  bne t6, t4, fail_7
  CHECK_LABEL(t5, 13b, 8)
  csrci sstatus, MSTATUS_SIE
  ecall
  ENC_CHECK(t6, 9, 9)

  # An interrupt kept in M is taken in S whatever MIE says. The returns
  # above left MIE and MPIE set, so both are cleared first.
  li t0, MSTATUS_MIE | 0x80
  csrc mstatus, t0
  csrw mideleg, zero
  li t0, IRQ_SSI_BIT
  csrw mie, t0
  li t6, 0
  MRET_TO(MSTATUS_MPP_S, 14f)
14:
  li t4, 0x8000000000000001
  bne t6, t4, fail_10
  CHECK_LABEL(t5, 14b, 11)
  ecall
  ENC_CHECK(t6, 9, 12)
  li t0, IRQ_SSI_BIT
  csrc mip, t0

  mv ra, s11
  li a0, 0
  ret

fail_1:
  li a0, 1
  j enc_exit
fail_3:
  li a0, 3
  j enc_exit
fail_7:
  li a0, 7
  j enc_exit
fail_10:
  li a0, 10
  j enc_exit

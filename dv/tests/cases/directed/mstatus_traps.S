#include "directed/priv_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  OPEN_PMP
  la t0, s_handler
  csrw stvec, t0

  # TVM: satp and SFENCE.VMA trap in S
  li t0, MSTATUS_TVM
  csrs mstatus, t0
  MRET_TO(MSTATUS_MPP_S, 10f)
10:
  li t6, 0
  csrr a1, satp
  ENC_CHECK(t6, 2, 1)
  li t6, 0
  csrw satp, zero
  ENC_CHECK(t6, 2, 2)
  li t6, 0
  sfence.vma
  ENC_CHECK(t6, 2, 3)
  ecall
  ENC_CHECK(t6, 9, 4)

  # Without TVM both are legal in S, and satp stays legal in M with TVM
  li t6, 0
  csrr a2, satp
  ENC_CHECK(t6, 0, 5)
  li t0, MSTATUS_TVM
  csrc mstatus, t0
  MRET_TO(MSTATUS_MPP_S, 11f)
11:
  li t6, 0
  csrr a3, satp
  sfence.vma
  ENC_CHECK(t6, 0, 6)
  ecall
  ENC_CHECK(t6, 9, 7)

  # TSR: SRET traps in S
  li t0, MSTATUS_TSR
  csrs mstatus, t0
  MRET_TO(MSTATUS_MPP_S, 12f)
12:
  li t6, 0
  sret
  ENC_CHECK(t6, 2, 8)
  ecall
  li t0, MSTATUS_TSR
  csrc mstatus, t0

  # TW: WFI traps in S
  li t0, MSTATUS_TW
  csrs mstatus, t0
  MRET_TO(MSTATUS_MPP_S, 13f)
13:
  li t6, 0
  wfi
  ENC_CHECK(t6, 2, 9)
  ecall
  li t0, MSTATUS_TW
  csrc mstatus, t0

  # U: WFI, SFENCE.VMA and satp trap whatever the mstatus bits say
  MRET_TO(0, 14f)
14:
  li t6, 0
  wfi
  ENC_CHECK(t6, 2, 10)
  li t6, 0
  sfence.vma
  ENC_CHECK(t6, 2, 11)
  li t6, 0
  csrr a4, satp
  ENC_CHECK(t6, 2, 12)
  ecall
  ENC_CHECK(t6, 8, 13)
  csrr a5, mstatus

  # An illegal CSR access in M leaves its instruction bits in mtval
  li t6, 0
  csrw mhartid, a5
  ENC_CHECK(t6, 2, 14)
  csrr a6, mtval
  li t6, 0
  csrrs a7, cycle, s11
  ENC_CHECK(t6, 2, 15)
  csrr a6, mtval

  mv ra, s11
  li a0, 0
  ret

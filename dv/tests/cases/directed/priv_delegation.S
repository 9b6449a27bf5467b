#include "directed/priv_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  OPEN_PMP
  la t0, s_handler
  csrw stvec, t0
  li t0, (1 << 2) | (1 << 3) | (1 << 8)
  csrw medeleg, t0

  # M to S, then traps taken in S
  MRET_TO(MSTATUS_MPP_S, 10f)
10:
  csrr a1, sstatus
  li t6, 0
  csrr a2, mscratch
  ENC_CHECK(t6, 2, 1)
  li t6, 0
  ebreak
  ENC_CHECK(t6, 3, 2)
  csrr a3, sepc
  csrr a4, scause
  csrr a5, sstatus

  # S to U, then the delegated causes from U
  la t0, 11f
  csrw sepc, t0
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  sret
11:
  li t6, 0
  ecall
  ENC_CHECK(t6, 8, 3)
  li t6, 0
  sret
  ENC_CHECK(t6, 2, 4)
  li t6, 0
  csrr a6, sstatus
  ENC_CHECK(t6, 2, 5)
  li t6, 0
  mret
  ENC_CHECK(t6, 2, 6)

  # U back to S through the S handler, then S to M by an undelegated ECALL
  li a7, 1
  ecall
  li a7, 0
  ENC_CHECK(t6, 8, 7)
  csrr a1, sstatus
  csrr a2, sepc
  ecall
  ENC_CHECK(t6, 9, 8)
  csrr a3, mstatus
  csrr a4, mepc
  csrr a5, mcause

  # M to U with nothing delegated: U traps come straight to M
  csrw medeleg, zero
  MRET_TO(0, 12f)
12:
  li t6, 0
  ebreak
  ENC_CHECK(t6, 3, 9)
  li t6, 0
  csrr a6, sscratch
  ENC_CHECK(t6, 2, 10)
  ecall
  ENC_CHECK(t6, 8, 11)
  csrr a1, mstatus
  csrr a2, mcause

  # S by MRET with MPRV set, which the return clears
  li t0, 0x20000
  csrs mstatus, t0
  MRET_TO(MSTATUS_MPP_S, 13f)
13:
  ecall
  ENC_CHECK(t6, 9, 12)
  csrr a3, mstatus

  mv ra, s11
  li a0, 0
  ret

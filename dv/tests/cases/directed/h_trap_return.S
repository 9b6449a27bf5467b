#include "directed/h_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  H_SETUP

  # Nothing delegated: VS traps go to M with MPV set
  M_ENTER(1, 1, 10f)
10:
  csrr a1, sstatus
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 1)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 2)

  # The handler's MRET had MPP M and MPV set, so this runs in M with V
  # clear, and MRET clears MPV
  csrr a2, mstatus
  CHECK_BITS(a2, MSTATUS_MPV, 0, 3)
  li t0, MSTATUS_SUM
  csrs vsstatus, t0
  csrc sstatus, t0
  csrr a3, sstatus
  CHECK_BITS(a3, MSTATUS_SUM, 0, 4)

  # MRET with MPV and MPP M stays in M
  li t0, MSTATUS_MPP | MSTATUS_MPV
  csrs mstatus, t0
  la t0, 11f
  csrw mepc, t0
  mret
11:
  csrr a4, mstatus
  csrr a5, sstatus
  CHECK_BITS(a5, MSTATUS_SUM, 0, 5)

  # MPRV with MPV
  # The G stage maps guest physical 0x8040_0000 onto the image at
  # 0x8000_0000, where nothing else lies. M-mode loads there read zero.
  li a0, HGATP_MODE_SV39X4
  call enc_build_gstage
  la t0, enc_gt_mega
  li t1, (0x80000000 >> 2) | PTE_LEAF | PTE_U
  sd t1, 16(t0)
  csrw hgatp, a0
  hfence.gvma
  la s0, h_word
  li t0, 0x400000
  add s1, s0, t0
  li t0, MSTATUS_MPRV | MSTATUS_MPV | MSTATUS_MPP
  csrs mstatus, t0
  ld a1, 0(s1)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  ld a2, 0(s1)
  li t0, MSTATUS_MPV
  csrc mstatus, t0
  ld a3, 0(s1)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  ENC_CHECK(a1, 0, 6)
  ENC_CHECK(a2, 0x5a5a0f0f12345678, 7)
  ENC_CHECK(a3, 0, 8)
  csrw hgatp, zero
  li t0, ENC_RUN_VMID
  hfence.gvma zero, t0

  # Delegation to HS and on to VS
  li t0, (1 << CAUSE_ILLEGAL) | (1 << CAUSE_BREAKPOINT) | (1 << CAUSE_ECALL_U) | (1 << CAUSE_ECALL_VS)
  csrw medeleg, t0
  li t0, (1 << CAUSE_ILLEGAL) | (1 << CAUSE_BREAKPOINT) | (1 << CAUSE_ECALL_U)
  csrw hedeleg, t0
  M_ENTER(1, 0, 20f)
20:
  HS_ENTER(1, 1, 21f)
21:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 9)
  VS_ENTER_VU(22f)
22:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 10)
  li t6, 0
  .word 0
  ENC_CHECK(t6, CAUSE_ILLEGAL, 11)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 12)

  # Back in VS, then up to HS
  csrr a1, sstatus
  csrr a2, sepc
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 13)
  csrr a3, hstatus
  CHECK_BITS(a3, HSTATUS_SPVP | HSTATUS_SPV | HSTATUS_GVA, HSTATUS_SPVP, 14)
  csrr a4, vsstatus
  csrr a5, vsepc
  csrr a6, vscause

  # VU traps to HS when hedeleg keeps them, which clears SPVP
  li t0, (1 << CAUSE_ILLEGAL) | (1 << CAUSE_BREAKPOINT)
  csrw hedeleg, t0
  HS_ENTER(0, 1, 23f)
23:
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 15)
  csrr a3, hstatus
  CHECK_BITS(a3, HSTATUS_SPVP | HSTATUS_SPV, 0, 16)

  # A breakpoint in VU gives HS a guest virtual address
  li t0, 0
  csrw hedeleg, t0
  HS_ENTER(0, 1, 24f)
24:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 17)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 18)

  # Traps from HS and U keep SPVP
  li t0, HSTATUS_SPVP
  csrs hstatus, t0
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 19)
  csrr a3, hstatus
  CHECK_BITS(a3, HSTATUS_SPVP | HSTATUS_SPV | HSTATUS_GVA, HSTATUS_SPVP, 20)
  HS_ENTER(0, 0, 25f)
25:
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 21)
  csrr a3, hstatus
  CHECK_BITS(a3, HSTATUS_SPVP | HSTATUS_SPV, HSTATUS_SPVP, 22)

  # VS to VU by SRET in VS, with guest traps kept in HS
  HS_ENTER(1, 1, 26f)
26:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 23)
  csrr a3, sstatus
  VS_ENTER_VU(27f)
27:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 24)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 25)

  # HS up to M, then VU entered by MRET with MPV and its traps kept in M
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 26)
  csrw medeleg, zero
  M_ENTER(0, 1, 28f)
28:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 27)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 28)
  csrr a1, mstatus
  CHECK_BITS(a1, MSTATUS_MPV | MSTATUS_MPP, 0, 29)

  # SRET from M with SPV enters VS
  HS_ENTER(1, 1, 29f)
29:
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 30)
  csrr a1, mstatus

  mv ra, s11
  li a0, 0
  ret

  .data
  .align 3
h_word:
  .dword 0x5a5a0f0f12345678

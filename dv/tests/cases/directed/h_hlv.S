#include "directed/h_test.h"
  .option norvc
  .text
  .globl main
main:
  mv s11, ra
  H_SETUP
  li t0, (1 << CAUSE_ILLEGAL) | (1 << CAUSE_BREAKPOINT) | (1 << CAUSE_ECALL_U) | (1 << CAUSE_ECALL_VS) | (1 << CAUSE_LOAD_PAGE) | (1 << CAUSE_STORE_PAGE) | (1 << CAUSE_VIRTUAL)
  csrw medeleg, t0

  # VS tables one to one with supervisor pages, and four pages changed
  li a0, SATP_MODE_SV39
  li a1, 1
  call enc_build_tables
  csrw vsatp, a0
  la a0, h_user_page
  li a1, PTE_U
  li a2, 0
  call h_set_pte
  la a0, h_vu_code
  li a1, PTE_U
  li a2, 0
  call h_set_pte
  la a0, h_xonly_page
  li a1, 0
  li a2, PTE_R | PTE_W
  call h_set_pte
  la a0, h_ronly_page
  li a1, 0
  li a2, PTE_W | PTE_X
  call h_set_pte
  hfence.vvma
  la s0, h_super_page
  la s1, h_user_page
  la s2, h_xonly_page
  la s3, h_ronly_page
  M_ENTER(1, 0, 10f)

  # HS with SPVP set: supervisor accesses of every width
10:
  li t0, HSTATUS_SPVP
  csrs hstatus, t0
  hlv.d a1, (s0)
  hlv.w a2, (s0)
  hlv.wu a3, (s0)
  hlv.h a4, (s0)
  hlv.hu a5, (s0)
  hlv.b a6, (s0)
  hlv.bu a7, (s0)
  ENC_CHECK(a1, 0x8899aabbccddeeff, 1)
  ENC_CHECK(a2, 0xffffffffccddeeff, 2)
  ENC_CHECK(a7, 0xff, 3)
  li t0, 0x0123456789abcdef
  addi t1, s0, 8
  hsv.d t0, (t1)
  addi t1, s0, 16
  hsv.w t0, (t1)
  addi t1, s0, 20
  hsv.h t0, (t1)
  addi t1, s0, 22
  hsv.b t0, (t1)
  ld a1, 8(s0)
  ld a2, 16(s0)
  ENC_CHECK(a1, 0x0123456789abcdef, 4)
  ENC_CHECK(a2, 0x00efcdef89abcdef, 5)
  la t1, main
  hlvx.hu a3, (t1)
  hlvx.wu a4, (t1)
  lwu a5, 0(t1)
  bne a4, a5, fail_6

  # User page without SUM, then with it
  li t6, 0
  hlv.d a1, (s1)
  ENC_CHECK(t6, CAUSE_LOAD_PAGE, 7)
  li t0, MSTATUS_SUM
  csrs vsstatus, t0
  li t6, 0
  hlv.d a1, (s1)
  ENC_CHECK(t6, 0, 8)
  ENC_CHECK(a1, 0x1122334455667788, 9)
  li t0, MSTATUS_SUM
  csrc vsstatus, t0

  # Execute-only page: HLVX reads it, HLV only with MXR of either level
  li t6, 0
  hlv.w a1, (s2)
  ENC_CHECK(t6, CAUSE_LOAD_PAGE, 10)
  li t6, 0
  hlvx.wu a2, (s2)
  ENC_CHECK(t6, 0, 11)
  ENC_CHECK(a2, 0x55aa55aa, 12)
  li t0, MSTATUS_MXR
  csrs vsstatus, t0
  li t6, 0
  hlv.w a3, (s2)
  ENC_CHECK(t6, 0, 13)
  csrc vsstatus, t0
  csrs sstatus, t0
  hlv.w a4, (s2)
  ENC_CHECK(t6, 0, 14)
  csrc sstatus, t0
  li t6, 0
  hsv.w a4, (s2)
  ENC_CHECK(t6, CAUSE_STORE_PAGE, 15)

  # Read-only page: HLVX needs execute
  li t6, 0
  hlv.d a1, (s3)
  ENC_CHECK(t6, 0, 16)
  hlvx.hu a2, (s3)
  ENC_CHECK(t6, CAUSE_LOAD_PAGE, 17)
  li t6, 0
  hsv.d a1, (s3)
  ENC_CHECK(t6, CAUSE_STORE_PAGE, 18)

  # SPVP clear: user accesses
  li t0, HSTATUS_SPVP
  csrc hstatus, t0
  li t6, 0
  hlv.d a1, (s0)
  ENC_CHECK(t6, CAUSE_LOAD_PAGE, 19)
  li t6, 0
  hsv.d a1, (s0)
  ENC_CHECK(t6, CAUSE_STORE_PAGE, 20)
  li t6, 0
  hlv.d a2, (s1)
  li t0, -1
  addi t1, s1, 8
  hsv.w t0, (t1)
  hlv.d a3, (t1)
  la t1, h_vu_code
  hlvx.wu a4, (t1)
  ENC_CHECK(t6, 0, 21)
  ENC_CHECK(a3, 0x00000000ffffffff, 22)

  # U with HU reaches the guest, and without it takes illegal instruction
  li t0, HSTATUS_HU | HSTATUS_SPVP
  csrs hstatus, t0
  HS_ENTER(0, 0, 20f)
20:
  li t6, 0
  hlv.d a1, (s0)
  hlvx.hu a2, (s0)
  li t0, 0x77
  addi t1, s0, 24
  hsv.b t0, (t1)
  ENC_CHECK(t6, 0, 23)
  ENC_CHECK(a1, 0x8899aabbccddeeff, 24)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 25)
  ld a3, 24(s0)
  li t0, HSTATUS_HU
  csrc hstatus, t0
  HS_ENTER(0, 0, 21f)
21:
  li t6, 0
  hlv.d a1, (s0)
  ENC_CHECK(t6, CAUSE_ILLEGAL, 26)
  li t6, 0
  hlvx.hu a1, (s0)
  ENC_CHECK(t6, CAUSE_ILLEGAL, 27)
  li t6, 0
  hsv.d a1, (s0)
  ENC_CHECK(t6, CAUSE_ILLEGAL, 28)
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_U, 29)

  # A trap from VS that follows one from VU sets SPVP again, so the
  # handler's HLVX.HU of sepc reads the supervisor page
  csrw hedeleg, zero
  HS_ENTER(0, 1, h_vu_code)
h_vu_back:
  ENC_CHECK(t6, CAUSE_ECALL_U, 30)
  csrr a1, hstatus
  CHECK_BITS(a1, HSTATUS_SPVP, 0, 31)
  li s10, 1
  HS_ENTER(1, 1, 30f)
30:
  li t6, 0
  ebreak
  ENC_CHECK(t6, CAUSE_BREAKPOINT, 32)
  li s10, 0
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_VS, 33)
  csrr a1, hstatus
  CHECK_BITS(a1, HSTATUS_SPVP, HSTATUS_SPVP, 34)

  # Up to M
  ecall
  ENC_CHECK(t6, CAUSE_ECALL_HS, 35)
  csrw vsatp, zero
  hfence.vvma
  mv ra, s11
  li a0, 0
  ret

fail_6:
  li a0, 6
  j enc_exit

  # Set and clear bits of the VS leaf of a page in the image region
h_set_pte:
  li t0, 0x80000000
  sub t0, a0, t0
  srli t0, t0, 12
  slli t0, t0, 3
  la t1, enc_pt_image
  add t1, t1, t0
  ld t2, 0(t1)
  or t2, t2, a1
  not a2, a2
  and t2, t2, a2
  sd t2, 0(t1)
  ret

  # VU code on a user page. Its ECALL comes back in HS.
  .section .text.h_vu, "ax", @progbits
  .align 12
h_vu_code:
  li t6, 0
  hlv.d a1, (s0)
  ENC_CHECK(t6, CAUSE_VIRTUAL, 36)
  ecall
  j h_vu_back
  .align 12

  .data
  .align 12
h_super_page:
  .dword 0x8899aabbccddeeff
  .dword 0, 0, 0
  .align 12
h_user_page:
  .dword 0x1122334455667788
  .dword 0
  .align 12
h_xonly_page:
  .word 0x55aa55aa
  .align 12
h_ronly_page:
  .dword 0x0badf00d0badf00d
  .align 12

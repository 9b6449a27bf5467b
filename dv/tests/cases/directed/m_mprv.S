#include "enc_test.h"
#define MSTATUS_MPP_S 0x800
  .option norvc
  .text

  # MPRV accesses are checked by PMP at the S level, and no entry allows
  # them out of reset: open entry 15 over every address, as the runs in the
  # lower modes do
  .globl enc_machine_init
enc_machine_init:
  li t0, -1
  csrw pmpaddr15, t0
  li t0, 0x1f << 56
  csrw pmpcfg2, t0
  ret

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  la s0, data

  # Sv39 tables with supervisor pages, built in M mode
  li a0, SATP_MODE_SV39
  li a1, 1
  call enc_build_tables
  csrw satp, a0
  sfence.vma

  # Loads and stores of M mode translate as S while MPRV is set and MPP
  # is S. A trap sets MPP to M, so it is written again after each one.
  call mprv_s
  ld a1, 0(s0)
  sd a1, 8(s0)
  ld a2, 8(s0)
  li s1, 0x100000000
  li t6, 0
  ld a3, 0(s1)
  mv s2, t6
  call mprv_s
  sd a3, 0(s1)
  mv s3, t6
  call mprv_off
  ENC_CHECK(s2, 13, 1)
  ENC_CHECK(s3, 15, 2)

  # User pages: S needs SUM, U does not
  li a0, SATP_MODE_SV39
  li a1, 0
  call enc_build_tables
  csrw satp, a0
  sfence.vma
  call mprv_s
  li t6, 0
  ld a4, 0(s0)
  mv s4, t6
  call mprv_s
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  li t6, 0
  ld a5, 0(s0)
  mv s5, t6
  li t0, MSTATUS_SUM
  csrc mstatus, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t6, 0
  ld a6, 0(s0)
  sd a6, 16(s0)
  mv s6, t6
  call mprv_off
  ENC_CHECK(s4, 13, 3)
  ENC_CHECK(s5, 0, 4)
  ENC_CHECK(s6, 0, 5)

  # Translation off again
  csrw satp, zero
  sfence.vma
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

mprv_s:
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S | MSTATUS_MPRV
  csrs mstatus, t0
  ret

mprv_off:
  li t0, MSTATUS_MPRV | MSTATUS_MPP
  csrc mstatus, t0
  ret

  .data
  .align 3
data:
  .dword 0x0123456789abcdef, 0, 0

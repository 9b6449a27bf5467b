#include "enc_test.h"
#define GIGA_SLOT      5
#define GIGA_VA        0x140000000
#define GIGA_FAR       0x17fe00000
#define TERA_VA        0x8000000000
#define TERA_FAR       0xc000001000
#define TERA_PIECE0    0x8000001000
  .option norvc
  .text
  .globl main
main:
  la s0, data
  ld s1, 0(s0)
  li t1, ENC_RUN_ASID
  mv s9, t1

  # A non-global 1 GiB page on physical 0x8000_0000
  la s6, enc_pt_giga
  li s7, (0x80000000 >> 2) | PTE_LEAF
  sd s7, 8 * GIGA_SLOT(s6)
  sfence.vma
  li t1, 0x80000000
  sub s2, s0, t1
  li t1, GIGA_VA
  add s2, s2, t1

  # Address only, far end of the page
  li a0, GIGA_FAR
  ld t2, 0(s2)
  bne t2, s1, fail
  sd zero, 8 * GIGA_SLOT(s6)
  sfence.vma a0
  ld t2, 0(s2)
  ENC_CHECK(t6, 13, 1)
  li t6, 0
  sd s7, 8 * GIGA_SLOT(s6)
  sfence.vma a0
  ld t2, 0(s2)
  bne t2, s1, fail

  # Address and ASID
  sd zero, 8 * GIGA_SLOT(s6)
  sfence.vma a0, s9
  ld t2, 0(s2)
  ENC_CHECK(t6, 13, 2)
  li t6, 0
  sd s7, 8 * GIGA_SLOT(s6)
  sfence.vma a0, s9
  ld t2, 0(s2)
  bne t2, s1, fail

  # ASID only
  sd zero, 8 * GIGA_SLOT(s6)
  sfence.vma zero, s9
  ld t2, 0(s2)
  ENC_CHECK(t6, 13, 3)
  li t6, 0
  sd s7, 8 * GIGA_SLOT(s6)
  sfence.vma zero, s9
  ld t2, 0(s2)
  bne t2, s1, fail

  # The 512 GiB page of Sv48 runs maps physical zero at TERA_VA. A fence by
  # an address in piece 0 must also remove piece 2, which the load used.
  la t1, enc_run_mode
  ld t1, 0(t1)
  srli t1, t1, ENC_RUN_SATP_SHIFT
  li t2, SATP_MODE_SV48
  bne t1, t2, done
  la s6, enc_pt_root
  ld s7, 8(s6)
  li s3, TERA_VA
  add s3, s3, s0
  li a0, TERA_PIECE0
  li a1, TERA_FAR
  li s8, 4
1:
  ld t2, 0(s3)
  bne t2, s1, fail
  sd zero, 8(s6)
  sfence.vma a0
  ld t2, 0(s3)
  ENC_CHECK(t6, 13, 4)
  li t6, 0
  sd s7, 8(s6)
  sfence.vma a1
  addi s8, s8, -1
  bnez s8, 1b

  # Non-global, with the ASID form
  li t1, ~PTE_G
  and s7, s7, t1
  sd s7, 8(s6)
  sfence.vma
  ld t2, 0(s3)
  bne t2, s1, fail
  sd zero, 8(s6)
  sfence.vma a1, s9
  ld t2, 0(s3)
  ENC_CHECK(t6, 13, 5)
  li t6, 0
  sd s7, 8(s6)
  sfence.vma a0, s9
  ld t2, 0(s3)
  bne t2, s1, fail

done:
  ENC_PASS

fail:
  li a0, 9
  j enc_exit

  .data
  .align 6
data:
  .dword 0x5a5a5a5a12345678

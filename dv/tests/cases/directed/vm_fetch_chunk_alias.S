#include "enc_test.h"
#include "vm_tables.h"
#include "fetch_chunk.h"
#define CODE_VA    0x40000000
#define ALIAS_VA   (CODE_VA + (1 << 37))
#define CODE_GIGA  1
#define ALIAS_GIGA (CODE_GIGA + 128)
#define PAIRS      8
#define CALLS      3
#define ASID_NEW   2

// Spare table page in reg
#define SPARE(reg, page)             \
  la reg, enc_pt_spare;              \
  li t2, (page) * VM_PAGE;           \
  add reg, reg, t2

// Pointer in slot of the table at to to the table at from
#define POINT(to, slot, from)        \
  srli t2, from, 2;                  \
  ori t2, t2, PTE_V;                 \
  sd t2, 8 * (slot)(to)

// Copy of the 4 KiB table at from into to, uses t0 to t3
#define COPY_TABLE(to, from)         \
  mv t0, from;                       \
  mv t1, to;                         \
  li t3, 512;                        \
101:                                 \
  ld t2, 0(t0);                      \
  sd t2, 0(t1);                      \
  addi t0, t0, 8;                    \
  addi t1, t1, 8;                    \
  addi t3, t3, -1;                   \
  bnez t3, 101b

  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s2, 0
  li a3, 0

  # Code pages: the old routines on page_old and the new ones on page_new,
  # pair k at offset 128 k of both. Spare pages 1 and 2 map CODE_VA to
  # page_old, 3 and 4 map it to page_new.
  SPARE(s1, 1)
  SPARE(s3, 2)
  POINT(s1, 0, s3)
  la t0, page_old
  srli t0, t0, 2
  ori t0, t0, PTE_V | PTE_R | PTE_X | PTE_A
  sd t0, 0(s3)
  SPARE(s4, 3)
  SPARE(s3, 4)
  POINT(s4, 0, s3)
  la t0, page_new
  srli t0, t0, 2
  ori t0, t0, PTE_V | PTE_R | PTE_X | PTE_A
  sd t0, 0(s3)

  # ASID 1 sees page_old at CODE_VA and page_new 2^37 bytes above it
  la s5, enc_pt_giga
  POINT(s5, CODE_GIGA, s1)
  la t0, enc_pt_giga + 8 * ALIAS_GIGA
  POINT(t0, 0, s4)

  # ASID 2 sees page_new at CODE_VA, through a copy of the table of 1 GiB
  # entries (spare page 0) and, for Sv48, of the root (spare page 5)
  SPARE(s6, 0)
  COPY_TABLE(s6, s5)
  POINT(s6, CODE_GIGA, s4)
  csrr s8, satp
  srli t0, s8, ENC_RUN_SATP_SHIFT
  li t1, SATP_MODE_SV48
  bne t0, t1, 1f
  SPARE(s7, 5)
  la t0, enc_pt_root
  COPY_TABLE(s7, t0)
  POINT(s7, 0, s6)
  mv s6, s7
1:
  srli s9, s8, ENC_RUN_SATP_SHIFT
  slli s9, s9, ENC_RUN_SATP_SHIFT
  li t0, ASID_NEW
  slli t0, t0, SATP_ASID_SHIFT
  or s9, s9, t0
  srli t0, s6, 12
  or s9, s9, t0
  sfence.vma

  # Two address spaces, satp switched between the calls with no fence
  li s10, 0
2:
  li s11, CALLS
3:
  csrw satp, s8
  li t0, CODE_VA
  add t0, t0, s10
  jalr ra, 0(t0)
  csrw satp, s9
  li t0, CODE_VA
  add t0, t0, s10
  jalr ra, 0(t0)
  addi s11, s11, -1
  bnez s11, 3b
  addi s10, s10, 128
  li t0, PAIRS * 128
  bne s10, t0, 2b
  csrw satp, s8

  # One address space, both versions 2^37 bytes apart
  li s10, 0
4:
  li s11, CALLS
5:
  li t0, CODE_VA
  add t0, t0, s10
  jalr ra, 0(t0)
  li t0, ALIAS_VA
  add t0, t0, s10
  jalr ra, 0(t0)
  addi s11, s11, -1
  bnez s11, 5b
  addi s10, s10, 128
  li t0, PAIRS * 128
  bne s10, t0, 4b

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # ROUTINES
  # The pairs of the M-mode program, old on page_old and new on page_new
  .balign 4096
page_old:
  CHUNK_CJ old_0
  CHUNK_CJ old_1
  CHUNK_CJ old_2
  CHUNK_CJ old_3
  CHUNK_ADDI old_4
  CHUNK_JAL old_5
  CHUNK_BNE old_6
  CHUNK_CBEQZ old_7

  .balign 4096
page_new:
  CHUNK_ADDI new_0
  CHUNK_JAL new_1
  CHUNK_RET new_2
  CHUNK_JALR new_3
  CHUNK_CJR_A2 new_4
  CHUNK_CJR_RA new_5
  CHUNK_CBEQZ new_6
  CHUNK_BNE new_7
  .balign 4096

#include "enc_test.h"
#include "vm_tables.h"
#define TOP_ENTRY 0xffffffffffffffc0
#define CALLS     6

// Spare pages: 0 and 1 the level-1 and level-0 tables of the last page,
// 2 the Sv48 level-2 table
#define SPARE(reg, page)             \
  la reg, enc_pt_spare;              \
  li t2, (page) * VM_PAGE;           \
  add reg, reg, t2

// Pointer in the last slot of the table at to to the table at from
#define POINT_LAST(to, from)         \
  li t4, 8 * 511;                    \
  add t4, t4, to;                    \
  srli t2, from, 2;                  \
  ori t2, t2, PTE_V;                 \
  sd t2, 0(t4)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # Last slot of every level down to the last page. Sv39 starts at the
  # table of 1 GiB entries, which is its root; Sv48 starts at its own root.
  li t1, SATP_MODE_SV48
  la t0, enc_pt_giga
  csrr t3, satp
  srli t3, t3, ENC_RUN_SATP_SHIFT
  bne t3, t1, 1f
  la t0, enc_pt_root
  SPARE(t1, 2)
  POINT_LAST(t0, t1)
  mv t0, t1
1:
  SPARE(t1, 0)
  POINT_LAST(t0, t1)
  SPARE(t0, 1)
  POINT_LAST(t1, t0)
  li t4, 8 * 511
  add s6, t0, t4

  # Six calls of the routine that returns with a 4-byte ret at the last
  # word, then six of the one with c.jr ra at the last halfword, twice
  li s7, 2
2:
  la a0, top_ret
  call map_top
  call run_top
  la a0, top_cjr
  call map_top
  call run_top
  addi s7, s7, -1
  bnez s7, 2b

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Leaf of the last page on the physical page at a0
map_top:
  srli a0, a0, 2
  ori a0, a0, PTE_V | PTE_R | PTE_X | PTE_A
  sd a0, 0(s6)
  sfence.vma
  ret

run_top:
  mv s1, ra
  li s3, CALLS
  li s4, TOP_ENTRY
1:
  jalr ra, 0(s4)
  addi s3, s3, -1
  bnez s3, 1b
  mv ra, s1
  ret

  # ROUTINES
  # Each loops three times from offset 0xfc0 of its page
  .balign 4096
top_ret:
  .skip 0xfc0
  li t0, 3
1:
  addi s2, s2, 1
  addi t0, t0, -1
  bnez t0, 1b
  .rept 11
  addi x0, x0, 0
  .endr
  jalr x0, 0(ra)

top_cjr:
  .skip 0xfc0
  li t0, 3
1:
  addi s2, s2, 1
  addi t0, t0, -1
  bnez t0, 1b
  .rept 11
  addi x0, x0, 0
  .endr
  .2byte 0x0001
  .option push
  .option rvc
  c.jr ra
  .option pop

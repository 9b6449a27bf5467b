#include "h_tables.h"
#define VA(page)      (H_VA_PAGES + 0x1000 * (page))
#define GPA(page)     (H_GPA_PAGES + 0x1000 * (page))
#define GPA_B         GPA(100)
#define ROUNDS        8
#define VMID          7
#define ASID          5

// Addresses of the eight pages of round s4 in a0 to a7, from base
#define EIGHT_PAGES(base)  \
  slli t1, s4, 15;         \
  li a0, base;             \
  add a0, a0, t1;          \
  li t1, 0x1000;           \
  add a1, a0, t1;          \
  add a2, a1, t1;          \
  add a3, a2, t1;          \
  add a4, a3, t1;          \
  add a5, a4, t1;          \
  add a6, a5, t1;          \
  add a7, a6, t1

// A branch on a divide, taken when the round is odd. On the fall-through
// path the eight loads start walks that may still run when it resolves.
#define WRONG_PATH(load)   \
  andi t1, s4, 1;          \
  li t2, 1;                \
  div t1, t1, t2;          \
  j 10f;                   \
10:                        \
  bnez t1, 11f;            \
  load t3, (a0);           \
  load t3, (a1);           \
  load t3, (a2);           \
  load t3, (a3);           \
  load t3, (a4);           \
  load t3, (a5);           \
  load t3, (a6);           \
  load t3, (a7);           \
11:

// Write value to the eight leaves of round s4 in table. Uses t0 and t1.
#define EIGHT_LEAVES(table, value) \
  slli t0, s4, 6;                  \
  la t1, table;                    \
  add t0, t0, t1;                  \
  sd value, 0(t0);                 \
  sd value, 8(t0);                 \
  sd value, 16(t0);                \
  sd value, 24(t0);                \
  sd value, 32(t0);                \
  sd value, 40(t0);                \
  sd value, 48(t0);                \
  sd value, 56(t0)


  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # Every guest page starts on physical page A through its own G page.
  # GPA_B maps page B.
  li s2, 0
  la s3, h_vpage
  la s1, h_gpage
  li a0, H_GPA_PAGES
  la a1, h_pages
  srli a1, a1, 2
  ori a1, a1, H_G_LEAF
  li t2, 0x1000
1:
  srli t0, a0, 2
  ori t0, t0, H_VS_LEAF
  sd t0, 0(s3)
  sd a1, 0(s1)
  add a0, a0, t2
  addi s3, s3, 8
  addi s1, s1, 8
  addi s2, s2, 1
  li t0, 8 * ROUNDS
  bne s2, t0, 1b
  H_LEAF_AT(h_gpage, 100, h_pages + 0x1000, H_G_LEAF)
  la t1, h_pages
  li t0, 0xaaaa0000aaaa0001
  sd t0, 0(t1)
  li t0, 0xbbbb0000bbbb0002
  li t2, 0x1000
  add t1, t1, t2
  sd t0, 0(t1)
  mv s9, t0

  H_HGATP(H_ATP_SV39, VMID, h_groot)
  H_VSATP(H_ATP_SV39, ASID, h_vroot)
  hfence.gvma
  hfence.vvma
  li t0, HSTATUS_SPVP
  csrs hstatus, t0

  # Leaf values that move a page to B: a G leaf, and a VS leaf to GPA_B
  la s5, h_pages + 0x1000
  srli s5, s5, 2
  ori s5, s5, H_G_LEAF
  li s6, (GPA_B >> 2) | H_VS_LEAF

  li s4, 0
round:
  EIGHT_PAGES(H_VA_PAGES)
  andi t0, s4, 3
  li t1, 1
  beq t0, t1, from_m_vvma
  li t1, 2
  beq t0, t1, from_guest
  li t1, 3
  beq t0, t1, in_guest

  # Walks of HLV in M, then the G leaves move and HFENCE.GVMA of the VMID
  # or of every VMID
from_m_gvma:
  WRONG_PATH(hlv.d)
  EIGHT_LEAVES(h_gpage, s5)
  andi t0, s4, 4
  bnez t0, 2f
  li t0, VMID
  hfence.gvma zero, t0
  j check
2:
  hfence.gvma
  j check

  # Walks of HLV in M, then the VS leaves move and HFENCE.VVMA by address
  # or by address and ASID
from_m_vvma:
  WRONG_PATH(hlv.d)
  EIGHT_LEAVES(h_vpage, s6)
  li t1, ASID
  andi t0, s4, 4
  bnez t0, 3f
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7
  hfence.vvma \reg
  .endr
  j check
3:
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7
  hfence.vvma \reg, t1
  .endr
  j check

  # Walks of guest loads, then an ECALL to M, which moves the G leaves and
  # fences by guest physical address
from_guest:
  H_ENTER(H_MODE_VS, guest_walks)
  EIGHT_LEAVES(h_gpage, s5)
  EIGHT_PAGES(H_GPA_PAGES)
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7
  srli \reg, \reg, 2
  hfence.gvma \reg
  .endr
  j check

  # Walks of guest loads, and the guest moves its own leaves and fences
in_guest:
  H_ENTER(H_MODE_VS, guest_fence)

  # Every page reads B now, from M by HLV and from the guest
check:
  EIGHT_PAGES(H_VA_PAGES)
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7
  hlv.d t3, (\reg)
  bne t3, s9, fail
  .endr
  H_ENTER(H_MODE_VS, guest_check)

  addi s4, s4, 1
  li t0, ROUNDS
  bne s4, t0, round

  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 1
  j enc_exit

guest_walks:
  WRONG_PATH(ld)
  ecall

guest_fence:
  WRONG_PATH(ld)
  EIGHT_LEAVES(h_vpage, s6)
  andi t0, s4, 4
  bnez t0, 4f
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7
  sfence.vma \reg
  .endr
  ecall
4:
  sfence.vma
  ecall

guest_check:
  EIGHT_PAGES(H_VA_PAGES)
  .irp reg, a0, a1, a2, a3, a4, a5, a6, a7
  ld t3, 0(\reg)
  bne t3, s9, fail
  .endr
  ecall

#include "enc_test.h"
#include "vm_tables.h"
#define ROUNDS 8
#define PAGES_PER_ROUND 8
  .option norvc
  .text
  .globl main
main:
  VM_MAP_REGION

  # Every page of the region starts on physical page A
  li s2, 0
  li s3, 64
1:
  mv a0, s2
  VM_LEAF_ADDRESS(a0)
  la a1, page_a
  VM_LEAF(a1, PTE_LEAF)
  sd a1, 0(a0)
  addi s2, s2, 1
  bne s2, s3, 1b
  sfence.vma

  li s1, VM_BASE
  li s4, 0
  li s10, ROUNDS
  la a1, page_b
  VM_LEAF(a1, PTE_LEAF)
  mv s5, a1
  la s6, page_b

round:
  # Eight cold pages of this round
  slli t1, s4, 15
  add s7, s1, t1

  li t1, VM_PAGE
  mv a0, s7
  add a1, a0, t1
  add a2, a1, t1
  add a3, a2, t1
  add a4, a3, t1
  add a5, a4, t1
  add a6, a5, t1
  add a7, a6, t1

  # A branch on a divide, taken when the round is odd. The fall-through
  # loads start walks of the eight pages on the wrong path.
  andi t1, s4, 1
  li t2, 1
  div t1, t1, t2
  j 10f
10:
  bnez t1, 11f
  ld t3, 0(a0)
  ld t3, 0(a1)
  ld t3, 0(a2)
  ld t3, 0(a3)
  ld t3, 0(a4)
  ld t3, 0(a5)
  ld t3, 0(a6)
  ld t3, 0(a7)
11:
  # Move the eight pages to B and fence while those walks may be in flight
  slli a0, s4, 3
  VM_LEAF_ADDRESS(a0)
  sd s5, 0(a0)
  sd s5, 8(a0)
  sd s5, 16(a0)
  sd s5, 24(a0)
  sd s5, 32(a0)
  sd s5, 40(a0)
  sd s5, 48(a0)
  sd s5, 56(a0)
  sfence.vma

  # Every page reads B now
  ld t2, 0(s6)
  li s8, 0
12:
  slli t1, s8, 12
  add t1, t1, s7
  ld t3, 0(t1)
  bne t2, t3, fail
  addi s8, s8, 1
  li t1, PAGES_PER_ROUND
  bne s8, t1, 12b

  addi s4, s4, 1
  bne s4, s10, round
  ENC_PASS

fail:
  li a0, 1
  j enc_exit

  .data
  .align 12
page_a:
  .dword 0xaaaaaaaa00000001
  .align 12
page_b:
  .dword 0xbbbbbbbb00000002
  .align 12

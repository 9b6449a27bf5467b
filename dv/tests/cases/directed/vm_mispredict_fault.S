#include "enc_test.h"
#include "vm_tables.h"
#define ROUNDS 48
  .option norvc
  .text
  .globl main
main:
  VM_MAP_REGION

  # Page 0 stays invalid, page 1 has D clear, page 2 has A clear
  li a0, 1
  VM_LEAF_ADDRESS(a0)
  la a1, data
  VM_LEAF(a1, PTE_V | PTE_R | PTE_W | PTE_A)
  sd a1, 0(a0)
  li a0, 2
  VM_LEAF_ADDRESS(a0)
  la a1, data
  VM_LEAF(a1, PTE_V | PTE_R | PTE_W | PTE_D)
  sd a1, 0(a0)
  sfence.vma

  la s0, data
  li s1, VM_BASE
  li s2, VM_BASE + VM_PAGE
  li s5, VM_BASE + 2 * VM_PAGE
  li s3, 0x9e3779b97f4a7c15
  li s9, 0
  li s10, ROUNDS
  li s11, 0

loop:
  # Next random word (xorshift)
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0
  andi a6, s3, 1
  andi a7, s3, 2

  # Last-slot branch against its prediction while the load in slot 0 takes
  # a page fault at the end of a full walk
  j 20f
20:
  ld t2, 0(s1)
  addi s9, s9, 1
  bnez a6, 21f
  addi s9, s9, 5
21:
  ENC_CHECK(t6, 13, 1)
  li t6, 0

  # The same with A clear in the leaf
  j 22f
22:
  ld t2, 8(s5)
  addi s9, s9, 1
  bnez a7, 23f
  addi s9, s9, 7
23:
  ENC_CHECK(t6, 13, 2)
  li t6, 0

  # A store to a page with D clear in the group before the branch
  sd s9, 16(s2)
  j 24f
24:
  addi s9, s9, 1
  addi s9, s9, 1
  bnez a6, 25f
  addi s9, s9, 11
25:
  ENC_CHECK(t6, 15, 3)
  li t6, 0

  # The load address from a divide, so the branch resolves first and the
  # fault comes after the redirect
  li t0, 1
  div t3, s1, t0
  j 26f
26:
  ld t2, 0(t3)
  addi s9, s9, 1
  bnez a7, 27f
  addi s9, s9, 13
27:
  ENC_CHECK(t6, 13, 4)
  li t6, 0

  # A load from page 1 (D clear) still reads
  ld t2, 0(s2)
  ld t3, 0(s0)
  bne t2, t3, fail
  ENC_CHECK(t6, 0, 5)

  addi s11, s11, 1
  addi s10, s10, -1
  bnez s10, loop
  ENC_CHECK(s11, ROUNDS, 6)
  ENC_PASS

fail:
  li a0, 7
  j enc_exit

  .data
  .align 12
data:
  .dword 0x0123456789abcdef, 0x1122334455667788, 0, 0

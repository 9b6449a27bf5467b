#include "enc_test.h"
#include "vm_tables.h"
#define ROUNDS 16
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  VM_MAP_REGION

  # Page 2k holds the fence code, page 2k+1 the code after it, first X
  li s2, 0
  li s3, 2 * ROUNDS
1:
  mv a0, s2
  VM_LEAF_ADDRESS(a0)
  la a1, fence_page
  andi t1, s2, 1
  beqz t1, 2f
  la a1, x_page
2:
  VM_LEAF(a1, PTE_LEAF)
  sd a1, 0(a0)
  addi s2, s2, 1
  bne s2, s3, 1b
  sfence.vma

  li s4, 0
  la s5, y_page
  VM_LEAF(s5, PTE_LEAF)
  la s6, x_page
  VM_LEAF(s6, PTE_LEAF)

round:
  # The fence ends the even page, and fetch runs on into the odd page
  slli t1, s4, 13
  li s7, VM_BASE + VM_PAGE - 8
  add s7, s7, t1
  slli a2, s4, 1
  addi a2, a2, 1
  VM_LEAF_ADDRESS(a2)

  # Odd rounds run the old code first, so the ITLB holds the page
  andi t1, s4, 1
  beqz t1, 3f
  mv a1, s6
  jalr s7
  ENC_CHECK(a0, 1, 1)
3:
  # Remap the next page to Y and fence, then run into it
  mv a1, s5
  jalr s7
  ENC_CHECK(a0, 2, 2)

  addi s4, s4, 1
  li t1, ROUNDS
  bne s4, t1, round
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Physical code pages
  .align 12
fence_page:
  .skip VM_PAGE - 8
  sd a1, 0(a2)
  sfence.vma
x_page:
  li a0, 1
  ret
  .align 12
y_page:
  li a0, 2
  ret
  .align 12

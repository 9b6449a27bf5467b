#include "enc_test.h"
#include "vm_tables.h"
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  VM_MAP_REGION

  # Page 0 holds the code; page 1, where its last instruction ends, is
  # first invalid
  li a0, 0
  VM_LEAF_ADDRESS(a0)
  la a1, cross_page
  VM_LEAF(a1, PTE_V | PTE_R | PTE_X | PTE_A)
  sd a1, 0(a0)
  li s2, 1
  VM_LEAF_ADDRESS(s2)
  sfence.vma
  li s3, VM_BASE + VM_PAGE - 8

  li t6, 0
  li a0, 0
  jalr s3
  mv s4, t6
  mv s5, t5
  ENC_CHECK(s4, 12, 1)
  li t1, VM_BASE + VM_PAGE
  bne s5, t1, fail

  # Page 1 readable but not executable
  la a1, cross_page + VM_PAGE
  VM_LEAF(a1, PTE_V | PTE_R | PTE_A)
  sd a1, 0(s2)
  sfence.vma
  li t6, 0
  jalr s3
  mv s6, t6
  ENC_CHECK(s6, 12, 2)

  # Page 1 executable: the instruction runs
  la a1, cross_page + VM_PAGE
  VM_LEAF(a1, PTE_V | PTE_R | PTE_X | PTE_A)
  sd a1, 0(s2)
  sfence.vma
  li t6, 0
  jalr s3
  ENC_CHECK(t6, 0, 3)
  ENC_CHECK(a0, 6, 4)

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 5
  j enc_exit

  # Instruction page faults go back to ra with mtval in t5, anything else
  # steps over its instruction
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  li t5, 12
  bne t6, t5, 1f
  csrr t5, mtval
  csrw mepc, ra
  mret
1:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret

  # A 4-byte instruction at the last two bytes of the page
  .align 12
cross_page:
  .skip VM_PAGE - 8
  li a0, 5
  .option push
  .option rvc
  c.nop
  .option pop
  .byte 0x13, 0x05
  .byte 0x15, 0x00
  ret
  .align 12

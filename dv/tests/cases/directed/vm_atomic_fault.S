#include "enc_test.h"
#include "vm_tables.h"
#define IO_ERROR_BASE  0x20000000
#define MEM_ERROR_BASE 0x90000000
#define ROUNDS         4
  .option norvc
  .text
  .globl main
main:
  VM_MAP_REGION

  # Page 1 stays invalid, page 2 maps to the I/O region, page 3 to the
  # slave-error range of memory and page 4 to data
  li a0, 2
  VM_LEAF_ADDRESS(a0)
  li a1, IO_ERROR_BASE + 5 * VM_PAGE
  VM_LEAF(a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd a1, 0(a0)
  li a0, 3
  VM_LEAF_ADDRESS(a0)
  li a1, MEM_ERROR_BASE + 7 * VM_PAGE
  VM_LEAF(a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd a1, 0(a0)
  li a0, 4
  VM_LEAF_ADDRESS(a0)
  la a1, data
  VM_LEAF(a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd a1, 0(a0)
  sfence.vma

  li s1, VM_BASE + VM_PAGE + 0x80
  li s2, VM_BASE + 2 * VM_PAGE + 0x80
  li s3, VM_BASE + 3 * VM_PAGE + 0x80
  li s4, VM_BASE + 4 * VM_PAGE
  li s5, ROUNDS
  li s6, 3
  li s11, 0

loop:
  # Page faults: an AMO and an SC to the invalid page, the SC after an LR
  # of a good page
  li t6, 0
  amoadd.d a2, s6, (s1)
  csrr a3, stval
  ENC_CHECK(t6, 15, 1)
  li t6, 0
  amoswap.w.aq a2, s6, (s1)
  csrr a3, stval
  ENC_CHECK(t6, 15, 2)
  li t6, 0
  sc.d a2, s6, (s1)
  csrr a3, stval
  ENC_CHECK(t6, 15, 3)
  li t6, 0
  lr.d a4, (s4)
  sc.w.rl a2, s6, (s1)
  csrr a3, stval
  ENC_CHECK(t6, 15, 4)

  # Access faults in the I/O region, which takes no AMO or SC
  li t6, 0
  amoor.d a2, s6, (s2)
  csrr a3, stval
  ENC_CHECK(t6, 7, 5)
  li t6, 0
  sc.w a2, s6, (s2)
  csrr a3, stval
  ENC_CHECK(t6, 7, 6)

  # Access fault from the bus on the AMO's ownership fill
  li t6, 0
  amomax.w a2, s6, (s3)
  csrr a3, stval
  ENC_CHECK(t6, 7, 7)

  # The data page still works
  amoadd.d a2, s6, (s4)
  ld a5, 0(s4)

  addi s1, s1, 24
  addi s2, s2, 24
  addi s3, s3, 72
  addi s11, s11, 1
  addi s5, s5, -1
  bnez s5, loop
  ENC_CHECK(s11, ROUNDS, 8)
  ENC_PASS

  .data
  .align 12
data:
  .dword 5, 0, 0, 0

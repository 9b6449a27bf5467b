#include "enc_test.h"
#include "vm_tables.h"
#define IO_ERROR_BASE 0x20000000
#define ROUNDS        4
  .option norvc
  .text
  .globl main
main:
  VM_MAP_REGION

  # Page 1 maps to the decode-error range of the I/O region, so each access
  # there takes an access fault whose stval is the virtual address
  li a0, 1
  VM_LEAF_ADDRESS(a0)
  li a1, IO_ERROR_BASE + 3 * VM_PAGE
  VM_LEAF(a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd a1, 0(a0)
  sfence.vma

  li s1, VM_BASE + VM_PAGE + 0x40
  li s2, ROUNDS
  li s3, 0x5a5a1234
  li s11, 0

loop:
  # I/O loads of every size
  li t6, 0
  lb a2, 0(s1)
  csrr a3, stval
  ENC_CHECK(t6, 5, 1)
  li t6, 0
  lhu a2, 2(s1)
  csrr a3, stval
  ENC_CHECK(t6, 5, 2)
  li t6, 0
  lw a2, 12(s1)
  csrr a3, stval
  ENC_CHECK(t6, 5, 3)
  li t6, 0
  ld a2, 24(s1)
  csrr a3, stval
  ENC_CHECK(t6, 5, 4)

  # I/O stores of every size
  li t6, 0
  sb s3, 1(s1)
  csrr a4, stval
  ENC_CHECK(t6, 7, 5)
  li t6, 0
  sh s3, 6(s1)
  csrr a4, stval
  ENC_CHECK(t6, 7, 6)
  li t6, 0
  sw s3, 20(s1)
  csrr a4, stval
  ENC_CHECK(t6, 7, 7)
  li t6, 0
  sd s3, 32(s1)
  csrr a4, stval
  ENC_CHECK(t6, 7, 8)

  addi s1, s1, 64
  addi s11, s11, 1
  addi s2, s2, -1
  bnez s2, loop
  ENC_CHECK(s11, ROUNDS, 9)
  ENC_PASS

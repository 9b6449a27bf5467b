#include "enc_test.h"
#include "vm_tables.h"
#define WIDE_BASE   0x42000000
#define WIDE_GIGA   1
#define WIDE_MEGA   16
#define WIDE_PPN    (1 << 36)

// Leaf k of the 4 KiB table in t3 on physical page 2^48 + k pages
#define WIDE_LEAF(k, flags)                                   \
  li t2, ((WIDE_PPN + (k)) << PTE_PPN_SHIFT) | (flags);       \
  sd t2, 8 * (k)(t3)

// Trap cause in t6 and mtval in t5, reset before the access
#define EXPECT(cause, address, code) \
  ENC_CHECK(t6, cause, code)         \
  ENC_CHECK(t5, address, code + 100)

#define FETCH(page)                  \
  li t6, 0;                          \
  li t5, 0;                          \
  li s1, WIDE_BASE + (page) * VM_PAGE; \
  jalr ra, 0(s1)

#define LOAD(page)                   \
  li t6, 0;                          \
  li t5, 0;                          \
  li s1, WIDE_BASE + (page) * VM_PAGE + 8; \
  ld a0, 0(s1)

#define STORE(page)                  \
  li t6, 0;                          \
  li t5, 0;                          \
  li s1, WIDE_BASE + (page) * VM_PAGE + 16; \
  sd s1, 0(s1)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # The 1 GiB region of WIDE_BASE through spare page 0 (2 MiB table) and
  # spare page 1 (4 KiB table), whose leaves all point above 48 bits
  la t0, enc_pt_giga
  la t1, enc_pt_spare
  srli t2, t1, 2
  ori t2, t2, PTE_V
  sd t2, 8 * WIDE_GIGA(t0)
  li t3, VM_PAGE
  add t3, t1, t3
  srli t2, t3, 2
  ori t2, t2, PTE_V
  sd t2, 8 * WIDE_MEGA(t1)
  WIDE_LEAF(0, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  WIDE_LEAF(1, PTE_V | PTE_R | PTE_A | PTE_D)
  WIDE_LEAF(2, PTE_V | PTE_X | PTE_A)
  WIDE_LEAF(3, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
  sfence.vma

  # Refused by the leaf: page faults, ahead of the access fault of the
  # physical address
  FETCH(0)
  EXPECT(12, WIDE_BASE, 1)
  STORE(1)
  EXPECT(15, WIDE_BASE + VM_PAGE + 16, 2)
  LOAD(2)
  EXPECT(13, WIDE_BASE + 2 * VM_PAGE + 8, 3)
  FETCH(1)
  EXPECT(12, WIDE_BASE + VM_PAGE, 4)
  STORE(2)
  EXPECT(15, WIDE_BASE + 2 * VM_PAGE + 16, 5)

  # Allowed by the leaf: access faults
  LOAD(0)
  EXPECT(5, WIDE_BASE + 8, 6)
  STORE(0)
  EXPECT(7, WIDE_BASE + 16, 7)
  LOAD(1)
  EXPECT(5, WIDE_BASE + VM_PAGE + 8, 8)
  FETCH(2)
  EXPECT(1, WIDE_BASE + 2 * VM_PAGE, 9)
  FETCH(3)
  EXPECT(1, WIDE_BASE + 3 * VM_PAGE, 10)
  LOAD(3)
  EXPECT(5, WIDE_BASE + 3 * VM_PAGE + 8, 11)
  STORE(3)
  EXPECT(7, WIDE_BASE + 3 * VM_PAGE + 16, 12)

  # The same again with the translations cached
  FETCH(0)
  EXPECT(12, WIDE_BASE, 13)
  STORE(1)
  EXPECT(15, WIDE_BASE + VM_PAGE + 16, 14)
  LOAD(2)
  EXPECT(13, WIDE_BASE + 2 * VM_PAGE + 8, 15)

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Fetch faults go back to ra, anything else steps over its instruction.
  # Cause in t6 and mtval in t5.
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  csrr t5, mtval
  csrw mscratch, t4
  li t4, 1
  beq t6, t4, 1f
  li t4, 12
  beq t6, t4, 1f
  csrr t4, mepc
  addi t4, t4, 4
  csrw mepc, t4
  csrr t4, mscratch
  mret
1:
  csrw mepc, ra
  csrr t4, mscratch
  mret

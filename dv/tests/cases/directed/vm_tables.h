#ifndef VM_TABLES_H
#define VM_TABLES_H

// The 2 MiB at VM_BASE, unmapped by start-up code, are mapped in 4 KiB
// pages through two spare tables: spare page 0 becomes the 2 MiB table of
// the 1 GiB region and spare page 1 the 4 KiB table.
#define VM_BASE      0x100000000
#define VM_GIGA_SLOT 4
#define VM_PAGE      4096

// Points the region at the spare tables and clears its 4 KiB table.
// Uses t0 to t3.
#define VM_MAP_REGION                  \
  la t0, enc_pt_giga;                  \
  la t1, enc_pt_spare;                 \
  srli t2, t1, 2;                      \
  ori t2, t2, PTE_V;                   \
  sd t2, 8 * VM_GIGA_SLOT(t0);         \
  li t3, VM_PAGE;                      \
  add t3, t1, t3;                      \
  srli t2, t3, 2;                      \
  ori t2, t2, PTE_V;                   \
  sd t2, 0(t1);                        \
  li t0, 512;                          \
101:                                   \
  sd zero, 0(t3);                      \
  addi t3, t3, 8;                      \
  addi t0, t0, -1;                     \
  bnez t0, 101b;                       \
  sfence.vma

// Address of the 4 KiB leaf of page number reg, in reg. Uses t0.
#define VM_LEAF_ADDRESS(reg)           \
  slli reg, reg, 3;                    \
  la t0, enc_pt_spare + VM_PAGE;       \
  add reg, reg, t0

// Leaf value for the 4 KiB page at physical address reg with flags, in reg
#define VM_LEAF(reg, flags)            \
  srli reg, reg, 2;                    \
  ori reg, reg, flags

#endif

#ifndef H_TABLES_H
#define H_TABLES_H

#include "enc_test.h"

#define HSTATUS_GVA        0x40
#define HSTATUS_HU         0x200
#define HSTATUS_TRAP_BITS  (HSTATUS_GVA | HSTATUS_SPV | HSTATUS_SPVP)

// Modes entered from M through MRET
#define H_MODE_HS          MSTATUS_MPP_S
#define H_MODE_VS          (MSTATUS_MPP_S | MSTATUS_MPV)
#define H_MODE_VU          MSTATUS_MPV

// Translation modes and field positions of vsatp and hgatp
#define H_ATP_SV39         8
#define H_ATP_SV48         9
#define H_ATP_MODE_SHIFT   60
#define H_ATP_ID_SHIFT     44

// Causes
#define CAUSE_LOAD_PAGE    13
#define CAUSE_STORE_PAGE   15
#define CAUSE_FETCH_GUEST  20
#define CAUSE_LOAD_GUEST   21
#define CAUSE_VIRT_INSTR   22
#define CAUSE_STORE_GUEST  23
#define H_GUEST_FAULTS     ((1 << 20) | (1 << 21) | (1 << 23))
#define H_PAGE_FAULTS      ((1 << 12) | (1 << 13) | (1 << 15))

// htinst and mtinst on a fault of a VS-stage PTE read
#define H_PTE_READ_INST    0x3000

// Leaf flags: G-stage leaves need U, guest kernel leaves have none
#define H_G_LEAF           (PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D)
#define H_VS_LEAF          (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

// Guest physical regions with 4 KiB G-stage pages. The G-stage root maps
// 0x8000_0000 to 0xBFFF_FFFF onto the same physical addresses with one
// 1 GiB leaf, and 0x1_0000_0000 through h_gmega, whose entries 0 and 1 point
// at the 4 KiB tables h_gpage and h_gpage + 4096.
#define H_GPA_PAGES        0x100000000
#define H_GPA_PAGES_HIGH   0x100200000

// Guest virtual region with 4 KiB VS-stage pages in h_vpage
#define H_VA_PAGES         0x100000000

// Trap record at s10: cause, tval, htval or mtval2, htinst or mtinst, and
// the hstatus bits GVA, SPV and SPVP, or the mstatus bits GVA and MPV
// shifted down to bits 0 and 1
#define REC_CAUSE          0
#define REC_TVAL           8
#define REC_GPA            16
#define REC_INST           24
#define REC_STATUS         32

#ifdef __ASSEMBLER__

  .option arch, +h

// Enter a mode at a label. The guest comes back to the next line by ECALL.
#define H_ENTER(mode, label)    \
  la t0, 1f;                    \
  la t1, h_return;              \
  sd t0, 0(t1);                 \
  li t0, MSTATUS_MPP | MSTATUS_MPV; \
  csrc mstatus, t0;             \
  li t0, mode;                  \
  csrs mstatus, t0;             \
  la t0, label;                 \
  csrw mepc, t0;                \
  mret;                         \
1:

// Run one access that may trap. Either handler resumes after it.
#define H_TRY(...) \
  la s11, 1f;       \
  __VA_ARGS__;      \
1:

#define H_CLEAR            \
  sd zero, REC_CAUSE(s10); \
  sd zero, REC_TVAL(s10);  \
  sd zero, REC_GPA(s10);   \
  sd zero, REC_INST(s10);  \
  sd zero, REC_STATUS(s10)

#define H_EXPECT(field, value, code) \
  ld t0, field(s10);                 \
  ENC_CHECK(t0, value, code)

// Table entries. Use t0 and t1.
#define H_NEXT(table, index, next) \
  la t0, next;                     \
  srli t0, t0, 2;                  \
  ori t0, t0, PTE_V;               \
  la t1, table + 8 * (index);      \
  sd t0, 0(t1)

#define H_LEAF(table, index, target, flags) \
  li t0, target;                            \
  srli t0, t0, 2;                           \
  ori t0, t0, flags;                        \
  la t1, table + 8 * (index);               \
  sd t0, 0(t1)

#define H_LEAF_AT(table, index, label, flags) \
  la t0, label;                               \
  srli t0, t0, 2;                             \
  ori t0, t0, flags;                          \
  la t1, table + 8 * (index);                 \
  sd t0, 0(t1)

// vsatp and hgatp. Use t0 and t1.
#define H_ATP_VALUE(mode, id, root)                     \
  la t0, root;                                          \
  srli t0, t0, 12;                                      \
  li t1, ((mode) << H_ATP_MODE_SHIFT) | ((id) << H_ATP_ID_SHIFT); \
  or t0, t0, t1

#define H_VSATP(mode, asid, root) \
  H_ATP_VALUE(mode, asid, root);  \
  csrw vsatp, t0

#define H_HGATP(mode, vmid, root) \
  H_ATP_VALUE(mode, vmid, root);  \
  csrw hgatp, t0

  .option push
  .option norvc
  .text

  # Shared set-up, called from main in M mode
  # PMP entry 0 opens every address to the lower modes. The G stage maps
  # the image region one to one and the guest physical page regions through
  # 4 KiB tables. The VS stage maps the image region one to one with a
  # 1 GiB kernel leaf and H_VA_PAGES through 4 KiB tables. Both stages start
  # off; the programs pick their modes.
  .globl h_setup
h_setup:
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  la s10, h_record
  la t0, h_hs_trap
  csrw stvec, t0
  csrw medeleg, zero
  csrw hedeleg, zero

  # G stage
  H_LEAF(h_groot, 2, 0x80000000, H_G_LEAF)
  H_NEXT(h_groot, 4, h_gmega)
  H_NEXT(h_gmega, 0, h_gpage)
  H_NEXT(h_gmega, 1, h_gpage + 4096)
  H_NEXT(h_groot48, 0, h_groot)

  # VS stage
  H_LEAF(h_vroot, 2, 0x80000000, H_VS_LEAF)
  H_NEXT(h_vroot, 4, h_vmega)
  H_NEXT(h_vmega, 0, h_vpage)
  H_NEXT(h_vroot48, 0, h_vroot)

  csrw vsatp, zero
  csrw hgatp, zero
  hfence.gvma
  hfence.vvma
  ret

  # Machine handler
  # ECALL from any mode returns to M at the line after H_ENTER. Any other
  # trap is recorded and resumes at s11 in the mode it came from.
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  addi t5, t6, -8
  sltiu t5, t5, 4
  beqz t5, 1f
  li t5, MSTATUS_MPP
  csrs mstatus, t5
  li t5, MSTATUS_MPV
  csrc mstatus, t5
  ld t5, h_return
  csrw mepc, t5
  mret
1:
  sd t6, REC_CAUSE(s10)
  csrr t5, mtval
  sd t5, REC_TVAL(s10)
  csrr t5, mtval2
  sd t5, REC_GPA(s10)
  csrr t5, mtinst
  sd t5, REC_INST(s10)
  csrr t5, mstatus
  srli t5, t5, 38
  andi t5, t5, 3
  sd t5, REC_STATUS(s10)
  csrw mepc, s11
  mret

  # Supervisor handler of HS mode
  .align 2
  .globl h_hs_trap
h_hs_trap:
  csrr t6, scause
  sd t6, REC_CAUSE(s10)
  csrr t5, stval
  sd t5, REC_TVAL(s10)
  csrr t5, htval
  sd t5, REC_GPA(s10)
  csrr t5, htinst
  sd t5, REC_INST(s10)
  csrr t5, hstatus
  andi t5, t5, HSTATUS_TRAP_BITS
  sd t5, REC_STATUS(s10)
  csrw sepc, s11
  sret

  .option pop

  .data
  .align 3
h_return:
  .dword 0
h_record:
  .dword 0, 0, 0, 0, 0

  # Tables and pages, zero at the start
  .bss
  .align 14
  .globl h_groot, h_groot48, h_gmega, h_gpage, h_vroot, h_vroot48, h_vmega, h_vpage
  .globl h_pages
h_groot:
  .skip 16384
h_groot48:
  .skip 16384
h_gmega:
  .skip 4096
h_gpage:
  .skip 4096 * 2
h_vroot:
  .skip 4096
h_vroot48:
  .skip 4096
h_vmega:
  .skip 4096
h_vpage:
  .skip 4096
h_pages:
  .skip 4096 * 16

  .text

#endif
#endif

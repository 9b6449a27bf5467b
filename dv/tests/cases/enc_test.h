#ifndef ENC_TEST_H
#define ENC_TEST_H

#define CSR_MDISPCTL       0x7c0
#define MSTATUS_FS_INITIAL 0x2000
#define MSTATUS_MPIE       0x80
#define MSTATUS_MPP        0x1800
#define MSTATUS_MPP_S      0x800
#define MSTATUS_SUM        0x40000
#define MSTATUS_MXR        0x80000
#define MSTATUS_MPRV       0x20000
#define MSTATUS_MPV        0x8000000000
#define MSTATUS_SPP        0x100
#define HSTATUS_SPVP       0x100
#define HSTATUS_SPV        0x80
#define CSR_MTINST         0x34a
#define CSR_MTVAL2         0x34b

// Run mode in enc_run_mode: zero for M mode, else the drop bit, the guest
// bit, the target privilege in bits 1:0, the satp or vsatp MODE in bits
// 63:60 and, for guests, the hgatp MODE in bits 59:56
#define ENC_RUN_DROP        0x100
#define ENC_RUN_VIRT        0x200
#define ENC_RUN_PRIV_MASK   0x3
#define ENC_RUN_SATP_SHIFT  60
#define ENC_RUN_HGATP_SHIFT 56
#define SATP_MODE_SV39      8
#define SATP_MODE_SV48      9
#define SATP_ASID_SHIFT     44
#define HGATP_MODE_SV39X4   8
#define HGATP_MODE_SV48X4   9
#define HGATP_VMID_SHIFT    44
#define ENC_RUN_ASID        1
#define ENC_RUN_VMID        1

// Page-table entry bits
#define PTE_V              0x001
#define PTE_R              0x002
#define PTE_W              0x004
#define PTE_X              0x008
#define PTE_U              0x010
#define PTE_G              0x020
#define PTE_A              0x040
#define PTE_D              0x080
#define PTE_PPN_SHIFT      10
#define PTE_LEAF           (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

// Exceptions the supervisor handler takes in S and U runs. Guest runs also
// send the environment call from VS, the guest-page faults and the virtual
// instruction to HS, and the rest on to VS. The virtual instruction goes to
// HS in every guest run, also with the program's own machine handler.
#define ENC_MEDELEG        0xb3fe
#define ENC_MEDELEG_HS     0xf00400
#define ENC_MEDELEG_VIRT   0x400000
#define ENC_HEDELEG        0xb1fe

// Timer compare register of hart 0 in the reference's CLINT
#define ENC_CLINT_MTIMECMP 0x2004000

// Supervisor 4 KiB pages mapped from enc_boot_base, and spare table pages
#define ENC_SUPER_PAGES    16
#define ENC_SPARE_PAGES    8

#ifdef __ASSEMBLER__

// Measurement window seen by the testbench
#define ENC_MARK(name) .globl enc_mark_##name; enc_mark_##name:

// Stop with a failure code when two registers differ
#define ENC_CHECK(reg, expected, code) \
  li t4, expected;                     \
  beq reg, t4, 1f;                     \
  li a0, code;                         \
  j enc_exit;                          \
1:

#define ENC_PASS \
  li a0, 0;      \
  j enc_exit

#else

void enc_exit(long code) __attribute__((noreturn));

#endif
#endif

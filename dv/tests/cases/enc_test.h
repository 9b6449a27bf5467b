#ifndef ENC_TEST_H
#define ENC_TEST_H

#define CSR_MDISPCTL       0x7c0
#define MSTATUS_FS_INITIAL 0x2000
#define MSTATUS_MPIE       0x80
#define MSTATUS_MPP        0x1800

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

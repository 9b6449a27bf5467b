#include "enc_test.h"
#define MIP_SSIP   0x002
#define MIP_STIP   0x020
#define MIP_SEIP   0x200
#define MIP_S_ALL  (MIP_SSIP | MIP_STIP | MIP_SEIP)
#define MSTATUS_IE 0xa
// Loop rounds after a store to enc_irq_ctl, more cycles than the drain bound
#define SETTLE     600

// Raise the line of bit, run a CSR write of mip or sip that leaves every
// bit as it is, lower the line, and expect mip and sip to read zero
#define LATCH(bit, code, op, csr, source) \
  li a0, bit;                             \
  call set_lines;                         \
  li t2, 0;                               \
  op zero, csr, source;                   \
  li a0, 0;                               \
  call set_lines;                         \
  csrr a0, mip;                           \
  ENC_CHECK(a0, 0, code)                  \
  csrr a0, sip;                           \
  ENC_CHECK(a0, 0, code + 100)

// The first case only reads, so it checks that the line drops again
#define LATCH_ALL(bit, code)                  \
  LATCH(bit, code, csrrs, mip, zero)          \
  LATCH(bit, code + 1, csrrc, mip, t2)        \
  LATCH(bit, code + 2, csrrs, mip, t2)        \
  LATCH(bit, code + 3, csrrsi, mip, 0)        \
  LATCH(bit, code + 4, csrrci, mip, 0x10)     \
  LATCH(bit, code + 5, csrrc, sip, t2)        \
  LATCH(bit, code + 6, csrrs, sip, t2)        \
  LATCH(bit, code + 7, csrrsi, sip, 0)        \
  LATCH(bit, code + 8, csrrci, sip, 0x10)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # Interrupts stay off; the supervisor ones are delegated so sip shows them
  csrci mstatus, MSTATUS_IE
  csrw mie, zero
  li t0, MIP_S_ALL
  csrw mideleg, t0

  LATCH_ALL(MIP_SEIP, 1)
  LATCH_ALL(MIP_STIP, 11)
  LATCH_ALL(MIP_SSIP, 21)

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Drive the lines to a0 and wait until the testbench has seen the store
set_lines:
  la t0, enc_irq_ctl
  sd a0, 0(t0)
  fence
  li t0, SETTLE
1:
  addi t0, t0, -1
  bnez t0, 1b
  ret

  .data
  .align 3
  .globl enc_irq_ctl
enc_irq_ctl:
  .dword 0

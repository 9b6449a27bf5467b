#include "enc_test.h"
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  # Cacheable load with SLVERR, I/O load with DECERR
  li s0, 0x90000000
  ld a1, 0(s0)
  mv a2, t6
  li s1, 0x20000000
  lw a3, 0(s1)
  mv a4, t6
  # Fetch with an error: the handler returns through ra
  jalr s0
  mv a5, t6
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Instruction access faults resume at ra, everything else steps over
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  li t5, 1
  bne t6, t5, 1f
  csrw mepc, ra
  mret
1:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret

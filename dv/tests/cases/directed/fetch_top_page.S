#include "enc_test.h"

// Jump to a target in the last page of the address space. Bare M mode
// has no memory there, so each jump takes an instruction access fault at
// the target: cause in t6, mtval in t5, mepc in mscratch.
#define JUMP_TOP(offset, code)       \
  li t6, 0;                          \
  li t5, 0;                          \
  li a5, offset;                     \
  jalr ra, 0(a5);                    \
  ENC_CHECK(t6, 1, code)             \
  ENC_CHECK(t5, offset, code + 100)  \
  csrr a4, mscratch;                 \
  ENC_CHECK(a4, offset, code + 200)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s2, 2
1:
  JUMP_TOP(-2, 1)
  JUMP_TOP(-4, 2)
  JUMP_TOP(-16, 3)
  JUMP_TOP(-32, 4)
  JUMP_TOP(-34, 5)
  JUMP_TOP(-64, 6)
  addi s2, s2, -1
  bnez s2, 1b
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Fetch faults go back to ra, anything else steps over its instruction
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  csrr t5, mepc
  csrw mscratch, t5
  li t5, 1
  beq t6, t5, 1f
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  csrr t5, mtval
  mret
1:
  csrw mepc, ra
  csrr t5, mtval
  mret

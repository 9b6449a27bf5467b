#include "enc_test.h"
#define PMP_NAPOT          0x18
#define PMP_RW             0x03
#define PMP_X              0x04
#define REGION_OFFSET      0x800
#define REGION_BYTES       0x80
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_USER_ECALL   8
#define OP_EXEC_ON         1
#define OP_EXEC_OFF        2
#define OP_GOTO            3
#define ROUNDS             8
#define TRAIN              4
#define TRIES              4
#define REFUSED_CALLS      2
#define EDGE_ADDS          14
#define REGION_ADDS        3
  .option norvc
  .text

  # Entry 0 covers the region, readable and writable but not executable.
  # Entry 15, set by the start-up code, passes everything else.
  .globl enc_machine_init
enc_machine_init:
  la t0, region
  srli t0, t0, 2
  ori t0, t0, REGION_BYTES / 8 - 1
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_RW
  csrw pmpcfg0, t0
  ret

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, ROUNDS
  li s2, 0
  li s4, 0
  la s7, edge_done

round:
  # Cold line below the region
  # The line is entered by an MRET, so no BTB entry hints it ahead of the
  # demand miss. That miss names the region's first line as next line.
  fence.i
  la a6, edge
  li a7, OP_GOTO
  ecall
edge_done:

  # Training with execute allowed
  li a7, OP_EXEC_ON
  ecall
  li s1, 0
  li s3, TRAIN
train:
  jal test_branch
  jal region_entry
  addi s3, s3, -1
  bnez s3, train

  # Execute refused
  # The branch is still predicted taken into the region for a few calls
  # and falls through. The call is predicted and taken, and its target
  # takes an access fault that returns to the caller.
  li a7, OP_EXEC_OFF
  ecall
  li s1, 1
  li s3, TRIES
try:
  li t6, 0
  jal test_branch
  bnez t6, fail
  addi s3, s3, -1
  bnez s3, try
  li s3, REFUSED_CALLS
refused:
  li t6, 0
  jal region_entry
  li t4, CAUSE_FETCH_ACCESS
  bne t6, t4, fail
  la t4, region_entry
  bne t5, t4, fail
  addi s3, s3, -1
  bnez s3, refused

  addi s0, s0, -1
  bnez s0, round

  # Totals
  ENC_CHECK(s4, ROUNDS * EDGE_ADDS, 2)
  ENC_CHECK(s2, ROUNDS * TRAIN * 2 * REGION_ADDS, 3)
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 1
  j enc_exit

  # Machine handler
  # Nothing is delegated. A fetch access fault returns to ra with mtval in
  # t5. An ECALL from S or U runs the operation in a7 and resumes after
  # it, or at a6 for OP_GOTO. The PMP writes are followed by SFENCE.VMA, as
  # the privileged architecture asks of software.
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t6, mcause
  li t5, CAUSE_FETCH_ACCESS
  beq t6, t5, fetch_refused
  addi t5, t6, -CAUSE_USER_ECALL
  sltiu t5, t5, 2
  beqz t5, unexpected
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  li t5, OP_EXEC_ON
  beq a7, t5, exec_on
  li t5, OP_EXEC_OFF
  beq a7, t5, exec_off
  li t5, OP_GOTO
  bne a7, t5, unexpected
  csrw mepc, a6
  mret
exec_on:
  li t5, PMP_NAPOT | PMP_RW | PMP_X
  j pmp_write
exec_off:
  li t5, PMP_NAPOT | PMP_RW
pmp_write:
  csrw pmpcfg0, t5
  sfence.vma
  mret
fetch_refused:
  csrr t5, mtval
  csrw mepc, ra
  mret
unexpected:
  li a0, 4
  j enc_exit

  # CODE PAGE
  # The branch and the cold line share a 4 KiB page with the region, so
  # the ITLB entry that fetch used also translates the prefetch. The
  # offsets are fixed, so the linker must not relax this page.
  .section .text.pmp_page, "ax", @progbits
  .option norelax
  .balign 4096
test_branch:
  # Sixteen taken branches fill the global history, so the branch below
  # meets the same history in training and in the tries. With the history
  # of each phase apart, the pattern table learns the tries as not taken
  # and no hint goes into the region.
  .rept 16
  beq zero, zero, .+4
  .endr
  beqz s1, region_entry
back:
  ret

  .org REGION_OFFSET - 64
edge:
  .rept EDGE_ADDS
  addi s4, s4, 1
  .endr
  mv a6, s7
  ecall

  .org REGION_OFFSET
region:
  .rept 16
  unimp
  .endr
region_entry:
  .rept REGION_ADDS
  addi s2, s2, 1
  .endr
  j back
  .org REGION_OFFSET + REGION_BYTES

#define CSR_MBUSERR    0x7c1
#define MIE_BUS        0x10000
#define BUS_RECORD     0x8000000000000000
#define CAUSE_BUS      0x8000000000000010
#define CAUSE_STORE    7
#define SERVICE_ARM    1
#define SERVICE_CHECK  2

  # The reference has no bus error record and never sees the L2's error, so
  # the test and the machine handler sit in one free region. The handler
  # keeps what the core reports in s5, s8 and s10 and checks it on an
  # environment call. The record's CSR traps on the reference, which marks
  # that run in s9 and skips every check there.

  # Machine handler: s10 takes mcause, s8 the record or mtval, s5 the
  # record after clearing it or the faulting PC
  .align 2
  .globl enc_trap_entry
enc_trap_entry:
  csrr t0, mcause
  bltz t0, store_error_interrupt
  li t1, 2
  beq t0, t1, store_error_illegal
  li t1, CAUSE_STORE
  beq t0, t1, store_error_fault
  li t1, 9
  beq t0, t1, store_error_call
  li t1, 11
  beq t0, t1, store_error_call
  j store_error_unexpected

store_error_call:
  csrr s7, mepc
  csrr s6, mstatus
  li t1, SERVICE_ARM
  beq a7, t1, store_error_arm
  li t1, SERVICE_CHECK
  beq a7, t1, store_error_check
  j store_error_unexpected

  # Arm: clear the record, enable the bus error interrupt and MIE
store_error_arm:
  li s9, 0
  li s10, 0
  li s8, 0
  li s5, 0
store_error_probe:
  csrr t2, CSR_MBUSERR
  bnez s9, 1f
  csrw CSR_MBUSERR, zero
1:
  li t1, MIE_BUS
  csrs mie, t1
  li t1, MSTATUS_MPIE
  or s6, s6, t1
  j store_error_return

  # Check: s10 against a1, s8 against a2, s5 against a3, and the record
  # clear. a0 returns zero or the number of the first check that failed,
  # and the interrupt is disabled again.
store_error_check:
  li t1, MIE_BUS
  csrc mie, t1
  li t1, MSTATUS_MPIE
  not t1, t1
  and s6, s6, t1
  li a0, 0
  bnez s9, store_error_return
  li a0, 1
  bne s10, a1, store_error_return
  li a0, 2
  bne s8, a2, store_error_return
  li a0, 3
  bne s5, a3, store_error_return
  li a0, 4
  csrr t2, CSR_MBUSERR
  bnez t2, store_error_return
  li a0, 0

store_error_return:
  csrw mstatus, s6
  addi s7, s7, 4
  csrw mepc, s7
  mret

  # The record's CSR is illegal on the reference. The core's marchid reads
  # zero and the reference's does not, so a core that traps here fails.
store_error_illegal:
  csrr t1, mepc
  la t2, store_error_probe
  bne t1, t2, store_error_unexpected
  csrr t2, marchid
  beqz t2, store_error_unexpected
  li s9, 1
  addi t1, t1, 4
  csrw mepc, t1
  mret

  # Bus error interrupt: read the record and clear it
store_error_interrupt:
  li t1, CAUSE_BUS
  bne t0, t1, store_error_unexpected
  mv s10, t0
  csrr s8, CSR_MBUSERR
  csrw CSR_MBUSERR, zero
  csrr s5, CSR_MBUSERR
  mret

  # Precise store access fault: skip the store
store_error_fault:
  mv s10, t0
  csrr s8, mtval
  csrr s5, mepc
  addi t1, s5, 4
  csrw mepc, t1
  mret

  # Registers the region writes, cleared after it
#define STORE_ERROR_CLEAR \
  li t0, 0;               \
  li t1, 0;               \
  li t2, 0;               \
  li s2, 0;               \
  li s3, 0;               \
  li s4, 0;               \
  li s5, 0;               \
  li s6, 0;               \
  li s7, 0;               \
  li s8, 0;               \
  li s9, 0;               \
  li s10, 0;              \
  li a0, 0;               \
  li a1, 0;               \
  li a2, 0;               \
  li a3, 0;               \
  li a7, 0

#include "h_tables.h"
#define VA_TOP        0x180000018
#define VA_TOP_GPA    0x140000000
#define VA_LOW        0x1c0602020
#define VA_LOW_GPA    0x140005010
#define STATUS_M_VS   3
#define STATUS_M_HS   1
#define STATUS_HS_VS  (HSTATUS_GVA | HSTATUS_SPV | HSTATUS_SPVP)
#define STATUS_HS_HS  (HSTATUS_GVA | HSTATUS_SPVP)
#define RECORD        40

// One record of a guest-page fault met on a VS-stage PTE read
#define CHECK_RECORD(index, cause, va, gpa, status, code) \
  addi s10, s9, (index) * RECORD;                         \
  H_EXPECT(REC_CAUSE, cause, code);                       \
  H_EXPECT(REC_TVAL, va, code + 1);                       \
  H_EXPECT(REC_GPA, (gpa) >> 2, code + 2);                \
  H_EXPECT(REC_INST, H_PTE_READ_INST, code + 3);          \
  ld t0, REC_STATUS(s10);                                 \
  bne t0, status, fail

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # VS-stage tables in guest physical pages without a G-stage leaf
  # VA_TOP has its level-1 table at the start of the empty G-stage 1 GiB
  # slot 5. VA_LOW goes through a level-1 table in h_pages to a level-0
  # table inside that slot.
  H_LEAF(h_vroot, 6, VA_TOP_GPA, PTE_V)
  H_NEXT(h_vroot, 7, h_pages)
  H_LEAF(h_pages, 3, VA_LOW_GPA & ~0xfff, PTE_V)
  H_HGATP(H_ATP_SV39, 1, h_groot)
  H_VSATP(H_ATP_SV39, 0, h_vroot)
  hfence.gvma
  hfence.vvma
  li t0, HSTATUS_SPVP
  csrs hstatus, t0

  # Round 0 takes the faults in M, round 1 in HS
  la s9, records
  li s5, 0
round:
  mv s10, s9
  H_ENTER(H_MODE_VS, guest)
  li s6, STATUS_M_VS
  li s7, STATUS_M_HS
  beqz s5, 1f
  li s6, STATUS_HS_VS
  li s7, STATUS_HS_HS
1:
  CHECK_RECORD(0, CAUSE_LOAD_GUEST, VA_TOP, VA_TOP_GPA, s6, 10)
  CHECK_RECORD(1, CAUSE_STORE_GUEST, VA_TOP, VA_TOP_GPA, s6, 20)
  CHECK_RECORD(2, CAUSE_FETCH_GUEST, VA_TOP, VA_TOP_GPA, s6, 30)
  CHECK_RECORD(3, CAUSE_LOAD_GUEST, VA_LOW, VA_LOW_GPA, s6, 40)
  CHECK_RECORD(4, CAUSE_STORE_GUEST, VA_LOW, VA_LOW_GPA, s6, 50)
  CHECK_RECORD(5, CAUSE_FETCH_GUEST, VA_LOW, VA_LOW_GPA, s6, 60)

  # HLV and HSV from HS meet the same faults
  mv s10, s9
  H_ENTER(H_MODE_HS, host)
  CHECK_RECORD(0, CAUSE_LOAD_GUEST, VA_TOP, VA_TOP_GPA, s7, 70)
  CHECK_RECORD(1, CAUSE_STORE_GUEST, VA_LOW, VA_LOW_GPA, s7, 80)
  CHECK_RECORD(2, CAUSE_LOAD_GUEST, VA_LOW, VA_LOW_GPA, s7, 90)

  li t0, H_GUEST_FAULTS
  csrw medeleg, t0
  addi s5, s5, 1
  li t0, 2
  bne s5, t0, round

  csrw medeleg, zero
  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 1
  j enc_exit

  # Guest kernel: load, store and fetch at both addresses
guest:
  li a1, VA_TOP
  H_TRY(ld a0, 0(a1))
  addi s10, s10, RECORD
  H_TRY(sd a0, 0(a1))
  addi s10, s10, RECORD
  H_TRY(jr a1)
  addi s10, s10, RECORD
  li a1, VA_LOW
  H_TRY(lw a0, 0(a1))
  addi s10, s10, RECORD
  H_TRY(sw a0, 0(a1))
  addi s10, s10, RECORD
  H_TRY(jr a1)
  ecall

  # Hypervisor: guest accesses by HLV, HLVX and HSV
host:
  li a1, VA_TOP
  H_TRY(hlv.d a0, (a1))
  addi s10, s10, RECORD
  li a1, VA_LOW
  H_TRY(hsv.w a0, (a1))
  addi s10, s10, RECORD
  H_TRY(hlvx.wu a0, (a1))
  ecall

  .data
  .align 3
records:
  .skip RECORD * 6

#include "h_tables.h"
#define VA(page)      (H_VA_PAGES + 0x1000 * (page))
#define GPA(page)     (H_GPA_PAGES + 0x1000 * (page))
#define MARK(page)    (0xfedcba98a5a50000 + (page))
#define VS_EXEC       (PTE_V | PTE_X | PTE_A)
#define VS_READ       (PTE_V | PTE_R | PTE_A)
#define VS_USER_EXEC  (PTE_V | PTE_X | PTE_U | PTE_A)
#define G_EXEC        (PTE_V | PTE_X | PTE_U | PTE_A)
#define G_READ        (PTE_V | PTE_R | PTE_U | PTE_A)
#define MSTATUS_MXR_BIT 0x80000
#define CAUSE_ILLEGAL 2

// An access that must complete with a value
#define EXPECT_VALUE(reg, value, code) \
  H_EXPECT(REC_CAUSE, 0, code);        \
  ENC_CHECK(reg, value, code + 1)

// An access that must fault with a guest virtual address in tval
#define EXPECT_FAULT(cause, va, gpa, code) \
  H_EXPECT(REC_CAUSE, cause, code);        \
  H_EXPECT(REC_TVAL, va, code + 1);        \
  H_EXPECT(REC_GPA, (gpa) >> 2, code + 2); \
  H_EXPECT(REC_INST, 0, code + 3);         \
  H_EXPECT(REC_STATUS, 1, code + 4);       \
  H_CLEAR

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # Guest pages
  # 0: VS execute-only over a full G leaf
  # 1: full VS leaf over a G execute-only leaf
  # 2: VS read-only over a full G leaf
  # 3: full VS leaf over a G read-only leaf
  # 4: VS user execute-only over a full G leaf
  H_LEAF(h_vpage, 0, GPA(0), VS_EXEC)
  H_LEAF(h_vpage, 1, GPA(1), H_VS_LEAF)
  H_LEAF(h_vpage, 2, GPA(2), VS_READ)
  H_LEAF(h_vpage, 3, GPA(3), H_VS_LEAF)
  H_LEAF(h_vpage, 4, GPA(4), VS_USER_EXEC)
  H_LEAF_AT(h_gpage, 0, h_pages, H_G_LEAF)
  H_LEAF_AT(h_gpage, 1, h_pages + 0x1000, G_EXEC)
  H_LEAF_AT(h_gpage, 2, h_pages + 0x2000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 3, h_pages + 0x3000, G_READ)
  H_LEAF_AT(h_gpage, 4, h_pages + 0x4000, H_G_LEAF)
  la t1, h_pages
  li t2, MARK(0)
  li t3, 0x1000
  .rept 5
  sd t2, 0(t1)
  addi t2, t2, 1
  add t1, t1, t3
  .endr
  H_HGATP(H_ATP_SV39, 9, h_groot)
  H_VSATP(H_ATP_SV39, 3, h_vroot)
  hfence.gvma
  hfence.vvma
  li t0, HSTATUS_SPVP
  csrs hstatus, t0
  H_CLEAR

  # Execute-only VS page: HLVX reads, HLV faults unless vsstatus.MXR
  li a1, VA(0)
  H_TRY(hlvx.wu a0, (a1))
  EXPECT_VALUE(a0, MARK(0) & 0xffffffff, 10)
  H_TRY(hlvx.hu a0, (a1))
  EXPECT_VALUE(a0, MARK(0) & 0xffff, 12)
  H_TRY(hlv.w a0, (a1))
  EXPECT_FAULT(CAUSE_LOAD_PAGE, VA(0), 0, 14)
  li t0, MSTATUS_MXR_BIT
  csrs vsstatus, t0
  H_TRY(hlv.w a0, (a1))
  EXPECT_VALUE(a0, MARK(0) | ~0xffffffff, 20)

  # Execute-only G page: vsstatus.MXR does not reach the G stage,
  # mstatus.MXR does
  li a1, VA(1)
  H_TRY(hlvx.wu a0, (a1))
  EXPECT_VALUE(a0, (MARK(1) & 0xffffffff), 22)
  H_TRY(hlv.d a0, (a1))
  EXPECT_FAULT(CAUSE_LOAD_GUEST, VA(1), GPA(1), 24)
  li t0, MSTATUS_MXR_BIT
  csrc vsstatus, t0
  csrs mstatus, t0
  H_TRY(hlv.d a0, (a1))
  EXPECT_VALUE(a0, MARK(1), 30)
  li t0, MSTATUS_MXR_BIT
  csrc mstatus, t0

  # HLVX needs execute permission in both stages
  li a1, VA(2) + 8
  H_TRY(hlvx.wu a0, (a1))
  EXPECT_FAULT(CAUSE_LOAD_PAGE, VA(2) + 8, 0, 32)
  li a1, VA(3) + 12
  H_TRY(hlvx.hu a0, (a1))
  EXPECT_FAULT(CAUSE_LOAD_GUEST, VA(3) + 12, GPA(3) + 12, 38)

  # SPVP clear: the accesses are VU ones
  li t0, HSTATUS_SPVP
  csrc hstatus, t0
  li a1, VA(4)
  H_TRY(hlvx.wu a0, (a1))
  EXPECT_VALUE(a0, MARK(4) & 0xffffffff, 44)
  li a1, VA(0)
  H_TRY(hlvx.wu a0, (a1))
  EXPECT_FAULT(CAUSE_LOAD_PAGE, VA(0), 0, 46)

  # From U, HLVX is legal only with hstatus.HU
  H_ENTER(0, user)
  H_EXPECT(REC_CAUSE, CAUSE_ILLEGAL, 52)
  H_CLEAR
  li t0, HSTATUS_HU
  csrs hstatus, t0
  H_ENTER(0, user)
  EXPECT_VALUE(s3, MARK(4) & 0xffffffff, 54)
  li t0, HSTATUS_HU
  csrc hstatus, t0

  # From VS, a virtual instruction
  li t0, HSTATUS_SPVP
  csrs hstatus, t0
  H_ENTER(H_MODE_VS, guest)
  H_EXPECT(REC_CAUSE, CAUSE_VIRT_INSTR, 56)
  H_CLEAR

  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

user:
  li s3, 0
  li a1, VA(4)
  H_TRY(hlvx.wu s3, (a1))
  ecall

guest:
  li a1, VA(4)
  H_TRY(hlvx.wu a0, (a1))
  ecall

#include "h_tables.h"
#define VA(page)      (H_VA_PAGES + 0x1000 * (page))
#define GPA(page)     (H_GPA_PAGES + 0x1000 * (page))
#define GPA_SUPER     (H_GPA_PAGES_HIGH + 0x3000)
#define G_READ        (PTE_V | PTE_R | PTE_U | PTE_A)
#define G_CLEAN       (PTE_V | PTE_R | PTE_W | PTE_U | PTE_A)
#define G_SUPERVISOR  (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define VS_READ       (PTE_V | PTE_R | PTE_A)
#define RECORD        40
#define STATUS_M      3
#define STATUS_HS     (HSTATUS_GVA | HSTATUS_SPV | HSTATUS_SPVP)

#define CHECK_RECORD(index, cause, va, gpa, code) \
  addi s10, s9, (index) * RECORD;                 \
  H_EXPECT(REC_CAUSE, cause, code);               \
  H_EXPECT(REC_TVAL, va, code + 1);               \
  H_EXPECT(REC_GPA, (gpa) >> 2, code + 2);        \
  H_EXPECT(REC_INST, 0, code + 3);                \
  ld t0, REC_STATUS(s10);                         \
  bne t0, s6, fail

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # Guest pages 0 to 3 on G-stage pages 0 to 3, page 4 in a 2 MiB G leaf
  .irp page, 0, 1, 2, 3
  H_LEAF(h_vpage, \page, GPA(\page), H_VS_LEAF)
  .endr
  H_LEAF(h_vpage, 3, GPA(3), VS_READ)
  H_LEAF(h_vpage, 4, GPA_SUPER, H_VS_LEAF)
  H_LEAF_AT(h_gpage, 0, h_pages, G_READ)
  H_LEAF_AT(h_gpage, 1, h_pages + 0x1000, G_CLEAN)
  H_LEAF_AT(h_gpage, 2, h_pages + 0x2000, G_SUPERVISOR)
  H_LEAF_AT(h_gpage, 3, h_pages + 0x3000, H_G_LEAF)
  H_LEAF(h_gmega, 1, 0x80000000, G_READ | PTE_X)

  # A marker in each page
  la t1, h_pages
  li t2, 0x5a5a000000000000
  li t3, 0x1000
  .rept 4
  addi t2, t2, 1
  sd t2, 0(t1)
  add t1, t1, t3
  .endr

  H_HGATP(H_ATP_SV39, 5, h_groot)
  H_VSATP(H_ATP_SV39, 0, h_vroot)
  hfence.gvma
  hfence.vvma

  # Round 0 takes the faults in M, round 1 in HS
  la s9, records
  li s5, 0
  li s6, STATUS_M
round:
  mv s10, s9
  H_ENTER(H_MODE_VS, guest)
  CHECK_RECORD(0, CAUSE_STORE_GUEST, VA(0) + 8, GPA(0) + 8, 10)
  CHECK_RECORD(1, CAUSE_STORE_GUEST, VA(1) + 16, GPA(1) + 16, 20)
  CHECK_RECORD(2, CAUSE_LOAD_GUEST, VA(2) + 24, GPA(2) + 24, 30)
  CHECK_RECORD(4, CAUSE_STORE_GUEST, VA(4) + 8, GPA_SUPER + 8, 50)
  addi s10, s9, 3 * RECORD
  H_EXPECT(REC_CAUSE, CAUSE_STORE_PAGE, 40)
  H_EXPECT(REC_TVAL, VA(3) + 32, 41)
  H_EXPECT(REC_GPA, 0, 42)
  H_EXPECT(REC_INST, 0, 43)
  ld t0, REC_STATUS(s10)
  bne t0, s6, fail
  la t1, h_pages + 0x1000
  ld t2, 0(t1)
  ENC_CHECK(t2, 0x5a5a000000000002, 60)

  li t0, H_GUEST_FAULTS | H_PAGE_FAULTS
  csrw medeleg, t0
  li s6, STATUS_HS
  addi s5, s5, 1
  li t0, 2
  bne s5, t0, round

  # HSV from M meets the same G-stage leaves
  csrw medeleg, zero
  mv s10, s9
  H_CLEAR
  li a1, VA(0)
  H_TRY(hsv.d a1, (a1))
  H_EXPECT(REC_CAUSE, CAUSE_STORE_GUEST, 64)
  H_EXPECT(REC_TVAL, VA(0), 65)
  H_EXPECT(REC_GPA, GPA(0) >> 2, 66)
  H_EXPECT(REC_INST, 0, 67)
  H_EXPECT(REC_STATUS, 1, 68)
  H_CLEAR
  li a1, VA(1) + 24
  H_TRY(hsv.w a1, (a1))
  H_EXPECT(REC_CAUSE, CAUSE_STORE_GUEST, 69)
  H_CLEAR

  # Page 0 writable after a fence by its guest physical address
  H_LEAF_AT(h_gpage, 0, h_pages, H_G_LEAF)
  li t0, GPA(0) >> 2
  hfence.gvma t0
  mv s10, s9
  H_CLEAR
  H_ENTER(H_MODE_VS, guest_write)
  H_EXPECT(REC_CAUSE, 0, 70)
  la t1, h_pages
  ld t2, 8(t1)
  ENC_CHECK(t2, 0x1234, 71)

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

  # Each store follows a load that fills the TLB from the same page, so
  # that the G-stage bits of a hit entry refuse it
guest:
  li a1, VA(0)
  ld a0, 0(a1)
  H_TRY(sd a0, 8(a1))
  addi s10, s10, RECORD
  li a1, VA(1)
  ld a0, 0(a1)
  H_TRY(sd a0, 16(a1))
  addi s10, s10, RECORD
  li a1, VA(2)
  H_TRY(ld a0, 24(a1))
  addi s10, s10, RECORD
  li a1, VA(3)
  ld a0, 0(a1)
  H_TRY(sd a0, 32(a1))
  addi s10, s10, RECORD
  li a1, VA(4)
  ld a0, 0(a1)
  H_TRY(sd a0, 8(a1))
  ecall

guest_write:
  li a1, VA(0)
  li a0, 0x1234
  sd a0, 8(a1)
  ld a2, 8(a1)
  ecall

  .data
  .align 3
records:
  .skip RECORD * 5

  # The reference logs the guest store by its virtual address
  .globl enc_va_windows
enc_va_windows:
  .dword H_VA_PAGES, 0x4000, h_pages
  .dword 0, 0, 0

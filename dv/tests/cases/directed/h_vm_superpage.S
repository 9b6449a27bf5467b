#include "h_tables.h"
#define VA(page)      (H_VA_PAGES + 0x1000 * (page))
#define VA_OVER_4K    0x100200000
#define VA_OVER_1G    0x100400000
#define MARK(page)    (0x3c3c000000000000 + (page))
#define VMID          0x2a

// Load a doubleword from base plus offset and compare it with a marker
#define CHECK_PAGE(base, offset, page, code) \
  li t1, offset;                             \
  add t1, t1, base;                          \
  ld t2, 0(t1);                              \
  ENC_CHECK(t2, MARK(page), code)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # Markers in h_pages, and its place in its 2 MiB region in s7
  la t1, h_pages
  li t2, MARK(0)
  li t3, 0x1000
  .rept 8
  sd t2, 0(t1)
  addi t2, t2, 1
  add t1, t1, t3
  .endr
  la s6, h_pages
  li t0, 0x1fffff
  and s7, s6, t0
  sub s8, s6, s7

  # Guest 4 KiB pages 0 to 3 over the 1 GiB G leaf of the image, pages 4
  # to 7 over a 2 MiB G leaf that holds h_pages
  la a0, h_vpage
  mv a1, s6
  li a2, 4
  li a3, H_GPA_PAGES_HIGH
  add a3, a3, s7
1:
  srli t0, a1, 2
  ori t0, t0, H_VS_LEAF
  sd t0, 0(a0)
  srli t0, a3, 2
  ori t0, t0, H_VS_LEAF
  sd t0, 32(a0)
  addi a0, a0, 8
  add a1, a1, t3
  add a3, a3, t3
  addi a2, a2, -1
  bnez a2, 1b
  srli t0, s8, 2
  ori t0, t0, H_G_LEAF
  la t1, h_gmega
  sd t0, 8(t1)

  # A 2 MiB guest page over G-stage 4 KiB pages in reverse order, and a
  # 2 MiB guest page over the 1 GiB G leaf
  H_LEAF(h_vmega, 1, H_GPA_PAGES, H_VS_LEAF)
  H_LEAF_AT(h_gpage, 0, h_pages + 0x3000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 1, h_pages + 0x2000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 5, h_pages + 0x1000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 0x123, h_pages, H_G_LEAF)
  srli t0, s8, 2
  ori t0, t0, H_VS_LEAF
  la t1, h_vmega
  sd t0, 16(t1)

  H_HGATP(H_ATP_SV39, VMID, h_groot)
  H_VSATP(H_ATP_SV39, 1, h_vroot)
  hfence.gvma
  hfence.vvma
  H_CLEAR
  H_ENTER(H_MODE_VS, guest_first)

  # Move G page 5 to page 4 and fence its guest physical address in VMID
  H_LEAF_AT(h_gpage, 5, h_pages + 0x4000, H_G_LEAF)
  li t0, (H_GPA_PAGES + 0x5000) >> 2
  li t1, VMID
  hfence.gvma t0, t1
  # Take away the 2 MiB G leaf and fence by the base of its region
  la t1, h_gmega
  sd zero, 8(t1)
  li t0, H_GPA_PAGES_HIGH >> 2
  hfence.gvma t0
  H_ENTER(H_MODE_VS, guest_second)
  H_EXPECT(REC_CAUSE, CAUSE_LOAD_GUEST, 40)
  li t1, VA(6) + 16
  ld t0, REC_TVAL(s10)
  bne t0, t1, fail
  li t1, H_GPA_PAGES_HIGH + 0x2000 + 16
  add t1, t1, s7
  srli t1, t1, 2
  ld t0, REC_GPA(s10)
  bne t0, t1, fail
  H_CLEAR

  # Back, and the 2 MiB guest page over 4 KiB G pages goes by a guest fence
  # at a piece other than the one touched last
  srli t0, s8, 2
  ori t0, t0, H_G_LEAF
  la t1, h_gmega
  sd t0, 8(t1)
  hfence.gvma zero, zero
  H_ENTER(H_MODE_VS, guest_third)
  H_EXPECT(REC_CAUSE, CAUSE_LOAD_PAGE, 50)
  H_EXPECT(REC_TVAL, VA_OVER_4K + 0x5008, 51)

  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 1
  j enc_exit

  # Guest checks
guest_first:
  li s1, VA(0)
  CHECK_PAGE(s1, 0x0000, 0, 10)
  CHECK_PAGE(s1, 0x1000, 1, 11)
  CHECK_PAGE(s1, 0x3000, 3, 12)
  CHECK_PAGE(s1, 0x4000, 0, 13)
  CHECK_PAGE(s1, 0x6000, 2, 14)
  CHECK_PAGE(s1, 0x7000, 3, 15)
  li s1, VA_OVER_4K
  CHECK_PAGE(s1, 0x000000, 3, 16)
  CHECK_PAGE(s1, 0x001000, 2, 17)
  CHECK_PAGE(s1, 0x005000, 1, 18)
  CHECK_PAGE(s1, 0x123000, 0, 19)
  li s1, VA_OVER_1G
  add s1, s1, s7
  CHECK_PAGE(s1, 0x0000, 0, 20)
  CHECK_PAGE(s1, 0x5000, 5, 21)
  CHECK_PAGE(s1, 0x7000, 7, 22)
  ecall

guest_second:
  li s1, VA_OVER_4K
  CHECK_PAGE(s1, 0x005000, 4, 30)
  CHECK_PAGE(s1, 0x001000, 2, 31)
  CHECK_PAGE(s1, 0x123000, 0, 32)
  li s1, VA(0)
  CHECK_PAGE(s1, 0x2000, 2, 33)
  li a1, VA(6) + 16
  H_TRY(ld a0, 0(a1))
  ecall

guest_third:
  li s1, VA(0)
  CHECK_PAGE(s1, 0x5000, 1, 34)
  li s1, VA_OVER_4K
  CHECK_PAGE(s1, 0x123000, 0, 35)
  CHECK_PAGE(s1, 0x005000, 4, 36)
  la t0, h_vmega
  sd zero, 8(t0)
  li t0, VA_OVER_4K + 0x1000
  sfence.vma t0
  li a1, VA_OVER_4K + 0x5008
  H_TRY(ld a0, 0(a1))
  ecall

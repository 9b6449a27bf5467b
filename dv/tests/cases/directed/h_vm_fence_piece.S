#include "h_tables.h"
#define VA_GUEST      0x40000000
#define TERA_VA       0x8000000000
#define MARK(page)    (0x6b6b000000000000 + (page))
#define VMID          11
#define GUEST_ASID    6
#define HOST_ASID     2
#define TERA_LEAF     (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

// Load from base plus offset and compare with a page marker
#define CHECK_PAGE(base, offset, page, code) \
  li t1, offset;                             \
  add t1, t1, base;                          \
  ld t2, 0(t1);                              \
  ENC_CHECK(t2, MARK(page), code)

// The pieces of the 2 MiB guest page in the order they are touched
#define GUEST_PIECES(first, code) \
  li s1, VA_GUEST;                \
  CHECK_PAGE(s1, 0x005000, (first) + 1, code); \
  CHECK_PAGE(s1, 0x123000, (first) + 2, code + 1); \
  CHECK_PAGE(s1, 0x000000, (first), code + 2)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # Markers: pages 0 to 5 of h_pages
  la t1, h_pages
  li t2, MARK(0)
  li t3, 0x1000
  .rept 6
  sd t2, 0(t1)
  addi t2, t2, 1
  add t1, t1, t3
  .endr

  # A 2 MiB guest page at VA_GUEST over 4 KiB G pages in two regions:
  # pieces 0, 5 and 0x123 on pages 0 to 2 in the low region, 3 to 5 in the
  # high one
  H_NEXT(h_vroot, 1, vmega_guest)
  H_LEAF(vmega_guest, 0, H_GPA_PAGES, H_VS_LEAF)
  H_LEAF_AT(h_gpage, 0, h_pages, H_G_LEAF)
  H_LEAF_AT(h_gpage, 5, h_pages + 0x1000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 0x123, h_pages + 0x2000, H_G_LEAF)
  H_LEAF_AT(h_gpage + 4096, 0, h_pages + 0x3000, H_G_LEAF)
  H_LEAF_AT(h_gpage + 4096, 5, h_pages + 0x4000, H_G_LEAF)
  H_LEAF_AT(h_gpage + 4096, 0x123, h_pages + 0x5000, H_G_LEAF)
  li s5, (H_GPA_PAGES >> 2) | H_VS_LEAF
  li s6, (H_GPA_PAGES_HIGH >> 2) | H_VS_LEAF
  la s7, vmega_guest
  H_HGATP(H_ATP_SV39, VMID, h_groot)
  H_VSATP(H_ATP_SV39, GUEST_ASID, h_vroot)
  hfence.gvma
  hfence.vvma

  # The guest fences the base by address, then by address and ASID. M
  # fences it by HFENCE.VVMA in between.
  H_ENTER(H_MODE_VS, guest_fences)
  sd s5, 0(s7)
  li t0, VA_GUEST
  hfence.vvma t0
  H_ENTER(H_MODE_VS, guest_low)
  sd s6, 0(s7)
  li t0, VA_GUEST
  li t1, GUEST_ASID
  hfence.vvma t0, t1
  H_ENTER(H_MODE_VS, guest_high)

  # Host Sv48: a 512 GiB leaf over physical zero, touched in piece 2 and
  # fenced at its base
  H_NEXT(host_root, 0, h_vroot)
  H_LEAF(host_root, 1, 0, TERA_LEAF)
  H_ATP_VALUE(H_ATP_SV48, HOST_ASID, host_root)
  csrw satp, t0
  sfence.vma
  H_CLEAR
  H_ENTER(H_MODE_HS, tera_host)
  H_EXPECT(REC_CAUSE, CAUSE_LOAD_PAGE, 40)
  H_EXPECT(REC_STATUS, 0, 41)
  csrw satp, zero
  sfence.vma

  # Guest Sv48 over Sv48x4: the same with a guest 512 GiB leaf over the
  # 1 GiB G leaf of the image
  H_NEXT(guest_root, 0, h_vroot)
  H_LEAF(guest_root, 1, 0, TERA_LEAF)
  H_HGATP(H_ATP_SV48, VMID, h_groot48)
  H_VSATP(H_ATP_SV48, GUEST_ASID, guest_root)
  hfence.gvma
  hfence.vvma
  H_CLEAR
  H_ENTER(H_MODE_VS, tera_guest)
  H_EXPECT(REC_CAUSE, CAUSE_LOAD_PAGE, 50)
  H_EXPECT(REC_STATUS, 3, 51)

  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

guest_fences:
  GUEST_PIECES(0, 10)
  sd s6, 0(s7)
  li t0, VA_GUEST
  sfence.vma t0
  GUEST_PIECES(3, 13)
  sd s5, 0(s7)
  li t0, VA_GUEST
  li t1, GUEST_ASID
  sfence.vma t0, t1
  GUEST_PIECES(0, 16)
  sd s6, 0(s7)
  li t0, VA_GUEST
  sfence.vma t0
  ecall

guest_low:
  GUEST_PIECES(0, 20)
  ecall

guest_high:
  GUEST_PIECES(3, 23)
  ecall

  # Piece 2 holds the image. The leaf goes, is fenced at the base and the
  # load faults, then it comes back under a fence by base and ASID.
  .macro TERA_ROUND leaf, code
  la s1, h_pages
  li t0, TERA_VA
  add s1, s1, t0
  CHECK_PAGE(s1, 0x1000, 1, \code)
  la s2, \leaf
  ld s3, 0(s2)
  sd zero, 0(s2)
  li s4, TERA_VA
  sfence.vma s4
  li t0, 0x1000
  add a1, s1, t0
  H_TRY(ld a0, 0(a1))
  sd s3, 0(s2)
  csrr t2, satp
  srli t2, t2, H_ATP_ID_SHIFT
  andi t2, t2, 0xff
  sfence.vma s4, t2
  CHECK_PAGE(s1, 0x2000, 2, \code + 1)
  .endm

tera_host:
  TERA_ROUND host_root + 8, 30
  ecall

tera_guest:
  TERA_ROUND guest_root + 8, 32
  ecall

  .bss
  .align 12
vmega_guest:
  .skip 4096
host_root:
  .skip 4096
guest_root:
  .skip 4096

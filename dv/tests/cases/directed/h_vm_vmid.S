#include "h_tables.h"
#define VA(page)      (H_VA_PAGES + 0x1000 * (page))
#define GPA(page)     (H_GPA_PAGES + 0x1000 * (page))
#define MARK(page)    (0x7e7e000000000000 + (page))
#define VMID_A        1
#define VMID_B        0x2001
#define ASID          3

// Point hgatp at a VMID with no fence, then read VA(0) and call VA(8)
// in the guest and compare with a page marker and a code value
#define VISIT(vmid, root, page, value, code) \
  H_HGATP(H_ATP_SV39, vmid, root);           \
  li s2, MARK(page);                         \
  li s3, value;                              \
  li s4, code;                               \
  H_ENTER(H_MODE_VS, guest)

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  # Markers: pages 0 to 4 of h_pages
  la t1, h_pages
  li t2, MARK(0)
  li t3, 0x1000
  .rept 5
  sd t2, 0(t1)
  addi t2, t2, 1
  add t1, t1, t3
  .endr

  # VMID A: GPA(0) on page 0, GPA(1) on page 3, GPA(8) on code_a
  # VMID B: GPA(0) on page 1, GPA(1) on page 4, GPA(8) on code_b
  H_LEAF(h_vpage, 0, GPA(0), H_VS_LEAF)
  H_LEAF(h_vpage, 8, GPA(8), H_VS_LEAF)
  H_LEAF_AT(h_gpage, 0, h_pages, H_G_LEAF)
  H_LEAF_AT(h_gpage, 1, h_pages + 0x3000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 8, code_a, H_G_LEAF)
  H_LEAF(groot_b, 2, 0x80000000, H_G_LEAF)
  H_NEXT(groot_b, 4, gmega_b)
  H_NEXT(gmega_b, 0, gpage_b)
  H_LEAF_AT(gpage_b, 0, h_pages + 0x1000, H_G_LEAF)
  H_LEAF_AT(gpage_b, 1, h_pages + 0x4000, H_G_LEAF)
  H_LEAF_AT(gpage_b, 8, code_b, H_G_LEAF)
  H_VSATP(H_ATP_SV39, ASID, h_vroot)
  hfence.gvma
  hfence.vvma

  # The same guest page in both VMIDs, switched back and forth
  VISIT(VMID_A, h_groot, 0, 0xa, 10)
  VISIT(VMID_B, groot_b, 1, 0xb, 11)
  VISIT(VMID_A, h_groot, 0, 0xa, 12)
  VISIT(VMID_B, groot_b, 1, 0xb, 13)

  # A G-stage change fenced in VMID B only
  H_LEAF_AT(gpage_b, 0, h_pages + 0x2000, H_G_LEAF)
  li t0, VMID_B
  hfence.gvma zero, t0
  VISIT(VMID_B, groot_b, 2, 0xb, 14)
  VISIT(VMID_A, h_groot, 0, 0xa, 15)
  VISIT(VMID_B, groot_b, 2, 0xb, 16)

  # A VS-stage change: HFENCE.VVMA reaches the VMID in hgatp only, so
  # each VMID is fenced while it is current
  H_LEAF(h_vpage, 0, GPA(1), H_VS_LEAF)
  H_HGATP(H_ATP_SV39, VMID_A, h_groot)
  hfence.vvma
  VISIT(VMID_A, h_groot, 3, 0xa, 17)
  H_HGATP(H_ATP_SV39, VMID_B, groot_b)
  li t0, VA(0)
  li t1, ASID
  hfence.vvma t0, t1
  VISIT(VMID_B, groot_b, 4, 0xb, 18)
  VISIT(VMID_A, h_groot, 3, 0xa, 19)

  # All fourteen VMID bits are kept
  li t0, (H_ATP_SV39 << H_ATP_MODE_SHIFT) | (0xffff << H_ATP_ID_SHIFT)
  csrw hgatp, t0
  csrr t1, hgatp
  li t2, 0x3fff << H_ATP_ID_SHIFT
  and t1, t1, t2
  ENC_CHECK(t1, 0x3fff << H_ATP_ID_SHIFT, 20)

  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Guest: s2 the expected marker, s3 the code value, s4 the failure code
guest:
  li a1, VA(0)
  ld a0, 0(a1)
  bne a0, s2, guest_fail
  li a1, VA(8)
  jalr a1
  bne a0, s3, guest_fail
  ecall
guest_fail:
  mv a0, s4
  j enc_exit

  .align 12
code_a:
  li a0, 0xa
  ret
  .align 12
code_b:
  li a0, 0xb
  ret
  .align 12

  .bss
  .align 14
groot_b:
  .skip 16384
gmega_b:
  .skip 4096
gpage_b:
  .skip 4096

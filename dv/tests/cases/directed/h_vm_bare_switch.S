#include "h_tables.h"
#define GPA(page)     (H_GPA_PAGES + 0x1000 * (page))
#define MARK_A        0x0a0a0a0a0000000a
#define MARK_B        0x0b0b0b0b0000000b
#define VMID          4
#define ROUNDS        3

// Guest: read base and call base plus 0x2000, then compare with the
// marker in s2 and the code value in s3
#define GUEST_VISIT(base, code) \
  li s4, code;                  \
  li a1, base;                  \
  ld a0, 0(a1);                 \
  bne a0, s2, guest_fail;       \
  li a1, (base) + 0x2000;       \
  jalr a1;                      \
  bne a0, s3, guest_fail

  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  call h_setup

  la t1, h_pages
  li t0, MARK_A
  sd t0, 0(t1)
  li t0, MARK_B
  li t2, 0x1000
  add t1, t1, t2
  sd t0, 0(t1)

  # vsatp: VA 0x1_0000_0000 reads GPA(0) in Bare and GPA(1) in Sv39, and
  # VA 0x1_0000_2000 runs GPA(2) in Bare and GPA(3) in Sv39
  H_LEAF(h_vpage, 0, GPA(1), H_VS_LEAF)
  H_LEAF(h_vpage, 2, GPA(3), H_VS_LEAF)
  H_LEAF_AT(h_gpage, 0, h_pages, H_G_LEAF)
  H_LEAF_AT(h_gpage, 1, h_pages + 0x1000, H_G_LEAF)
  H_LEAF_AT(h_gpage, 2, code_one, H_G_LEAF)
  H_LEAF_AT(h_gpage, 3, code_two, H_G_LEAF)

  # hgatp: a G stage that maps the image one to one in 4 KiB pages,
  # except that page 0 of h_pages and code_one read page 1 and code_two
  la a0, h_pages
  srli a0, a0, 21
  la a1, code_one
  srli a1, a1, 21
  bne a0, a1, fail
  H_NEXT(groot_swap, 2, gmega_swap)
  la a0, gmega_swap
  li a1, (0x80000000 >> 2) | H_G_LEAF
  li a2, 0x200000 >> 2
  li a3, 512
1:
  sd a1, 0(a0)
  add a1, a1, a2
  addi a0, a0, 8
  addi a3, a3, -1
  bnez a3, 1b
  la a0, h_pages
  srli a0, a0, 21
  andi t0, a0, 511
  slli t0, t0, 3
  la t1, gmega_swap
  add t1, t1, t0
  la t0, gpage_swap
  srli t0, t0, 2
  ori t0, t0, PTE_V
  sd t0, 0(t1)
  slli a1, a0, 21 - 2
  ori a1, a1, H_G_LEAF
  la a0, gpage_swap
  li a2, 0x1000 >> 2
  li a3, 512
2:
  sd a1, 0(a0)
  add a1, a1, a2
  addi a0, a0, 8
  addi a3, a3, -1
  bnez a3, 2b
  .macro SWAP from, to
  la t0, \from
  li t1, 0x1fffff
  and t0, t0, t1
  srli t0, t0, 12 - 3
  la t1, gpage_swap
  add t1, t1, t0
  la t0, \to
  srli t0, t0, 2
  ori t0, t0, H_G_LEAF
  sd t0, 0(t1)
  .endm
  SWAP h_pages, h_pages + 0x1000
  SWAP code_one, code_two

  H_HGATP(H_ATP_SV39, VMID, h_groot)
  hfence.gvma
  hfence.vvma
  la s6, h_pages
  la s7, code_one

  # vsatp switched by the guest and by M, with no fence
  H_ATP_VALUE(H_ATP_SV39, 0, h_vroot)
  mv s8, t0
  li s5, ROUNDS
3:
  H_ENTER(H_MODE_VS, guest_vsatp)
  csrw vsatp, s8
  li s2, MARK_B
  li s3, 2
  H_ENTER(H_MODE_VS, guest_visit)
  csrw vsatp, zero
  li s2, MARK_A
  li s3, 1
  H_ENTER(H_MODE_VS, guest_visit)
  addi s5, s5, -1
  bnez s5, 3b

  # hgatp switched by M between Bare and the swapped G stage, with no fence
  H_ATP_VALUE(H_ATP_SV39, VMID, groot_swap)
  mv s8, t0
  csrw hgatp, zero
  hfence.gvma
  li s5, ROUNDS
4:
  li s2, MARK_A
  li s3, 1
  H_ENTER(H_MODE_VS, guest_host)
  csrw hgatp, s8
  li s2, MARK_B
  li s3, 2
  H_ENTER(H_MODE_VS, guest_host)
  csrw hgatp, zero
  addi s5, s5, -1
  bnez s5, 4b

  csrw hgatp, zero
  csrw vsatp, zero
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

fail:
  li a0, 1
  j enc_exit

  # The guest turns Sv39 on and off itself, touching the page in each mode
guest_vsatp:
  li s2, MARK_A
  li s3, 1
  GUEST_VISIT(H_VA_PAGES, 10)
  csrw satp, s8
  li s2, MARK_B
  li s3, 2
  GUEST_VISIT(H_VA_PAGES, 11)
  csrw satp, zero
  li s2, MARK_A
  li s3, 1
  GUEST_VISIT(H_VA_PAGES, 12)
  csrw satp, s8
  li s2, MARK_B
  li s3, 2
  GUEST_VISIT(H_VA_PAGES, 13)
  ecall

guest_visit:
  GUEST_VISIT(H_VA_PAGES, 14)
  ecall

  # vsatp is Bare, so the guest reads h_pages and calls code_one by their
  # guest physical addresses
guest_host:
  li s4, 15
  ld a0, 0(s6)
  bne a0, s2, guest_fail
  jalr s7
  bne a0, s3, guest_fail
  ecall

guest_fail:
  mv a0, s4
  j enc_exit

  .align 12
code_one:
  li a0, 1
  ret
  .align 12
code_two:
  li a0, 2
  ret
  .align 12

  .bss
  .align 14
groot_swap:
  .skip 16384
gmega_swap:
  .skip 4096
gpage_swap:
  .skip 4096

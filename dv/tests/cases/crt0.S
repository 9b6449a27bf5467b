#include "enc_test.h"

  .section .text.init
  .globl _start
_start:
  # Dispatch mode
  # The simulator is not aware of mdispctl and traps on it, so the write sits
  # under a handler that skips it. The testbench patches enc_dispatch_mode.
  la t0, enc_skip_trap
  csrw mtvec, t0
  la t0, enc_dispatch_mode
  ld t1, 0(t0)
  csrw CSR_MDISPCTL, t1

  # Run mode and program trap handler
  # The call takes the place of loading the handler address, so this section
  # keeps its size and every program keeps its addresses. It returns with
  # the handler in t0 in M-mode runs and does not return in the others.
  .option push
  .option norelax
  call enc_mode_setup
  .option pop
  csrw mtvec, t0

  # The MRET above ran on the reference only and set MPIE there, so MPIE and
  # MPP are written here to the same value on both sides.
  li t0, MSTATUS_MPIE | MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  csrwi fcsr, 0

  # Known register state
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  fmv.d.x f0, x0
  fmv.d.x f1, x0
  fmv.d.x f2, x0
  fmv.d.x f3, x0
  fmv.d.x f4, x0
  fmv.d.x f5, x0
  fmv.d.x f6, x0
  fmv.d.x f7, x0
  fmv.d.x f8, x0
  fmv.d.x f9, x0
  fmv.d.x f10, x0
  fmv.d.x f11, x0
  fmv.d.x f12, x0
  fmv.d.x f13, x0
  fmv.d.x f14, x0
  fmv.d.x f15, x0
  fmv.d.x f16, x0
  fmv.d.x f17, x0
  fmv.d.x f18, x0
  fmv.d.x f19, x0
  fmv.d.x f20, x0
  fmv.d.x f21, x0
  fmv.d.x f22, x0
  fmv.d.x f23, x0
  fmv.d.x f24, x0
  fmv.d.x f25, x0
  fmv.d.x f26, x0
  fmv.d.x f27, x0
  fmv.d.x f28, x0
  fmv.d.x f29, x0
  fmv.d.x f30, x0
  fmv.d.x f31, x0

  # Both sides compare commits from here
  .globl enc_sync
enc_sync:
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  call main
  j enc_exit

  # Exit code in a0, zero passes
  .globl enc_exit
enc_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  # Skip one trapping instruction
  .align 2
enc_skip_trap:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  # Default handler
  # Resumes after the faulting instruction and leaves the cause in t6. Every
  # program keeps t5 and t6 free for it.
  .align 2
  .weak enc_trap_entry
  .globl enc_default_trap_entry
enc_trap_entry:
enc_default_trap_entry:
  csrr t5, mepc
  lhu t6, 0(t5)
  andi t6, t6, 3
  addi t6, t6, -3
  bnez t6, 1f
  addi t5, t5, 2
1:
  addi t5, t5, 2
  csrw mepc, t5
  csrr t6, mcause
  mret

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .data
  .align 6
  .globl enc_dispatch_mode
enc_dispatch_mode:
  .dword 0
  .globl enc_run_mode
enc_run_mode:
  .dword 0
  .align 6

# ============================================================================
# LOWER-MODE RUNS
# ============================================================================
# This code sits after the stack in its own 2 MiB region, which every
# translated run maps with supervisor 4 KiB pages. The image below it keeps
# its addresses.
  .section .enc_boot, "ax", @progbits
  .option push
  .option norelax

  .globl enc_mode_setup
enc_mode_setup:
  mv s11, ra

  # Reference timer
  # The reference's timer compare register starts at zero, so its timer
  # interrupt would be due at once. It is moved out of reach here. The core
  # has no timer of its own, and the L2 model takes the write as it takes
  # any I/O store.
  li t0, ENC_CLINT_MTIMECMP
  li t1, -1
  sd t1, 0(t0)

  la t0, enc_run_mode
  ld s10, 0(t0)
  beqz s10, 1f

  # Entry 15 passes every access and the rest start off
  csrw pmpcfg0, zero
  li t0, -1
  csrw pmpaddr15, t0
  li t0, 0x1f << 56
  csrw pmpcfg2, t0
1:
  call enc_machine_init
  call enc_machine_vector
  mv ra, s11
  bnez s10, enc_drop
  ret

  # Machine state as in M-mode runs
enc_drop:
  csrw mtvec, t0
  li t0, MSTATUS_MPIE | MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  csrwi fcsr, 0
  li t0, 7
  csrw mcounteren, t0
  csrw scounteren, t0

  andi t0, s10, ENC_RUN_VIRT
  bnez t0, enc_drop_guest

  # Target privilege
  andi t1, s10, ENC_RUN_PRIV_MASK
  slli t0, t1, 11
  csrs mstatus, t0
  bnez t1, 2f
  # The supervisor handler reads the instruction of a user trap
  li t0, MSTATUS_SUM
  csrs mstatus, t0
2:

  # Delegation
  # Traps go to the supervisor handler unless the program brings its own
  # machine handler.
  call enc_supervisor_vector
  csrw stvec, t0
  call enc_default_handler
  bnez t0, 3f
  li t0, ENC_MEDELEG
  csrw medeleg, t0
3:

  # Translation
  srli a0, s10, ENC_RUN_SATP_SHIFT
  beqz a0, 4f
  andi a1, s10, ENC_RUN_PRIV_MASK
  call enc_build_tables
  csrw satp, a0
  sfence.vma
4:
  la t0, enc_sync
  csrw mepc, t0

  # Known register state, then the drop
enc_enter:
  .irp n, 1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  li x\n, 0
  .endr
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fmv.d.x f\n, x0
  .endr
  mret

  # Guest runs
  # Both HS and VS take traps at the supervisor vector. VS mode is entered
  # by MRET with MPV, and VU mode by MRET to HS and SRET with SPV there.
enc_drop_guest:
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, 7
  csrw hcounteren, t0
  li t0, MSTATUS_FS_INITIAL
  andi t1, s10, ENC_RUN_PRIV_MASK
  bnez t1, 5f
  # The guest handler reads the instruction of a VU trap
  li t1, MSTATUS_SUM
  or t0, t0, t1
5:
  csrw vsstatus, t0

  # Guest delegation
  call enc_supervisor_vector
  csrw stvec, t0
  csrw vstvec, t0
  li t0, ENC_MEDELEG_VIRT
  csrw medeleg, t0
  call enc_default_handler
  bnez t0, 6f
  li t0, ENC_MEDELEG | ENC_MEDELEG_HS
  csrw medeleg, t0
  li t0, ENC_HEDELEG
  csrw hedeleg, t0
6:

  # G stage, then the VS stage in guest physical memory, which the G stage
  # maps one to one
  srli a0, s10, ENC_RUN_HGATP_SHIFT
  andi a0, a0, 0xf
  beqz a0, 7f
  call enc_build_gstage
  csrw hgatp, a0
7:
  srli a0, s10, ENC_RUN_SATP_SHIFT
  beqz a0, 8f
  andi a1, s10, ENC_RUN_PRIV_MASK
  call enc_build_tables
  csrw vsatp, a0
8:
  .option push
  .option arch, +h
  hfence.gvma
  hfence.vvma
  .option pop

  # Entry
  la t0, enc_guest_sync
  andi t1, s10, ENC_RUN_PRIV_MASK
  beqz t1, 9f
  csrw mepc, t0
  li t0, MSTATUS_MPV
  csrs mstatus, t0
  j enc_enter
9:
  csrw sepc, t0
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  li t0, HSTATUS_SPV
  csrs hstatus, t0
  la t0, enc_guest_entry
  csrw mepc, t0
  j enc_enter

enc_guest_entry:
  sret

  # Nonzero in t0 when the program brings its own machine handler
enc_default_handler:
  la t0, enc_trap_entry
  la t1, enc_default_trap_entry
  sub t0, t0, t1
  ret

  # Page tables
  # In a0 the satp mode, in a1 the target privilege. Returns satp in a0. Both
  # modes share the table of 1 GiB entries, which is the Sv39 root. Sv48 adds
  # a root above it with a 512 GiB leaf at index 1 that maps physical address
  # zero. The 2 MiB region of the image is 4 KiB pages in Sv39 and one 2 MiB
  # page in Sv48. Every other region of 0x8000_0000 to 0xBFFF_FFFF is a
  # 2 MiB page, except this code's region, which holds supervisor 4 KiB
  # pages. Every leaf has A and D set, and U set in user runs.
  .globl enc_build_tables
enc_build_tables:
  mv t6, a0
  li t5, PTE_LEAF
  bnez a1, 1f
  ori t5, t5, PTE_U
1:
  li t4, 0x80000000

  # 1 GiB table
  la t0, enc_pt_giga
  li t1, PTE_G
  or t1, t1, t5
  sd t1, 0(t0)
  li t2, 0x40000000 >> 2
  or t2, t2, t1
  sd t2, 8(t0)
  li t2, 0xc0000000 >> 2
  or t2, t2, t1
  sd t2, 24(t0)
  la t2, enc_pt_mega
  srli t2, t2, 2
  ori t2, t2, PTE_V
  sd t2, 16(t0)

  # 2 MiB table
  la t0, enc_pt_mega
  li t2, 512
  srli t3, t4, 2
  li a2, 0x200000 >> 2
  or t3, t3, t5
2:
  sd t3, 0(t0)
  add t3, t3, a2
  addi t0, t0, 8
  addi t2, t2, -1
  bnez t2, 2b

  # Supervisor pages of this region, global and never user
  la t0, enc_boot_base
  sub t1, t0, t4
  srli t1, t1, 21
  slli t1, t1, 3
  la t2, enc_pt_mega
  add t1, t1, t2
  la t2, enc_pt_super
  srli t3, t2, 2
  ori t3, t3, PTE_V
  sd t3, 0(t1)
  srli t3, t0, 2
  li t1, PTE_LEAF | PTE_G
  or t3, t3, t1
  li t1, ENC_SUPER_PAGES
  li a2, 0x1000 >> 2
3:
  sd t3, 0(t2)
  add t3, t3, a2
  addi t2, t2, 8
  addi t1, t1, -1
  bnez t1, 3b

  # Image region in 4 KiB pages for Sv39
  li t0, SATP_MODE_SV39
  bne t6, t0, 5f
  la t2, enc_pt_image
  srli t3, t2, 2
  ori t3, t3, PTE_V
  la t1, enc_pt_mega
  sd t3, 0(t1)
  srli t3, t4, 2
  or t3, t3, t5
  li t1, 512
  li a2, 0x1000 >> 2
4:
  sd t3, 0(t2)
  add t3, t3, a2
  addi t2, t2, 8
  addi t1, t1, -1
  bnez t1, 4b
  la t0, enc_pt_giga
  j 6f

  # Sv48 root
5:
  la t0, enc_pt_root
  la t2, enc_pt_giga
  srli t2, t2, 2
  ori t2, t2, PTE_V
  sd t2, 0(t0)
  li t2, PTE_G
  or t2, t2, t5
  sd t2, 8(t0)

  # satp
6:
  srli t0, t0, 12
  li t1, ENC_RUN_ASID
  slli t1, t1, SATP_ASID_SHIFT
  or t0, t0, t1
  slli t1, t6, ENC_RUN_SATP_SHIFT
  or a0, t0, t1
  ret

  # G-stage tables
  # In a0 the hgatp mode. Returns hgatp in a0. Guest physical addresses map
  # one to one with the layout of the VS tables: 1 GiB leaves below
  # 0x8000_0000 and above 0xBFFF_FFFF, 2 MiB leaves between, and the image
  # region in 4 KiB pages under Sv39x4 or one 2 MiB leaf under Sv48x4.
  # Sv48x4 puts its 16 KiB root above the table of 1 GiB entries, which is
  # itself the Sv39x4 root. G-stage accesses are user accesses, so every
  # leaf has U.
  .globl enc_build_gstage
enc_build_gstage:
  mv t6, a0
  li t5, PTE_LEAF | PTE_U
  li t4, 0x80000000
  la t0, enc_gt_root
  li t1, HGATP_MODE_SV39X4
  beq t6, t1, 1f
  la t0, enc_gt_giga
1:

  # 1 GiB table
  sd t5, 0(t0)
  li t2, 0x40000000 >> 2
  or t2, t2, t5
  sd t2, 8(t0)
  li t2, 0xc0000000 >> 2
  or t2, t2, t5
  sd t2, 24(t0)
  la t2, enc_gt_mega
  srli t2, t2, 2
  ori t2, t2, PTE_V
  sd t2, 16(t0)

  # 2 MiB table
  la t0, enc_gt_mega
  li t2, 512
  srli t3, t4, 2
  li a2, 0x200000 >> 2
  or t3, t3, t5
2:
  sd t3, 0(t0)
  add t3, t3, a2
  addi t0, t0, 8
  addi t2, t2, -1
  bnez t2, 2b

  # Image region in 4 KiB pages for Sv39x4
  li t0, HGATP_MODE_SV39X4
  bne t6, t0, 4f
  la t2, enc_gt_image
  srli t3, t2, 2
  ori t3, t3, PTE_V
  la t1, enc_gt_mega
  sd t3, 0(t1)
  srli t3, t4, 2
  or t3, t3, t5
  li t1, 512
  li a2, 0x1000 >> 2
3:
  sd t3, 0(t2)
  add t3, t3, a2
  addi t2, t2, 8
  addi t1, t1, -1
  bnez t1, 3b
  j 5f

  # Sv48x4 root
4:
  la t0, enc_gt_root
  la t2, enc_gt_giga
  srli t2, t2, 2
  ori t2, t2, PTE_V
  sd t2, 0(t0)

  # hgatp
5:
  la t0, enc_gt_root
  srli t0, t0, 12
  li t1, ENC_RUN_VMID
  slli t1, t1, HGATP_VMID_SHIFT
  or t0, t0, t1
  slli t1, t6, ENC_RUN_SATP_SHIFT
  or a0, t0, t1
  ret

  # Default supervisor handler
  # The same as the machine one. An environment call from U, S or VS
  # reports cause 11, the value programs see in M-mode runs. In guest runs
  # HS and VS share it, and HS reads the instruction at a guest address,
  # which the tables map one to one.
  .align 2
  .globl enc_supervisor_trap
enc_supervisor_trap:
  csrr t5, sepc
  lhu t6, 0(t5)
  andi t6, t6, 3
  addi t6, t6, -3
  bnez t6, 1f
  addi t5, t5, 2
1:
  addi t5, t5, 2
  csrw sepc, t5
  csrr t6, scause
  addi t5, t6, -8
  sltiu t5, t5, 3
  beqz t5, 2f
  li t6, 11
2:
  sret

  # Machine set-up hook of a program, run in M mode before the drop
  .weak enc_machine_init
enc_machine_init:
  ret

  # Trap vectors, in t0, for programs that bring their own
  .weak enc_machine_vector
enc_machine_vector:
  la t0, enc_trap_entry
  ret

  .weak enc_supervisor_vector
enc_supervisor_vector:
  la t0, enc_supervisor_trap
  ret

  .option pop

  # Tables of the translated runs, built before the drop
  .section .enc_tables, "aw", @nobits
  .align 12
  .globl enc_pt_root, enc_pt_giga, enc_pt_mega, enc_pt_image, enc_pt_super, enc_pt_spare
enc_pt_root:
  .skip 4096
enc_pt_giga:
  .skip 4096
enc_pt_mega:
  .skip 4096
enc_pt_image:
  .skip 4096
enc_pt_super:
  .skip 4096
enc_pt_spare:
  .skip 4096 * ENC_SPARE_PAGES

  # Guest entry
  # Comparison starts here in guest runs, at an instruction that commits.
  # The hstatus read is a virtual instruction in VS and VU, which HS takes,
  # while it would be a legal read or an illegal instruction in HS and U,
  # so the trace shows that V is set. Programs with their own machine
  # handler still have it sent to HS.
  .section .enc_guest, "ax", @progbits
  .globl enc_guest_sync
enc_guest_sync:
  li t6, 0
  csrr zero, hstatus
  li t5, 0
  li t6, 0
  j enc_sync

  # G-stage tables of the guest runs, outside the supervisor pages
  .section .enc_gtables, "aw", @nobits
  .align 14
  .globl enc_gt_root, enc_gt_giga, enc_gt_mega, enc_gt_image
enc_gt_root:
  .skip 4 * 4096
enc_gt_giga:
  .skip 4096
enc_gt_mega:
  .skip 4096
enc_gt_image:
  .skip 4096

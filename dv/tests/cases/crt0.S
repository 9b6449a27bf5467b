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

  # Program trap handler
  # The MRET above ran on the reference only and set MPIE there, so MPIE and
  # MPP are written here to the same value on both sides.
  la t0, enc_trap_entry
  csrw mtvec, t0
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
enc_trap_entry:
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
  .align 6

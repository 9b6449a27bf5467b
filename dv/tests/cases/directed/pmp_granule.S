#include "enc_test.h"
#define PMP_NA4_LOCKED 0x90
#define PMP_R          0x01
  .text

  # Three locked 4-byte entries, so M mode is bound too: no access on the
  # second word of guard, read only on the second word of shared and on
  # the second word of the code at code_guard
  .globl enc_machine_init
enc_machine_init:
  la t0, guard + 4
  srli t0, t0, 2
  csrw pmpaddr0, t0
  la t0, shared + 4
  srli t0, t0, 2
  csrw pmpaddr1, t0
  la t0, code_guard + 4
  srli t0, t0, 2
  csrw pmpaddr2, t0
  li t0, ((PMP_NA4_LOCKED | PMP_R) << 16) | ((PMP_NA4_LOCKED | PMP_R) << 8) | PMP_NA4_LOCKED
  csrw pmpcfg0, t0
  ret

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)

  # Doubleword whose second word has no permission
  la s0, guard
  ld a1, 0(s0)
  mv a2, t6
  li t6, 0
  lw a3, 0(s0)
  mv a4, t6
  lw a5, 4(s0)
  mv a6, t6
  li t6, 0
  sd a1, 0(s0)
  mv a7, t6
  li t6, 0
  sw a3, 0(s0)
  lh s2, 2(s0)
  mv s3, t6

  # Doubleword that only partly matches a read-only entry: it fails,
  # although both words may be read
  la s1, shared
  ld s4, 0(s1)
  mv s5, t6
  li t6, 0
  lw s6, 4(s1)
  mv s7, t6
  sw s6, 4(s1)
  mv s8, t6
  li t6, 0
  sd s6, 0(s1)
  mv s9, t6
  li t6, 0

  # A 4-byte instruction whose second half may not be executed
  call code_guard
  mv s10, t6

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # The handler steps over the 4-byte instruction and then the 2-byte one
  # inside the granule, and the return lies beyond it
  .balign 8
code_guard:
  .option push
  .option rvc
  c.nop
  .option norvc
  addi s11, s11, 1
  .option rvc
  c.nop
  ret
  .option pop

  .data
  .align 3
guard:
  .dword 0x1111222233334444
shared:
  .dword 0x5555666677778888

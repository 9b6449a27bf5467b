#include "enc_test.h"
#define LINES 32

  # A load, then a store to the loaded line whose address waits for the
  # load's data, in 32 lines. Run with every ReadNotSharedDirty granted
  # IsShared or PassDirty, so the stores to the lines granted shared ask
  # for ownership with CleanUnique.
  .option norvc
  .text
  .globl main
main:
  la a0, coh_lines
  li a1, LINES
1:
  ld t0, 0(a0)
  andi t2, t0, 0
  add t2, t2, a0
  addi t1, t0, 1
  sd t1, 8(t2)
  addi a0, a0, 64
  addi a1, a1, -1
  bnez a1, 1b

  # Every stored word, read back
  la a0, coh_lines
  li a1, LINES
  li a2, 0
2:
  ld t0, 8(a0)
  add a2, a2, t0
  addi a0, a0, 64
  addi a1, a1, -1
  bnez a1, 2b
  ENC_CHECK(a2, LINES * (LINES + 1) / 2, 1)
  ENC_PASS

  .data
  .align 6
coh_lines:
  .set index, 0
  .rept LINES
  .dword index
  .dword 0
  .align 6
  .set index, index + 1
  .endr

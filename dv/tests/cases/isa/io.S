#include "enc_test.h"
#define IO_BASE 0x40000000
  .text
  .globl main
main:
  li s0, IO_BASE
  li a0, 0xcafef00d12345678
  sd a0, 0(s0)
  sw a0, 8(s0)
  sh a0, 12(s0)
  sb a0, 15(s0)
  ld a1, 0(s0)
  lw a2, 8(s0)
  lhu a3, 12(s0)
  lbu a4, 15(s0)
  # I/O access in a group with other work
  addi a5, a1, 1
  sd a5, 16(s0)
  addi a6, a5, 1
  ld a7, 16(s0)
  li a0, 0
  ret

#include "enc_test.h"
  .text
  .globl main
main:
  li a0, 0x0123456789abcdef
  li a1, -3
  add a2, a0, a1
  sub a3, a0, a1
  sll a4, a0, a1
  srl a5, a0, a1
  sra a6, a1, a1
  slt a7, a1, a0
  sltu s1, a1, a0
  xor s2, a0, a1
  or s3, a0, a1
  and s4, a0, a1
  addw s5, a0, a1
  subw s6, a0, a1
  sllw s7, a0, a1
  srlw s8, a0, a1
  sraw s9, a0, a1
  addi s10, a0, -2048
  addiw s11, a0, 2047
  slli t0, a0, 63
  srli t1, a0, 1
  srai t2, a1, 17
  slliw t3, a0, 31
  srliw t4, a0, 7
  sraiw a2, a0, 31
  lui a3, 0xfffff
  auipc a4, 0x12345
  sltiu a5, a1, -1
  slti a6, a1, 0
  andi a7, a0, -256
  xori s1, a0, -1
  ori s2, a0, 0x7ff
  # Back-to-back dependent chain
  add a0, a0, a0
  add a0, a0, a0
  add a0, a0, a0
  sub a0, a0, a1
  li a0, 0
  ret

#include "enc_test.h"
  .text
  .globl main
main:
  addi sp, sp, -32
  c.li a0, 5
  c.addi a0, 3
  c.mv a1, a0
  c.add a1, a0
  c.slli a1, 2
  c.srli a1, 1
  c.andi a1, 6
  c.sub a1, a0
  c.xor a1, a0
  c.or a1, a0
  c.and a1, a0
  c.addw a1, a0
  c.subw a1, a0
  c.lui a2, 0x12
  c.sdsp a1, 8(sp)
  c.swsp a0, 16(sp)
  c.ldsp a3, 8(sp)
  c.lwsp a4, 16(sp)
  c.addi4spn s0, sp, 8
  c.sd a1, 8(s0)
  c.ld a5, 8(s0)
  c.sw a0, 0(s0)
  c.lw a2, 0(s0)
  c.beqz a0, 1f
  c.bnez a0, 1f
  c.nop
1:
  c.j 2f
  c.nop
2:
  c.addi16sp sp, 32
  li a0, 0
  ret

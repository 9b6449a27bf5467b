#include "enc_test.h"
#define PASSES 6
#define DEPTH  20
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, PASSES
  li s1, 0

pass:
  # Recursion deeper than the return stack
  li a0, DEPTH
  call sum_down
  add s1, s1, a0

  # Nested calls, 2-byte and 4-byte
  call outer
  add s1, s1, a0

  # Indirect calls that cycle through four targets
  li s2, 0
1:
  andi t0, s2, 3
  slli t0, t0, 3
  la t1, handlers
  add t1, t1, t0
  ld t2, 0(t1)
  mv a0, s2
  jalr t2
  add s1, s1, a0
  addi s2, s2, 1
  li t0, 16
  bne s2, t0, 1b

  # Indirect jumps through a table, not calls
  li s3, 0
2:
  andi t0, s3, 1
  slli t0, t0, 3
  la t1, cases
  add t1, t1, t0
  ld t2, 0(t1)
  jr t2
case_even:
  addi s1, s1, 3
  j 3f
case_odd:
  addi s1, s1, 5
3:
  addi s3, s3, 1
  li t0, 12
  bne s3, t0, 2b

  addi s0, s0, -1
  bnez s0, pass

  # Per pass: 210 + 7 + (16 * 15 / 2 + 4 * (1 + 2 + 3 + 4)) + 6 * 3 + 6 * 5
  ENC_CHECK(s1, PASSES * (210 + 7 + 160 + 48), 1)
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

# Sum of a0 down to 1
sum_down:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  call sum_down
  ld t0, 0(sp)
  add a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
1:
  ret

outer:
  addi sp, sp, -16
  sd ra, 8(sp)
  la t0, inner
  c.jalr t0
  addi a0, a0, 4
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

inner:
  addi sp, sp, -16
  sd ra, 8(sp)
  jal ra, leaf
  addi a0, a0, 2
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

leaf:
  li a0, 1
  ret

handler_0:
  addi a0, a0, 1
  ret
handler_1:
  addi a0, a0, 2
  ret
handler_2:
  addi a0, a0, 3
  ret
handler_3:
  addi a0, a0, 4
  ret

  .data
  .align 3
handlers:
  .dword handler_0, handler_1, handler_2, handler_3
cases:
  .dword case_even, case_odd

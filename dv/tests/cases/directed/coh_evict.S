#include "enc_test.h"
#define LINES 12
#define PASSES 6
#define WAY_STRIDE 4096

  # Twelve lines of one D-cache set, written in every pass, so dirty victims
  # keep leaving for the eviction buffer. Run with the L2 snooping each
  # WriteBack's line before taking its AW: ReadOnce alone (a victim must
  # answer IsShared or the L2 drops its WriteBack), or an invalidating snoop
  # and then ReadOnce (the victim must stop answering). Every load of the
  # last pass is compared, so lost data shows.
  .text
  .globl main
main:
  la s0, victims
  li s1, PASSES
  li s2, 0
1:
  mv t0, s0
  li t1, LINES
2:
  ld t2, 0(t0)
  add t2, t2, s1
  addi t2, t2, 3
  sd t2, 0(t0)
  sd s1, 56(t0)
  add s2, s2, t2
  li t3, WAY_STRIDE
  add t0, t0, t3
  addi t1, t1, -1
  bnez t1, 2b
  addi s1, s1, -1
  bnez s1, 1b

  # Read everything back
  mv t0, s0
  li t1, LINES
  li a1, 0
3:
  ld t2, 0(t0)
  add a1, a1, t2
  ld t2, 56(t0)
  add a1, a1, t2
  li t3, WAY_STRIDE
  add t0, t0, t3
  addi t1, t1, -1
  bnez t1, 3b
  li a0, 0
  ret

  .bss
  .align 12
victims:
  .zero WAY_STRIDE * LINES

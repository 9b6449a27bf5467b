#include "enc_test.h"
#include "fetch_chunk.h"
#define TARGET 0x80700000
#define COPY_DWORDS 10
#define CALLS 3
  .option norvc
  .option norelax
  .text

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s2, 0
  li a3, 0

  # Each pair runs the old routine, then the new one copied over it
  la a0, r_cj
  call run_version
  la a0, r_addi
  call run_version
  la a0, r_cj
  call run_version
  la a0, r_jal
  call run_version
  la a0, r_cj
  call run_version
  la a0, r_ret
  call run_version
  la a0, r_cj
  call run_version
  la a0, r_jalr
  call run_version
  la a0, r_addi
  call run_version
  la a0, r_cjr_a2
  call run_version
  la a0, r_jal
  call run_version
  la a0, r_cjr_ra
  call run_version
  la a0, r_bne
  call run_version
  la a0, r_cbeqz
  call run_version
  la a0, r_bne
  call run_version

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  # Copy the routine at a0 to TARGET, FENCE.I and call it CALLS times
run_version:
  li t0, TARGET
  li t1, COPY_DWORDS
1:
  ld t2, 0(a0)
  sd t2, 0(t0)
  addi a0, a0, 8
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 1b
  fence.i
  mv s1, ra
  li s3, CALLS
2:
  li t0, TARGET
  jalr ra, 0(t0)
  addi s3, s3, -1
  bnez s3, 2b
  mv ra, s1
  ret

  # ROUTINES
  CHUNK_CJ r_cj
  CHUNK_ADDI r_addi
  CHUNK_JAL r_jal
  CHUNK_RET r_ret
  CHUNK_JALR r_jalr
  CHUNK_CJR_A2 r_cjr_a2
  CHUNK_CJR_RA r_cjr_ra
  CHUNK_BNE r_bne
  CHUNK_CBEQZ r_cbeqz
  .balign 128

#include "enc_test.h"
#define LINE 0x80610000

  # A store whose ownership read the L2 refuses 3 cycles after taking it,
  # while six dependent divides ahead hold the store's group: the store
  # takes a precise store access fault with its address in mtval, and no
  # record is written. Eight rounds, with 0 to 7 NOPs ahead of the divides
  # to move the group boundaries. The refused line is never installed, so
  # every round misses. Runs with the L2 answering every ReadUnique of LINE
  # with SLVERR.
  .option norvc
  .text
  .globl main
main:
  li s2, LINE
  li s3, -1
  li s4, 3

  .globl enc_free_store_begin
enc_free_store_begin:
  j store_body

#include "store_error.h"

  # One round behind pad NOPs
  .macro STORE_ROUND
  li a7, SERVICE_ARM
  ecall
  .rept pad
  nop
  .endr
  li s3, -1
  .rept 6
  divu s3, s3, s4
  .endr
1:
  sd a1, 8(s2)
  li a7, SERVICE_CHECK
  li a1, CAUSE_STORE
  addi a2, s2, 8
  la a3, 1b
  ecall
  bnez a0, store_error_failed
  .endm

store_body:
  # Translation of the page ahead of the stores, from another line
  ld t0, 0x400(s2)
  .set pad, 0
  .rept 8
  li a1, 0x1122334455667788 + pad
  STORE_ROUND
  .set pad, pad + 1
  .endr
  .globl enc_free_store_end
enc_free_store_end:
  STORE_ERROR_CLEAR
  ret

  # Exits the reference never takes
store_error_unexpected:
  li a0, 1
  j enc_exit
store_error_failed:
  addi a0, a0, 2
  j enc_exit

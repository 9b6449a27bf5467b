#include "enc_test.h"
#define LINE 0x80610000

  # A store whose ownership read the L2 refuses 3 cycles after taking it,
  # while six dependent divides ahead hold the store's group: the store
  # takes a precise store access fault with its address in mtval, and no
  # record is written. Runs with the L2 answering every ReadUnique of LINE
  # with SLVERR.
  .option norvc
  .text
  .globl main
main:
  li s2, LINE
  li a1, 0x1122334455667788
  li s3, -1
  li s4, 3

  .globl enc_free_store_begin
enc_free_store_begin:
  j store_body

#include "store_error.h"

store_body:
  # Translation of the page ahead of the store, from another line
  ld t0, 0x400(s2)
  li a7, SERVICE_ARM
  ecall

  .rept 6
  divu s3, s3, s4
  .endr
store_error_store:
  sd a1, 8(s2)

  li a7, SERVICE_CHECK
  li a1, CAUSE_STORE
  addi a2, s2, 8
  la a3, store_error_store
  ecall
  bnez a0, store_error_failed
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

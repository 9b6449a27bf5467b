#include "enc_test.h"
#define LINE       0x80600000
#define WAIT_BOUND 4000

  # A completed store whose ownership read the L2 refuses after 300 cycles,
  # when the store waits at the SQ head: the store is dropped, the record
  # names its line, the FENCE behind it completes and the bus error
  # interrupt is taken. Runs with the L2 answering every ReadUnique of LINE
  # with SLVERR.
  .option norvc
  .text
  .globl main
main:
  li s2, LINE
  li a1, 0x1122334455667788
  li s4, 0

  .globl enc_free_store_begin
enc_free_store_begin:
  j store_body

#include "store_error.h"

store_body:
  # Translation of the page ahead of the store, from another line
  ld s3, 0x400(s2)
  li a7, SERVICE_ARM
  ecall

  sd a1, 8(s2)
  .rept 30
  add s4, s4, s2
  .endr
  fence

  # Interrupt within the bound, then the line without the store
  li s3, WAIT_BOUND
1:
  bnez s10, 2f
  addi s3, s3, -1
  bnez s3, 1b
2:
  bnez s9, 3f
  ld s4, 8(s2)
  bnez s4, store_error_kept
3:
  li a7, SERVICE_CHECK
  li a1, CAUSE_BUS
  li a2, BUS_RECORD | LINE
  li a3, 0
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
store_error_kept:
  li a0, 2
  j enc_exit
store_error_failed:
  addi a0, a0, 2
  j enc_exit

#ifndef FETCH_CHUNK_H
#define FETCH_CHUNK_H

// Routines of 128 bytes whose instruction at offset 0x1e is the last
// halfword of the fetch chunk at 0x10. Each adds to s2, finds the address
// of offset 0x40 in a2 and returns to ra. The conditional forms are taken
// with a2 nonzero and a3 zero. Assembled with norvc, so every compressed
// instruction is written out.

  .macro CNOP count
  .rept \count
  .2byte 0x0001
  .endr
  .endm

  .macro COMPRESSED insn:vararg
  .option push
  .option rvc
  \insn
  .option pop
  .endm

  .macro CHUNK_HEAD name
  .balign 128
\name:
  addi s2, s2, 2000
  CNOP 9
  auipc a2, 0
  addi a2, a2, 42
  .endm

  // Padding of 12 halfwords after a 2-byte instruction at 0x1e, 11 after a
  // 4-byte one, puts the target at 0x40
  .macro CHUNK_TAIL name, pad
  addi s2, s2, 1
  addi s2, s2, 2
  CNOP \pad
\name\()_target:
  addi s2, s2, 16
  jalr x0, 0(ra)
  .endm

  .macro CHUNK_CJ name
  CHUNK_HEAD \name
  COMPRESSED c.j \name\()_target
  CHUNK_TAIL \name, 12
  .endm

  .macro CHUNK_ADDI name
  CHUNK_HEAD \name
  addi x0, x0, 0
  CHUNK_TAIL \name, 11
  .endm

  .macro CHUNK_JAL name
  CHUNK_HEAD \name
  jal x0, \name\()_target
  CHUNK_TAIL \name, 11
  .endm

  .macro CHUNK_RET name
  CHUNK_HEAD \name
  jalr x0, 0(ra)
  CHUNK_TAIL \name, 11
  .endm

  .macro CHUNK_JALR name
  CHUNK_HEAD \name
  jalr x0, 0(a2)
  CHUNK_TAIL \name, 11
  .endm

  .macro CHUNK_CJR_A2 name
  CHUNK_HEAD \name
  COMPRESSED c.jr a2
  CHUNK_TAIL \name, 12
  .endm

  .macro CHUNK_CJR_RA name
  CHUNK_HEAD \name
  COMPRESSED c.jr ra
  CHUNK_TAIL \name, 12
  .endm

  .macro CHUNK_BNE name
  CHUNK_HEAD \name
  bne a2, x0, \name\()_target
  CHUNK_TAIL \name, 11
  .endm

  .macro CHUNK_CBEQZ name
  CHUNK_HEAD \name
  COMPRESSED c.beqz a3, \name\()_target
  CHUNK_TAIL \name, 12
  .endm

#endif

OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text.init : { *(.text.init) } > ram
  .text : { *(.text .text.*) } > ram

  . = ALIGN(64);
  .tohost : { *(.tohost) } > ram

  . = ALIGN(64);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ram

  . = ALIGN(64);
  .data : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  . = ALIGN(64);
  .bss (NOLOAD) : {
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
  } > ram

  . = ALIGN(4096);
  . = . + 0x4000;
  __stack_top = .;
  _end = .;

  /* Guest entry, on the image's own pages */
  .enc_guest __stack_top : { *(.enc_guest) } > ram

  /* Supervisor code and page tables of the lower-mode runs */
  .enc_boot ALIGN(0x200000) : {
    enc_boot_base = .;
    *(.enc_boot)
  } > ram
  .enc_tables ALIGN(4096) (NOLOAD) : { *(.enc_tables) } > ram
  enc_boot_end = .;
  .enc_gtables ALIGN(16384) (NOLOAD) : { *(.enc_gtables) } > ram
  ASSERT(enc_boot_end - enc_boot_base <= 16 * 4096,
         "the supervisor region outgrows its mapped pages")
}

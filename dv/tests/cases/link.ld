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
}

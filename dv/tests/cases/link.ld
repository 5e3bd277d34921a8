OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ext (rx) : ORIGIN = 0x80000000, LENGTH = 1M
  spm (rw) : ORIGIN = 0x10000000, LENGTH = 448K
}

SECTIONS
{
  .text : { *(.text.init) *(.text .text.*) } > ext
  .farcode 0x80010000 : { *(.farcode) } > ext

  /* Harts cannot load from external memory, so constants live in the window. */
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > spm
  .data : {
    *(.data .data.* .sdata .sdata.*)
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > spm

  __stack_top = 0x10078000;
}

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
    *(.rodata .rodata.*)
    . = ALIGN(16);
  }

  /* the testbench answers fetches of 0x8007_F000 to 0x8007_FFFF with an error */
  . = 0x8007EF00;
  .errline : {
    *(.errline)
    . = ALIGN(16);
  }

  . = 0x10001000;
  .data : {
    *(.data .data.*)
    *(.sdata .sdata.*)
    . = ALIGN(16);
  }
  .bss : {
    *(.bss .bss.*)
    *(.sbss .sbss.*)
    . = ALIGN(16);
  }

  . = 0x1007FF00;
  .tohost : {
    *(.tohost)
  }
}

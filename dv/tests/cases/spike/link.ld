/* Spike test program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }

  /* Keep the host words on a line of their own */
  . = ALIGN(64);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(64);
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }
  .data : {
    *(.data .data.* .sdata .sdata.*)
  }
  .bss : {
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(64);
    . += 0x2000;
    stack_top = .;
  }
  _end = .;
}

/* Test program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }

  . = ALIGN(0x1000);
  .tohost : {
    *(.tohost)
  }

  . = ALIGN(0x1000);
  .data : {
    *(.data .data.*)
    *(.sdata .sdata.*)
    *(.rodata .rodata.*)
  }

  .bss (NOLOAD) : {
    *(.bss .bss.*)
    *(.sbss .sbss.*)
  }

  . = ALIGN(0x1000);
  .stack (NOLOAD) : {
    . += 0x4000;
    stack_top = .;
  }
  _end = .;
}

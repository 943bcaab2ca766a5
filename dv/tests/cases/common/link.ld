/* Memory map of the bare-metal test programs */
OUTPUT_ARCH("riscv")
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }
  . = ALIGN(4096);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .tohost : { *(.tohost) }
  .bss (NOLOAD) : {
    . = ALIGN(8);
    _bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    _bss_end = .;
  }
  . = ALIGN(16);
  . = . + 0x10000;
  _stack_top = .;
}

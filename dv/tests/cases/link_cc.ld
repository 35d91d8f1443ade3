/* link_cc.ld: control-core firmware. Code at the ITCM base (the boot_addr strap of the
 * top-level tests), data in the control core's DTCM area above the mailbox page, stack at the
 * top of the bring-up configuration's DTCM (inside its private window). */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00000000, LENGTH = 0x1000
  DTCM (rw) : ORIGIN = 0x00100900, LENGTH = 0x500
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ITCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  __stack_top = 0x00101000;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

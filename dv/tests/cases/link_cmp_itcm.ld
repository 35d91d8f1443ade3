/* link_cmp_itcm.ld: compute program running from the TCMs. Code from ITCM offset 0x2000 (the
 * instruction-set simulator models no memory below 0x2000: debug module and boot ROM), data and
 * stacks in the DTCM below the mailbox page, tohost in the mailbox page. Main configuration
 * only (the bring-up ITCM is 4 KB). */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00002000, LENGTH = 0x6000
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DTCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

/* link_cmp_ext.ld: compute program running from cacheable external memory (segment 8,
 * 0x8000_0000): code, constants, data and .bss there, stacks in the DTCM below the mailbox page,
 * tohost in the mailbox page. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  EXT (rwx) : ORIGIN = 0x80000000, LENGTH = 0x100000
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > EXT
  .rodata : { . = ALIGN(32); *(.rodata .rodata.* .srodata .srodata.*) } > EXT
  .data : { . = ALIGN(32); *(.data .data.* .sdata .sdata.*) } > EXT
  .bss (NOLOAD) : { . = ALIGN(32); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > EXT
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

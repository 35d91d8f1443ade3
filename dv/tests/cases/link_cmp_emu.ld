/* link_cmp_emu.ld: compute program of the error-management test. Code from ITCM offset 0x2000,
 * the register-file entry at EMU_RF_ENTRY (emu_test.h), the cache-test lines in cacheable
 * external memory (segment 8), data in the DTCM below the mailbox page (the stacks of
 * crt0_cmp.S), tohost in the mailbox page. Main configuration only. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00002000, LENGTH = 0x4000
  RFENTRY (rx) : ORIGIN = 0x00006000, LENGTH = 0x100
  EXTD (rw) : ORIGIN = 0x80010000, LENGTH = 0x800
  EXTC (rx) : ORIGIN = 0x80020000, LENGTH = 0x800
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .rf_entry : { KEEP(*(.rf_entry)) } > RFENTRY
  .ext_data : { KEEP(*(.ext_data_dc)) . = 0x400; KEEP(*(.ext_data_tag)) } > EXTD
  .ext_code : { KEEP(*(.ext_code_ic)) . = 0x400; KEEP(*(.ext_code_tag)) } > EXTC
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DTCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

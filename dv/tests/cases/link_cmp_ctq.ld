/* link_cmp_ctq.ld: compute program of the context-queue test, from the ITCM. Code from ITCM
 * offset 0x2000, the driver's restore routine (section .text.idscp_ctq_restore, sw/idscp_drv.c)
 * in a region of its own at 0x6E00 + CTQ_PLACE (0, 2, 4 or 6, --defsym of programs.mk; 0 when
 * not defined: its offset from an 8-byte boundary, and no other code moves with it), the resume
 * and context-load code at the fixed addresses of ctq_test.h (CTQ_RESUME_PC, CTQ_LOAD_PC =
 * CTQ_RESUME_PC + 0x100), data and stacks in the DTCM below the mailbox page, tohost in the
 * mailbox page. Main configuration only. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00002000, LENGTH = 0x4E00
  RESTORE (rx) : ORIGIN = 0x00006E00, LENGTH = 0x200
  RESUME (rx) : ORIGIN = 0x00007000, LENGTH = 0x1000
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
}
SECTIONS
{
  /* Before .text: the first pattern that names a section takes it. */
  .ctq_restore : { . = . + (DEFINED(CTQ_PLACE) ? CTQ_PLACE : 0);
                   KEEP(*(.text.idscp_ctq_restore)) } > RESTORE
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .resume : { KEEP(*(.resume)) } > RESUME
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DTCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(128); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

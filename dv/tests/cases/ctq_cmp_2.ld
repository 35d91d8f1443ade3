/* ctq_cmp_2.ld: compute program of the context-queue test in bringup-min (ctq_test.h with
 * CTQ_BRINGUP_MIN). The 4 KB ITCM holds the control-core firmware below 0xC00, so the program's
 * code is in cacheable external memory (segment 8, from 0x8000_0000) except the driver's restore
 * routine (.text.idscp_ctq_restore at 0xC00: the broadcast wait and the pops) and the resume and
 * context-load code at the fixed addresses CTQ_RESUME_PC and CTQ_LOAD_PC = CTQ_RESUME_PC + 0x100,
 * which stay in the ITCM as in server-main. Data and stacks in the DTCM below the mailbox page,
 * tohost in the mailbox page. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  FAST (rx) : ORIGIN = 0x00000C00, LENGTH = 0x100
  RESUME (rx) : ORIGIN = 0x00000D00, LENGTH = 0x300
  EXT (rx) : ORIGIN = 0x80000000, LENGTH = 0x10000
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
}
SECTIONS
{
  .fast : { KEEP(*(.text.idscp_ctq_restore)) } > FAST
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > EXT
  .resume : { KEEP(*(.resume)) } > RESUME
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DTCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(128); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

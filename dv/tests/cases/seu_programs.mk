# seu_programs.mk: build rules of the programs of the single-event-upset campaign (included
# from the root Makefile after programs.mk; see doc/seu.rst). seu_cc is the supervision
# firmware of the control core, seu_crc the CRC32 workload of compute harts 1..4 (cacheable
# external memory). The compute results are checked by the testbench, not against Spike (an
# upset or a restart changes the hart's instruction stream).
$(eval $(call sw_program,seu_cc,CC,link_cc.ld,crt0_cc.S seu_cc.c,,$(SW_DRV)))
$(eval $(call sw_program,seu_crc,CMP,link_cmp_ext.ld,crt0_cmp.S seu_crc.c,-DCMP_HARTS=0x1E))
$(SW_OUT)/seu_cc.elf $(SW_OUT)/seu_crc.elf: $(SW_SRC)/seu_test.h $(SW_SRC)/crc32.h

# wb_programs.mk: programs of the write-back D-cache tests (top_wb_*, server-main; constants of
# wb_test.h), included from programs.mk. The firmware wb_cc_<n> maps the write-back segments,
# starts the compute harts of its build and runs the flush-all command after they are done.
# Spike's memory holds the mailbox page, the code segment, the device page and the two
# write-back segments' buffers. wb_cbo uses the Zicbom instructions: it is built with zicbom in
# -march, and Spike runs it with zicbom in its ISA string (beside the bit-manipulation
# extensions of server-main) and its cache-block size option set to the D-cache's 32-byte line.
SPIKE_MEM_WB_LOW := 0x100000:0x1000,0x80000000:0x100000,0x90000000:0x1000
SPIKE_MEM_WB := $(SPIKE_MEM_WB_LOW),0xC0000000:0x1000,0xD0000000:0x10000
SW_ARCH_CMP_CBO := -march=rv32imac_zicsr_zifencei_zicbom -mabi=ilp32
SPIKE_ISA_CBO := $(SPIKE_ISA_ZB)_zicbom
SPIKE_CBO_BLOCK := 32

$(eval $(call sw_program,wb_cc_4,CC,link_cc.ld,crt0_cc.S wb_cc.c,\
  -DCMP_ENTRY=0x80000000u -DCMP_HARTS=0x1Eu -DWB_EXCL))
$(eval $(call sw_program,wb_cc_1,CC,link_cc.ld,crt0_cc.S wb_cc.c,\
  -DCMP_ENTRY=0x80000000u -DCMP_HARTS=0x2u -DWB_EXCL))
$(eval $(call sw_program,wb_mt_4,CMP,link_cmp_ext.ld,crt0_cmp.S wb_mt.c,-DCMP_HARTS=0x1E))
$(eval $(call sw_spike,wb_mt_4,$(SPIKE_MEM_WB),1 2 3 4))
$(eval $(call sw_program,wb_fence_1,CMP,link_cmp_ext.ld,crt0_cmp.S wb_fence.c,))
$(eval $(call sw_spike,wb_fence_1,$(SPIKE_MEM_WB)))
$(eval $(call sw_program,wb_excl_1,CMP,link_cmp_ext.ld,crt0_cmp.S wb_excl.c,))
$(eval $(call sw_spike,wb_excl_1,$(SPIKE_MEM_WB)))
$(eval $(call sw_program,wb_cbo_1,CMP_CBO,link_cmp_ext.ld,crt0_cmp.S wb_cbo.c,))
# A store to the reserved line between LR.W and SC.W (top_wb_excl_st; model only: the SC's
# outcome is the subordinate's).
$(eval $(call sw_program,wb_excl_st_1,CMP,link_cmp_ext.ld,crt0_cmp.S wb_excl_st.c,))
# LR.W right behind a store of its hart to the word (top_wb_excl_ord; model only).
$(eval $(call sw_program,wb_excl_ord_1,CMP,link_cmp_ext.ld,crt0_cmp.S wb_excl_ord.c,))
SW_OUT_WB_DEPS := $(SW_SRC)/wb_test.h $(SW_SRC)/wb_programs.mk
$(SW_OUT)/wb_cc_4.elf $(SW_OUT)/wb_cc_1.elf $(SW_OUT)/wb_mt_4.elf $(SW_OUT)/wb_fence_1.elf \
  $(SW_OUT)/wb_excl_1.elf $(SW_OUT)/wb_cbo_1.elf $(SW_OUT)/wb_excl_st_1.elf \
  $(SW_OUT)/wb_excl_ord_1.elf: $(SW_OUT_WB_DEPS)

# Spike commit log of wb_cbo_1 (hart 1, M mode): the one log of the program (server-main).
SW_SPIKE_PROGRAMS += wb_cbo_1
$(SW_OUT)/wb_cbo_1.spike.log: $(SW_OUT)/wb_cbo_1.elf $(SPIKE)
	@rc=0; timeout $(SPIKE_TIMEOUT) $(SPIKE) --isa=$(SPIKE_ISA_CBO) --blocksz=$(SPIKE_CBO_BLOCK) \
	  --priv=m --hartids=1 -p1 --instructions=$(SPIKE_MAX_INSNS) -m$(SPIKE_MEM_WB) \
	  --log-commits $< > $@.out 2> $@.tmp || rc=$$?; \
	if [ $$rc -ne 0 ]; then \
	  echo "spike: wb_cbo_1 ($(SPIKE_ISA_CBO)) exited with status $$rc (see $@.tmp)"; exit 1; fi; \
	mv $@.tmp $@
sw.wb_cbo_1: $(SW_OUT)/wb_cbo_1.spike.log
# Debug system-bus reads of a write-back line (top_wb_dbg; model only: the hart waits for the
# testbench).
$(eval $(call sw_program,wb_dbg_1,CMP,link_cmp_ext.ld,crt0_cmp.S wb_dbg.c,))
$(SW_OUT)/wb_dbg_1.elf: $(SW_OUT_WB_DEPS)

# rcv_programs.mk: build rules of the programs of the recovery tests (top_rcv_*, server-main;
# included from programs.mk). cc_rcv is the firmware that starts compute harts 1..4 and serves
# the testbench's commands (rcv_test.h); rcv_crc runs the CRC32 passes on harts 1..4 from
# cacheable external memory with the Spike log of the four harts (one Spike run, harts 1..4);
# rcv_crc_long has more passes, for the tests that roll back many times. cc_rcv_wb maps segment 8
# write-back (top_rcv_wb).
$(eval $(call sw_program,cc_rcv,CC,link_cc.ld,crt0_cc.S cc_rcv.c,\
  -DCMP_HARTS=0x1Eu -DIDSCP_CTQ_ENTRIES=16u,$(SW_DRV)))
$(eval $(call sw_program,rcv_crc,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_crc.c,\
  -DCMP_HARTS=0x1E -DPASSES=16,$(SW_DRV)))
$(eval $(call sw_spike,rcv_crc,$(SPIKE_MEM_EXT),1 2 3 4))
$(eval $(call sw_program,rcv_crc_long,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_crc.c,\
  -DCMP_HARTS=0x1E -DPASSES=32,$(SW_DRV)))
$(eval $(call sw_spike,rcv_crc_long,$(SPIKE_MEM_EXT),1 2 3 4))
# The same firmware with segment 8 write-back and a flush-all after the harts are done
# (top_rcv_wb).
$(eval $(call sw_program,cc_rcv_wb,CC,link_cc.ld,crt0_cc.S cc_rcv.c,\
  -DCMP_HARTS=0x1Eu -DIDSCP_CTQ_ENTRIES=16u -DRCV_WB,$(SW_DRV)))
# Firmware for harts 1 and 2 (rcv_hold) and for hart 1 alone (rcv_seq).
$(eval $(call sw_program,cc_rcv2,CC,link_cc.ld,crt0_cc.S cc_rcv.c,\
  -DCMP_HARTS=0x6u -DIDSCP_CTQ_ENTRIES=16u,$(SW_DRV)))
$(eval $(call sw_program,cc_rcv1,CC,link_cc.ld,crt0_cc.S cc_rcv.c,\
  -DCMP_HARTS=0x2u -DIDSCP_CTQ_ENTRIES=16u,$(SW_DRV)))
# Held stores (top_rcv_hold): no Spike log (the program's path depends on the rollback).
$(eval $(call sw_program,rcv_hold,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_hold.c,-DCMP_HARTS=0x6,\
  $(SW_DRV)))
# Commit points of the accesses that the recovery chapter lists (top_rcv_seq): hart 1 alone, no
# Spike log (the device and uncached loads read the testbench's AXI memory).
$(eval $(call sw_program,rcv_seq,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_seq.S,,$(SW_DRV)))
# Full recovery buffer (top_rcv_full): hart 1 alone, with its Spike log.
$(eval $(call sw_program,rcv_full,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_full.S,,$(SW_DRV)))
$(eval $(call sw_spike,rcv_full,$(SPIKE_MEM_EXT)))
# SECDED of the recovery log and the checkpoint file (top_rcv_ecc): harts 1..4, each started
# alone by the testbench, no Spike log (the program waits in WFIs for the testbench's ROLLBACK
# commands; Spike's WFI waits for an interrupt).
$(eval $(call sw_program,rcv_ecc,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_ecc.S,-DCMP_HARTS=0x1E,\
  $(SW_DRV)))
# Random programs on harts 1..4 at once with rollbacks (top_rcv_rand): the generator's
# multi-hart streams with traps (SW_RAND_MT, programs.mk), one Spike process per hart.
$(eval $(call sw_rand,rand_rcv_1,CMP,link_cmp_ext.ld,$(SW_RAND_MT) --seed 21))
$(eval $(call sw_spike_each,rand_rcv_1,$(SPIKE_MEM_RAND_MT),1 2 3 4))
$(eval $(call sw_rand,rand_rcv_2,CMP,link_cmp_ext.ld,$(SW_RAND_MT) --seed 22))
$(eval $(call sw_spike_each,rand_rcv_2,$(SPIKE_MEM_RAND_MT),1 2 3 4))
# Redundant-thread smoke test (top_rtm_smoke, firmware cc_rtm_p1 of rtm_programs.mk): pair (1, 2)
# in redundant mode is one thread, whose id is hart 1's, beside harts 3 and 4, so the program is
# built for the threads 1, 3 and 4 (crt0_cmp.S: hart 1 waits for the exit words of threads 3
# and 4 only; the trailing hart, with hart 1's mhartid, stores to thread 1's exit word).
$(eval $(call sw_program,rcv_crc_p1,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_crc.c,\
  -DCMP_HARTS=0x1A -DPASSES=16,$(SW_DRV)))
$(eval $(call sw_spike,rcv_crc_p1,$(SPIKE_MEM_EXT),1 3 4))
# Checkpoint CSRs (top_rcv_csr): the CRC32 passes with the writable CSRs set first and read back
# after every pass, on harts 1..4 with the Spike log of the four harts.
$(eval $(call sw_program,rcv_csr,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_csr.c,\
  -DCMP_HARTS=0x1E -DPASSES=12,$(SW_DRV)))
$(eval $(call sw_spike,rcv_csr,$(SPIKE_MEM_EXT),1 2 3 4))
# Checkpoint CSR injection registers (top_rcv_csr_inj): rcv_csr.c with one CSR write of the
# hart's own checkpoint CSR word at the start of each pass (RCV_PASS_WRITE), on harts 1..4 with
# the Spike log of the four harts.
$(eval $(call sw_program,rcv_csr_inj,CMP,link_cmp_rcv.ld,crt0_cmp.S rcv_csr.c,\
  -DCMP_HARTS=0x1E -DPASSES=18 -DREPEAT=2 -DRCV_PASS_WRITE,$(SW_DRV)))
$(eval $(call sw_spike,rcv_csr_inj,$(SPIKE_MEM_EXT),1 2 3 4))

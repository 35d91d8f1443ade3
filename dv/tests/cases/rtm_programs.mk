# rtm_programs.mk: build rules of the programs of the redundant-thread tests (top_rtm_*,
# server-main; included from programs.mk). The compute programs are built for threads (CMP_HARTS
# = the thread ids, crt0_cmp.S): a pair in redundant-thread mode is one thread, whose id is its
# leading hart's; Spike runs one processor per thread, and both harts of a pair are compared with
# the processor of the leading hart's id.
#   cc_rtm_p1, rtm_work_p1: harts 1..4 started, pair (1,2) as thread 1, harts 3 and 4 alone;
#   cc_rtm_p2, rtm_work_p2: harts 1..4 started, pairs (1,2) and (3,4) as threads 1 and 3;
#   rtm_work_dtcm: as rtm_work_p1 with every thread's input buffer in the DTCM (RTM_INPUT_DTCM);
#   rtm_work_short: as rtm_work_p1 with three passes (a test that runs the program several times);
#   rtm_work_amo: as rtm_work_p1 with the atomics and CSR reads of RTM_ATOMIC (rtm_work.c).
$(eval $(call sw_program,cc_rtm_p1,CC,link_cc.ld,crt0_cc.S cc_rtm.c,\
  -DCMP_HARTS=0x1Eu -DTHREADS=0x1Au,$(SW_DRV)))
$(eval $(call sw_program,cc_rtm_p2,CC,link_cc.ld,crt0_cc.S cc_rtm.c,\
  -DCMP_HARTS=0x1Eu -DTHREADS=0x0Au,$(SW_DRV)))
$(eval $(call sw_program,rtm_work_p1,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_work.c,\
  -DCMP_HARTS=0x1A -DPASSES=8,$(SW_DRV)))
$(eval $(call sw_spike,rtm_work_p1,$(SPIKE_MEM_EXT),1 3 4))
$(eval $(call sw_program,rtm_work_p2,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_work.c,\
  -DCMP_HARTS=0x0A -DPASSES=8,$(SW_DRV)))
$(eval $(call sw_spike,rtm_work_p2,$(SPIKE_MEM_EXT),1 3))
$(eval $(call sw_program,rtm_work_short,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_work.c,\
  -DCMP_HARTS=0x1A -DPASSES=3,$(SW_DRV)))
$(eval $(call sw_spike,rtm_work_short,$(SPIKE_MEM_EXT),1 3 4))
SPIKE_MEM_RTM_DTCM := 0x100000:0x4000,0x80000000:0x100000
$(eval $(call sw_program,rtm_work_dtcm,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_work.c,\
  -DCMP_HARTS=0x1A -DPASSES=8 -DRTM_INPUT_DTCM,$(SW_DRV)))
$(eval $(call sw_spike,rtm_work_dtcm,$(SPIKE_MEM_RTM_DTCM),1 3 4))
# Atomics and non-deterministic CSR reads (top_rtm_atomic): as rtm_work_p1 with RTM_ATOMIC, whose
# words are in the DTCM.
$(eval $(call sw_program,rtm_work_amo,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_work.c,\
  -DCMP_HARTS=0x1A -DPASSES=8 -DRTM_ATOMIC,$(SW_DRV)))
$(eval $(call sw_spike,rtm_work_amo,$(SPIKE_MEM_RTM_DTCM),1 3 4))
# Interrupts (top_rtm_irq): pairs (1,2) and (3,4) as threads 1 and 3 take timer, software and
# external interrupts during eight passes (rtm_irq.c); Spike takes none, and maps the interrupt
# controller and timer blocks as plain memory for the set-up stores.
SPIKE_MEM_RTM_IRQ := 0x100000:0x1000,0x200000:0x2000,0x80000000:0x100000
$(eval $(call sw_program,rtm_irq_p2,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_work.c rtm_irq.c,\
  -DCMP_HARTS=0x0A -DPASSES=8 -DRTM_IRQ,$(SW_DRV)))
$(eval $(call sw_spike,rtm_irq_p2,$(SPIKE_MEM_RTM_IRQ),1 3))
# Mismatches (top_rtm_mismatch): pair (1,2) alone as thread 1 (rtm_mm.S), firmware cc_rtm_mm.
$(eval $(call sw_program,cc_rtm_mm,CC,link_cc.ld,crt0_cc.S cc_rtm.c,\
  -DCMP_HARTS=0x6u -DTHREADS=0x2u,$(SW_DRV)))
$(eval $(call sw_program,rtm_mm,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_mm.S,))
$(eval $(call sw_spike,rtm_mm,$(SPIKE_MEM_EXT)))
# CSR-address mismatch (top_rtm_csr_mismatch): pair (1,2) alone (firmware cc_rtm_mm), rtm_csr.S;
# no Spike log (its loop ends by a testbench write).
$(eval $(call sw_program,rtm_csr,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_csr.S,))
# CSR-write data and mark PC mismatches (top_rtm_csr_data): pair (1,2) alone (firmware cc_rtm_mm),
# rtm_csrdata.S; no Spike log (its loops end by testbench writes).
$(eval $(call sw_program,rtm_csrdata,CMP,link_cmp_rcv.ld,crt0_cmp.S rtm_csrdata.S,))
# Every program of these tests also follows rtm_test.h and the flags of this file.
RTM_PROGRAMS := cc_rtm_p1 cc_rtm_p2 cc_rtm_mm rtm_work_p1 rtm_work_p2 rtm_work_short rtm_work_dtcm \
  rtm_work_amo rtm_irq_p2 rtm_mm rtm_csr rtm_csrdata
$(addprefix $(SW_OUT)/,$(addsuffix .elf,$(RTM_PROGRAMS))): $(SW_SRC)/rtm_test.h \
  $(SW_SRC)/rtm_programs.mk

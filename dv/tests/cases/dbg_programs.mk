# dbg_programs.mk: programs of the debug-module test (included from programs.mk): the
# control-core firmware dbg_cc (ITCM) and the compute program dbg_cmp (external memory, every
# started compute hart). Compared with the reference model only: the debugger changes registers,
# CSRs and the PC of the harts, which a Spike run cannot follow.
$(eval $(call sw_program,dbg_cc,CC,link_cc.ld,dbg_cc.S,))
$(eval $(call sw_program,dbg_cmp,CMP,link_cmp_ext.ld,dbg_cmp.S,))

# m29: reset value of the source field of the registered error events
# (rtl/emu/idscp_emu_top.sv), bring-up (two record banks). Every reader of the field (the banks'
# source match and the winner's source) is qualified by the event's valid bit, which resets to
# 0; the payload is loaded from the input at every edge after reset, so the reset value is never
# observed.
# Proof: the registered events (and the banks' names for them) are not matched, so they form a
# sequential partition with their readers; the reset stays a free input (async2sync), and sby
# with PDR proves the outputs of every partition equal for every input sequence after any reset.
# The partitions are merged per bank, per register block and for the top level (five proofs;
# the default of one partition per matched bit takes far longer).
# rtl_lists: rtl/pkg.f rtl/common.f rtl/emu.f

[gold]
read_slang -D SYNTHESIS -f @GOLD_F@ -G Cfg=idscp_cfg_pkg::CfgBringupMin --top idscp_emu_top
prep -top idscp_emu_top

[gate]
read_slang -D SYNTHESIS -f @GATE_F@ -G Cfg=idscp_cfg_pkg::CfgBringupMin --top idscp_emu_top
prep -top idscp_emu_top

[match *]
gold-nomatch ev_q
gold-nomatch /gen_bank\[\d+\]\.u_bank\.ev_i/

[partition *]
merge /gen_bank\[0\]\..*/
merge /gen_bank\[1\]\..*/
merge /u_regs\..*/
merge /u_inject\..*/
merge /[^.]*/

[strategy sby]
use sby
engine abc pdr

# m01: reset value of the watchdog counter (rtl/wdt/idscp_wdt_aon.sv), bring-up (two compute
# harts). The counter is read only by the two expiry compares, which are gated by CTRL.enable;
# enable resets to 0 and the counter is forced to 0 while enable is 0, so from the first edge
# after reset both counters are 0 and the reset value is never observed.
# Proof: the counter and enable are not matched, so they form one sequential partition; both
# registers start at their reset values (init attributes, the mutated counter at its mutated
# reset value) and the reset stays a free input (async2sync), so any later reset returns both
# designs to that state. sby with PDR proves every partition's outputs equal for every input
# sequence.
# rtl_lists: rtl/pkg.f rtl/common.f rtl/wdt.f

[gold]
read_slang -D SYNTHESIS -f @GOLD_F@ -G NumCmp=2 --top idscp_wdt_aon
prep -top idscp_wdt_aon
setattr -set init 32'h00000000 w:count_q
setattr -set init 1'b0 w:enable_q

[gate]
read_slang -D SYNTHESIS -f @GATE_F@ -G NumCmp=2 --top idscp_wdt_aon
prep -top idscp_wdt_aon
setattr -set init 32'hffffffff w:count_q
setattr -set init 1'b0 w:enable_q

[match *]
gold-nomatch count_q
gold-nomatch enable_q

[strategy sby]
use sby
engine abc pdr

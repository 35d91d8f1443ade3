# Proof of idscp_prio_arb (doc/formal.rst); run from the repository root (make formal).
# Tasks <set>_ind: k-induction (smtbmc, yices); <set>_pdr: property-directed reachability
# (abc pdr), an independent second proof.
[tasks]
n1_ind n1 ind
n1_pdr n1 pdr
n4_ind n4 ind
n4_pdr n4 pdr
n7_ind n7 ind
n7_pdr n7 pdr

[options]
mode prove
ind: depth 1
timeout 120

[engines]
ind: smtbmc yices
pdr: abc pdr

[script]
n1: read_slang -f prio_arb.f -G N=1
n4: read_slang -f prio_arb.f -G N=4
n7: read_slang -f prio_arb.f -G N=7
prep -top idscp_fv_prio_arb

[files]
dv/formal/prio_arb/prio_arb.f
rtl/common/idscp_assert.svh
rtl/common/idscp_prio_arb.sv
dv/formal/idscp_fv.svh
dv/formal/prio_arb/idscp_fv_prio_arb.sv

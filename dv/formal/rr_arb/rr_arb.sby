# Proof of idscp_rr_arb (doc/formal.rst); run from the repository root (make formal).
# Tasks <set>_ind: k-induction (smtbmc, yices); <set>_pdr: property-directed reachability
# (abc pdr), an independent second proof.
[tasks]
n2_ind n2 ind
n2_pdr n2 pdr
n3_ind n3 ind
n3_pdr n3 pdr
n5_ind n5 ind
n5_pdr n5 pdr

[options]
mode prove
ind: depth 12
timeout 120

[engines]
ind: smtbmc yices
pdr: abc pdr

[script]
n2: read_slang -f rr_arb.f -G N=2
n3: read_slang -f rr_arb.f -G N=3
n5: read_slang -f rr_arb.f -G N=5
prep -top idscp_fv_rr_arb

[files]
dv/formal/rr_arb/rr_arb.f
rtl/common/idscp_assert.svh
rtl/common/idscp_rr_arb.sv
dv/formal/idscp_fv.svh
dv/formal/rr_arb/idscp_fv_rr_arb.sv

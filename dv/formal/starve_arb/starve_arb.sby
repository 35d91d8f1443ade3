# Proof of idscp_starve_arb (doc/formal.rst); run from the repository root (make formal).
# Tasks <set>_ind: k-induction (smtbmc, yices); <set>_pdr: property-directed reachability
# (abc pdr), an independent second proof. Set n6c2 has the counter mask of the TCM arbiters
# (requesters 2..4 counted, 0, 1 and 5 not).
[tasks]
n2c2_ind n2c2 ind
n2c2_pdr n2c2 pdr
n3c2_ind n3c2 ind
n3c2_pdr n3c2 pdr
n4c3_ind n4c3 ind
n4c3_pdr n4c3 pdr
n6c2_ind n6c2 ind
n6c2_pdr n6c2 pdr

[options]
mode prove
ind: depth 12
timeout 120

[engines]
ind: smtbmc yices
pdr: abc pdr

[script]
n2c2: read_slang -f starve_arb.f -G N=2 -G CntW=2
n3c2: read_slang -f starve_arb.f -G N=3 -G CntW=2
n4c3: read_slang -f starve_arb.f -G N=4 -G CntW=3
n6c2: read_slang -f starve_arb.f -G N=6 -G CntW=2 -G CntMask=28
prep -top idscp_fv_starve_arb

[files]
dv/formal/starve_arb/starve_arb.f
rtl/common/idscp_assert.svh
rtl/common/idscp_starve_arb.sv
dv/formal/idscp_fv.svh
dv/formal/starve_arb/idscp_fv_starve_arb.sv

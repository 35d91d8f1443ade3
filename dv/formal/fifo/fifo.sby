# Proof of idscp_fifo (doc/formal.rst); run from the repository root (make formal).
# Tasks <set>_ind: k-induction (smtbmc, yices); <set>_pdr: property-directed reachability
# (abc pdr), an independent second proof.
[tasks]
w1d1_ind w1d1 ind
w1d1_pdr w1d1 pdr
w4d3_ind w4d3 ind
w4d3_pdr w4d3 pdr
w8d4_ind w8d4 ind
w8d4_pdr w8d4 pdr

[options]
mode prove
ind: depth 8
timeout 120

[engines]
ind: smtbmc yices
pdr: abc pdr

[script]
w1d1: read_slang -f fifo.f -G Width=1 -G Depth=1
w4d3: read_slang -f fifo.f -G Width=4 -G Depth=3
w8d4: read_slang -f fifo.f -G Width=8 -G Depth=4
prep -top idscp_fv_fifo

[files]
dv/formal/fifo/fifo.f
rtl/common/idscp_assert.svh
rtl/common/idscp_fifo.sv
dv/formal/idscp_fv.svh
dv/formal/fifo/idscp_fv_fifo.sv

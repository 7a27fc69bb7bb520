# bnf_arb_rr: one-hot-or-zero grant, grant only to a requester, fairness bound of N grants.
[tasks]
n2
n4
n5
n8

[options]
mode prove

[engines]
abc pdr

[script]
read -formal bnf_arb_rr.v bnf_arb_rr_formal.sv
n2: chparam -set N 2 bnf_arb_rr_formal
n4: chparam -set N 4 bnf_arb_rr_formal
n5: chparam -set N 5 bnf_arb_rr_formal
n8: chparam -set N 8 bnf_arb_rr_formal
prep -top bnf_arb_rr_formal

[files]
../../rtl/include/bnf_assert.vh
../../rtl/common/bnf_arb_rr.v
bnf_arb_rr_formal.sv

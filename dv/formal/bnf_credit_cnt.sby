# bnf_credit_cnt: count bounds, count follows take and give, avail flag.
[tasks]
m5_i3
m8_i8
m16_i0
m1_i1

[options]
mode prove

[engines]
abc pdr

[script]
read -formal bnf_credit_cnt.v bnf_credit_cnt_formal.sv
m5_i3: chparam -set MAX 5 -set INIT 3 bnf_credit_cnt_formal
m8_i8: chparam -set MAX 8 -set INIT 8 bnf_credit_cnt_formal
m16_i0: chparam -set MAX 16 -set INIT 0 bnf_credit_cnt_formal
m1_i1: chparam -set MAX 1 -set INIT 1 bnf_credit_cnt_formal
prep -top bnf_credit_cnt_formal

[files]
../../rtl/include/bnf_assert.vh
../../rtl/common/bnf_credit_cnt.v
bnf_credit_cnt_formal.sv

# bnf_fifo_sync: occupancy, flags, no overflow or underflow, data order of a tracked word.
[tasks]
d4_w4
d2_w3
d8_w2

[options]
mode prove

[engines]
abc pdr

[script]
d4_w4: read -formal bnf_fifo_sync.v bnf_fifo_sync_formal.sv
d2_w3: read -formal bnf_fifo_sync.v bnf_fifo_sync_formal.sv
d8_w2: read -formal bnf_fifo_sync.v bnf_fifo_sync_formal.sv
d4_w4: chparam -set DEPTH 4 -set WIDTH 4 bnf_fifo_sync_formal
d2_w3: chparam -set DEPTH 2 -set WIDTH 3 bnf_fifo_sync_formal
d8_w2: chparam -set DEPTH 8 -set WIDTH 2 bnf_fifo_sync_formal
prep -top bnf_fifo_sync_formal

[files]
../../rtl/include/bnf_assert.vh
../../rtl/common/bnf_fifo_sync.v
bnf_fifo_sync_formal.sv

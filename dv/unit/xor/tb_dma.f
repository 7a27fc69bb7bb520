// Stripe staging testbench: DMA host-to-slot half with the XOR engine (paths relative to this
// file).
bnf_xor_dma_if.sv
bnf_xor_dma_test.sv
bnf_xor_dma_tb.sv

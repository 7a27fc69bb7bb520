// Configuration enterprise-8ch: parameter values of bnf_top.
//
// A localparam include file: the testbench includes it to instantiate bnf_top; the Makefile
// turns each line into a -G override of bnf_top for lint, elaboration and synthesis, so keep
// one `localparam integer NAME = value;` per line, NAME being the bnf_top parameter.
localparam integer NUM_CH = 8;  // channels
localparam integer DIES_PER_CH = 4;  // dies (chip enables) per channel
localparam integer NUM_PLANES = 2;  // planes per die
localparam integer NUM_TAGS = 64;  // outstanding commands
localparam integer PREFETCH = 8;  // descriptors prefetched per submission ring
localparam integer AXI_DW = 128;  // AXI data width in bits, also the buffer word width
localparam integer AXI_IDW = 4;  // AXI ID width (16 IDs)
localparam integer AXI_AW = 48;  // AXI address width
localparam integer NUM_BF = 2;  // bit-flip decoders
localparam integer CPC = 2;  // circulants per cycle of encoder and min-sum decoder
localparam integer BF_COL_PER_CYC = 1;  // 1: bit-flip one block column per cycle
localparam integer Z_MAX = 128;  // largest circulant size
localparam integer BC_MAX = 144;  // largest number of block columns
localparam integer BR_MAX = 14;  // largest number of block rows
localparam integer NUM_CODES = 4;  // resident codes
localparam integer BUF_SLOTS = 128;  // codeword buffer slots
localparam integer BUF_BANKS = 4;  // codeword buffer banks
localparam integer BCH_T_MAX = 8;  // largest outer BCH correction strength of a code
localparam integer BCH_P = 16;  // Chien search positions per cycle of the BCH engine
localparam integer XOR_CTX = 4;  // cross-die XOR stripe contexts
localparam integer RB_PAR = 8;  // member reads in flight of an XOR rebuild read

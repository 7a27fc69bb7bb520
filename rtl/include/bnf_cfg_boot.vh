// Configuration boot-2ch: parameter values of bnf_top.
//
// A localparam include file: the testbench includes it to instantiate bnf_top; the Makefile
// turns each line into a -G override of bnf_top for lint, elaboration and synthesis, so keep
// one `localparam integer NAME = value;` per line, NAME being the bnf_top parameter.
localparam integer NUM_CH = 2;  // channels
localparam integer DIES_PER_CH = 2;  // dies (chip enables) per channel
localparam integer NUM_PLANES = 2;  // planes per die
localparam integer NUM_TAGS = 8;  // outstanding commands
localparam integer PREFETCH = 4;  // descriptors prefetched per submission ring
localparam integer AXI_DW = 64;  // AXI data width in bits, also the buffer word width
localparam integer AXI_IDW = 4;  // AXI ID width (16 IDs)
localparam integer AXI_AW = 48;  // AXI address width
localparam integer NUM_BF = 1;  // bit-flip decoders
localparam integer CPC = 1;  // circulants per cycle of encoder and min-sum decoder
localparam integer BF_COL_PER_CYC = 0;  // 0: bit-flip one circulant per cycle
localparam integer Z_MAX = 32;  // largest circulant size
localparam integer BC_MAX = 576;  // largest number of block columns
localparam integer BR_MAX = 56;  // largest number of block rows
localparam integer NUM_CODES = 2;  // resident codes
localparam integer BUF_SLOTS = 16;  // codeword buffer slots
localparam integer BUF_BANKS = 2;  // codeword buffer banks
localparam integer BCH_T_MAX = 4;  // largest outer BCH correction strength of a code
localparam integer BCH_P = 4;  // Chien search positions per cycle of the BCH engine
localparam integer XOR_CTX = 2;  // cross-die XOR stripe contexts
localparam integer RB_PAR = 2;  // member reads in flight of an XOR rebuild read

// Channel sequencer encodings shared by bnf_chseq, bnf_chseq_ctx and bnf_chseq_gen: segments,
// micro-program actions and their parameters, engine states.
//
// A localparam include file: include it inside a module body, after bnf_defs.vh.

// Segments: runs of micro-ops that go to the PHY adapter without interruption
// With the segment's multi-plane form flag (first plane of a multi-plane operation, or a
// plane's data-out after a multi-plane read): 32h, 06h-E0h, 11h, D1h as noted.
localparam [3:0] SEG_RDCMD = 4'd0;  // [set read offset] 00h, 5 address cycles, 30h/32h, tWB, SYNC
localparam [3:0] SEG_RDDATA = 4'd1;  // [00h | 06h, 5 addr, E0h, tCCS] [tRR] DOUT each, tRHW, SYNC
localparam [3:0] SEG_PROG = 4'd2;  // 80h, 5 addr, tADL, DIN per codeword, 10h/11h/FFh, SYNC
localparam [3:0] SEG_ERASE = 4'd3;  // 60h, 3 row cycles, D0h/D1h, tWB, SYNC
localparam [3:0] SEG_RESET = 4'd4;  // FFh, tRST, SYNC
localparam [3:0] SEG_READID = 4'd5;  // 90h, ID address, tWHR, DOUT 4, tRHW
localparam [3:0] SEG_STATUS = 4'd6;  // 70h, tWHR, DOUT 1, tRHW
localparam [3:0] SEG_POLL = 4'd7;  // 78h, 3 row cycles, tWHR, DOUT 1, tRHW
localparam [3:0] SEG_GETFEAT = 4'd8;  // EEh, feature address, tWB, SYNC
localparam [3:0] SEG_FEATDATA = 4'd9;  // [00h] tRR, DOUT 4, tRHW
localparam [3:0] SEG_SETFEAT = 4'd10;  // EFh, feature address, tADL, DIN 4 bytes, tWB, SYNC
localparam [3:0] SEG_SUSPEND = 4'd11;  // suspend opcode, tSUSP, 70h, tWHR, DOUT 1, tRHW
localparam [3:0] SEG_RESUME = 4'd12;  // resume opcode, tWB, SYNC
localparam [3:0] SEG_CACHE = 4'd13;  // [random: 00h, 5 address cycles] 31h, tWB, SYNC
localparam [3:0] SEG_CACHE_END = 4'd14;  // 3Fh, tWB, SYNC
localparam [3:0] SEG_RDDATA_C = 4'd15;  // [00h] 05h, column (2), E0h, tCCS, DOUT each, tRHW, SYNC

// Micro-program actions
localparam [3:0] ACT_NONE = 4'd0;  // no micro-op
localparam [3:0] ACT_CMD = 4'd1;  // command cycle, byte from the table
localparam [3:0] ACT_CMD_CFG = 4'd2;  // command cycle, vendor opcode from a register
localparam [3:0] ACT_ADDR = 4'd3;  // address cycle, byte chosen by an ASEL_* parameter
localparam [3:0] ACT_WAIT = 4'd4;  // wait, count chosen by a TSEL_* parameter
localparam [3:0] ACT_DIN_BYTE = 4'd5;  // one data-in byte of a feature write
localparam [3:0] ACT_DIN_SLOT = 4'd6;  // data-in of each codeword from its slot (repeated)
localparam [3:0] ACT_DOUT_SLOT = 4'd7;  // data-out of each codeword into its slot (repeated)
localparam [3:0] ACT_DOUT_ST = 4'd8;  // data-out of parameter-count bytes to the sequencer
localparam [3:0] ACT_SYNC = 4'd9;  // SYNC marker
localparam [3:0] ACT_CONFIRM = 4'd10;  // after every CRC verdict: 10h (good) or FFh (mismatch)
localparam [3:0] ACT_WAIT_CONFIRM = 4'd11;  // tWB after 10h, tRST after FFh
localparam [3:0] ACT_CMD_MP = 4'd12;  // command byte from the table, its multi-plane form if set

// Step conditions
localparam [2:0] COND_ALWAYS = 3'd0;
localparam [2:0] COND_OFS = 3'd1;  // only when the read offset set changes
localparam [2:0] COND_POLL = 3'd2;  // only in poll mode, without the column change
localparam [2:0] COND_SUSP = 3'd3;  // only in SEG_SUSPEND (shared rows with SEG_STATUS)
localparam [2:0] COND_CC = 3'd4;  // only with the column change (multi-plane data-out)
localparam [2:0] COND_NCC = 3'd5;  // only without the column change
// only in poll mode: the tWB after a read's confirm (30h, 32h, 31h, 3Fh); with ready/busy the
// busy wait's guard covers tWB and the bus is free meanwhile
localparam [2:0] COND_PWB = 3'd6;

// Address byte selects
localparam [7:0] ASEL_ZERO = 8'd0;
localparam [7:0] ASEL_COL0 = 8'd1;
localparam [7:0] ASEL_COL1 = 8'd2;
localparam [7:0] ASEL_ROW0 = 8'd3;
localparam [7:0] ASEL_ROW1 = 8'd4;
localparam [7:0] ASEL_ROW2 = 8'd5;
localparam [7:0] ASEL_FADDR = 8'd6;
localparam [7:0] ASEL_FEAT_OFS = 8'd7;

// Wait count selects
localparam [7:0] TSEL_WB = 8'd0;
localparam [7:0] TSEL_WHR = 8'd1;
localparam [7:0] TSEL_ADL = 8'd2;
localparam [7:0] TSEL_RHW = 8'd3;
localparam [7:0] TSEL_RR = 8'd4;
localparam [7:0] TSEL_FEAT = 8'd5;
localparam [7:0] TSEL_RST = 8'd6;
localparam [7:0] TSEL_SUSP = 8'd7;
localparam [7:0] TSEL_CCS = 8'd8;

// Data-in byte sources, vendor opcode selects
localparam [7:0] BSEL_FDATA = 8'd0;  // the operation's feature data
localparam [7:0] BSEL_OFS = 8'd1;  // the read offset set
localparam [7:0] CSEL_OPC_SUSP = 8'd0;
localparam [7:0] CSEL_OPC_RES = 8'd1;

// Engine states
localparam [3:0] CX_IDLE = 4'd0;
localparam [3:0] CX_SETUP0 = 4'd1;  // column address, first shift-and-add
localparam [3:0] CX_SETUP1 = 4'd2;  // column address, second shift-and-add
localparam [3:0] CX_REQ = 4'd3;  // requesting the bus for a segment
localparam [3:0] CX_RUN = 4'd4;  // segment being emitted
localparam [3:0] CX_SYNC = 4'd5;  // waiting for the segment's SYNC
localparam [3:0] CX_BUSY = 4'd6;  // die busy: ready/busy watch or poll interval
localparam [3:0] CX_ST = 4'd7;  // waiting for status, ID or feature bytes
localparam [3:0] CX_ALLOC = 4'd8;  // slot reservation requested
localparam [3:0] CX_GNT = 4'd9;  // receiving granted slots
localparam [3:0] CX_FREE = 4'd10;  // returning reserved slots that will not be filled
localparam [3:0] CX_DONE_AUX = 4'd11;  // done of a suspend or resume op pending
localparam [3:0] CX_DONE = 4'd12;  // done of the operation pending
localparam [3:0] CX_SUSP = 4'd13;  // holding a suspended program or erase
localparam [3:0] CX_SWRES = 4'd14;  // a sweep's reads ended: waiting for its valley result

// Row address bit that selects the plane (plane = block[0], "Interfaces")
localparam integer ROW_PLANE_BIT = 8;

// Busy-wait guard after a SYNC in ready/busy mode, core cycles, to which the busy wait adds three
// core cycles per PHY cycle of cfg_t_wb (the read confirms' tWB is not waited on the bus)
localparam [1:0] RB_GUARD = 2'd3;
localparam integer RB_GUARD_W = 10;

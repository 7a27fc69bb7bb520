// Shared encodings of Basalt-NFC: descriptor and completion fields, opcodes, status codes,
// ring numbers, die operation kinds, micro-op types, AXI ID partition.
//
// A localparam include file: include it inside a module body. The Interfaces page of the
// specification describes every field; the two must agree.
//
// Lint waiver (UNUSEDPARAM, Verilator): every unit includes this file whole and uses only the
// encodings of its own interfaces. The waiver sits here because a -file pattern in
// lint/verilator.vlt does not reach declarations of an included file.
/* verilator lint_off UNUSEDPARAM */

// Submission rings (also the scheduling class of their commands)
localparam [1:0] RING_HOST_RD = 2'd0;  // host reads
localparam [1:0] RING_HOST_WR = 2'd1;  // host writes (programs)
localparam [1:0] RING_BG = 2'd2;  // background reads and programs
localparam [1:0] RING_MAINT = 2'd3;  // erase and maintenance
localparam integer NUM_RINGS = 4;

// Descriptor: 64 bytes, 16 little-endian 32-bit words
localparam integer DESC_BYTES = 64;
localparam [7:0] DOP_READ = 8'h01;  // page read of cw_count codewords from cw_start
localparam [7:0] DOP_PROGRAM = 8'h02;  // page program of a whole page
localparam [7:0] DOP_ERASE = 8'h03;  // block erase
localparam [7:0] DOP_RESET = 8'h04;  // die reset (FFh)
localparam [7:0] DOP_READ_ID = 8'h05;  // read ID (90h) at id address, 4 bytes
localparam [7:0] DOP_READ_STATUS = 8'h06;  // read status (70h)
localparam [7:0] DOP_GET_FEAT = 8'h07;  // get features (EEh), 4 bytes
localparam [7:0] DOP_SET_FEAT = 8'h08;  // set features (EFh), 4 bytes
localparam [7:0] DOP_SWEEP = 8'h09;  // read-level sweep of one codeword (maintenance ring)
// word 0
localparam integer DESC_OPC_LSB = 0;  // [7:0] opcode
localparam integer DESC_FLAG_NOPAIR = 8;  // [8] no multi-plane pairing
localparam integer DESC_FLAG_NOCACHE = 9;  // [9] no cache-read chaining
localparam integer DESC_CID_LSB = 16;  // [31:16] command id
// word 1: [19:0] row address {block[11:0], page[7:0]} (plane = block[0]), [31:24] die
localparam integer DESC_ROW_W = 20;
localparam integer DESC_DIE_LSB = 24;
// word 2: [2:0] cw_start, [7:4] cw_count, [9:8] code, [23:16] feature or ID address
localparam integer DESC_CWS_LSB = 0;
localparam integer DESC_CWC_LSB = 4;
localparam integer DESC_CODE_LSB = 8;
localparam integer DESC_FADDR_LSB = 16;
// word 3: feature data (P1 in [7:0] .. P4 in [31:24]); words 4-5 data address (a sweep's
// result area); words 6-7 metadata address
// word 8: cross-die XOR parity and read-level sweep fields
localparam integer DESC_XMODE_LSB = 0;  // [1:0] XOR mode of a read or program
localparam integer DESC_XCTX_LSB = 4;  // [7:4] XOR stripe context
localparam integer DESC_XCNT_LSB = 8;  // [12:8] parity: expected members; rebuild: list length
localparam integer DESC_SWP_APPLY = 16;  // [16] sweep: write the chosen offset to the die's table
// words 10-11: rebuild member-list host address (8-byte entries); words 9, 12-15 reserved
localparam [1:0] XMODE_NONE = 2'd0;  // no stripe
localparam [1:0] XMODE_MEMBER = 2'd1;  // program: a stripe member, XORed into the context
localparam [1:0] XMODE_PARITY = 2'd2;  // program: the stripe's parity page, staged from the context
localparam [1:0] XMODE_REBUILD = 2'd3;  // read: rebuilt from the members of a host list

// Completion entry: 16 bytes, 4 little-endian 32-bit words
localparam integer CPL_BYTES = 16;
// word 0: [15:0] cid, [23:16] status, [24] phase, [26:25] ring
// word 1: result data (ID, status or feature bytes) or, for reads, the decode summary:
//         [5:0] most iterations, [8:6] highest tier, [12:9] retry steps, [15] CRC mismatch,
//         [31:16] flips (saturating)
// word 2: [15:0] descriptor ring slot, [23:16] tag, [31:24] failed codeword mask
//         [13] a codeword was corrected by the outer BCH code
// word 3: [15:0] ring head after this descriptor, [23:16] rebuild: index of the failing
//         member (FFh when none), [31:24] reserved
localparam [15:0] CID_NONE = 16'hFFFF;  // fetch error: the command id is unknown

// Status codes (completion entry, die operation results, codeword reports)
localparam [7:0] ST_OK = 8'h00;
localparam [7:0] ST_INVALID = 8'h01;  // invalid descriptor, nothing sent to NAND
localparam [7:0] ST_FETCH_ERR = 8'h02;  // AXI error fetching the descriptor
localparam [7:0] ST_HOST_RD_ERR = 8'h03;  // AXI error reading host data of a program
localparam [7:0] ST_HOST_WR_ERR = 8'h04;  // AXI error writing read data to the host
localparam [7:0] ST_PROG_FAIL = 8'h05;  // program status fail
localparam [7:0] ST_ERASE_FAIL = 8'h06;  // erase status fail
localparam [7:0] ST_TIMEOUT = 8'h07;  // ready/busy time-out after the retries
localparam [7:0] ST_UNCORR = 8'h08;  // uncorrectable (also zero syndrome with CRC mismatch)
localparam [7:0] ST_INT_DATA_ERR = 8'h09;  // write-path CRC mismatch, program not confirmed
localparam [7:0] ST_ABORTED = 8'h0A;  // aborted by command id
localparam [7:0] ST_DIE_OFFLINE = 8'h0B;  // die offline after exhausted retries
// Sequencer to scheduler only, never in a completion: a first read gave its die back before
// its data-out (no slots while a re-read of the die waits) and is requeued by the scheduler.
localparam [7:0] ST_REQUEUE = 8'h0C;
localparam [7:0] ST_STRIPE_INC = 8'h0D;  // parity program: member count differs, nothing programmed
localparam [7:0] ST_REBUILT = 8'h0E;  // rebuild read: success, data rebuilt from the stripe

// Decode tiers (recovery controller)
localparam [2:0] TIER_BF = 3'd0;  // bit-flip
localparam [2:0] TIER_MS_HARD = 3'd1;  // hard min-sum on the same read
localparam [2:0] TIER_RETRY = 3'd2;  // read-retry ladder
localparam [2:0] TIER_SOFT = 3'd3;  // soft min-sum
localparam [2:0] TIER_NONE = 3'd7;  // not decoded

// Die operation kinds (scheduler to channel sequencer)
localparam [3:0] OPK_READ = 4'd0;
localparam [3:0] OPK_PROGRAM = 4'd1;
localparam [3:0] OPK_ERASE = 4'd2;
localparam [3:0] OPK_RESET = 4'd3;
localparam [3:0] OPK_READ_ID = 4'd4;
localparam [3:0] OPK_READ_STATUS = 4'd5;
localparam [3:0] OPK_GET_FEAT = 4'd6;
localparam [3:0] OPK_SET_FEAT = 4'd7;
localparam [3:0] OPK_SUSPEND = 4'd8;  // suspend the die's program or erase
localparam [3:0] OPK_RESUME = 4'd9;  // resume the suspended program or erase
localparam [3:0] OPK_SWEEP = 4'd10;  // read-level sweep: one codeword read at each sweep-list set

// Cache-read chain position of a read op
localparam [1:0] CACHE_NONE = 2'd0;  // plain page read (00h-30h)
localparam [1:0] CACHE_FIRST = 2'd1;  // 00h-30h, then 31h for the next page
localparam [1:0] CACHE_NEXT = 2'd2;  // data from the cache register, 31h again
localparam [1:0] CACHE_LAST = 2'd3;  // data from the cache register, 3Fh

// Offset set index meaning the die's power-on read offset
localparam [3:0] OSET_DEFAULT = 4'hF;

// Micro-op types (channel sequencer to PHY adapter)
localparam [2:0] UOP_CMD = 3'd0;  // command cycle, byte in arg[7:0]
localparam [2:0] UOP_ADDR = 3'd1;  // address cycle, byte in arg[7:0]
localparam [2:0] UOP_WAIT = 3'd2;  // wait arg PHY cycles
localparam [2:0] UOP_DIN = 3'd3;  // data-in: arg 16-bit words to the die
localparam [2:0] UOP_DOUT = 3'd4;  // data-out: arg 16-bit words from the die
localparam [2:0] UOP_SYNC = 3'd5;  // marker returned to the sequencer when executed
localparam [2:0] UOP_CE_OFF = 3'd6;  // deassert every chip enable

// ONFI opcodes used by the channel sequencer
localparam [7:0] NAND_READ0 = 8'h00;
localparam [7:0] NAND_READ1 = 8'h30;
localparam [7:0] NAND_CACHE_SEQ = 8'h31;
localparam [7:0] NAND_CACHE_END = 8'h3F;
localparam [7:0] NAND_MP_READ = 8'h32;  // multi-plane read, first plane
localparam [7:0] NAND_RAND_OUT0 = 8'h05;  // change read column
localparam [7:0] NAND_RAND_OUT1 = 8'hE0;
localparam [7:0] NAND_RAND_OUT_EN = 8'h06;  // change read column enhanced (plane select)
localparam [7:0] NAND_PROG0 = 8'h80;
localparam [7:0] NAND_PROG1 = 8'h10;
localparam [7:0] NAND_MP_PROG = 8'h11;  // multi-plane program, first plane
localparam [7:0] NAND_ERASE0 = 8'h60;
localparam [7:0] NAND_ERASE1 = 8'hD0;
localparam [7:0] NAND_MP_ERASE = 8'hD1;  // multi-plane erase, first plane
localparam [7:0] NAND_RESET = 8'hFF;
localparam [7:0] NAND_READ_ID = 8'h90;
localparam [7:0] NAND_STATUS = 8'h70;
localparam [7:0] NAND_STATUS_ENH = 8'h78;
localparam [7:0] NAND_GET_FEAT = 8'hEE;
localparam [7:0] NAND_SET_FEAT = 8'hEF;
// Status register bits (ONFI)
localparam integer NSTAT_FAIL = 0;
localparam integer NSTAT_ARDY = 5;
localparam integer NSTAT_RDY = 6;

// AXI ID partition: in-order-per-ID responses never couple unrelated streams
localparam [3:0] AXID_FETCH0 = 4'd0;  // descriptor fetch, ring 0 (rings 1-3: IDs 1-3)
localparam [3:0] AXID_CPL = 4'd4;  // completion writes
localparam [3:0] AXID_DMA_RD0 = 4'd5;  // DMA host reads (program data): IDs 5-10
localparam [3:0] AXID_DMA_RD_N = 4'd6;
localparam [3:0] AXID_XOR_LIST = 4'd6;  // rebuild member-list fetch, on the DMA's read port
localparam [3:0] AXID_DMA_WR0 = 4'd11;  // DMA host writes (read data): IDs 11-15
localparam [3:0] AXID_DMA_WR_N = 4'd5;
// A sweep's result-area write (the DMA's write port; write IDs 5-10 are otherwise unused)
localparam [3:0] AXID_RLT_RES = 4'd10;
localparam [1:0] AXI_RESP_OKAY = 2'b00;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
localparam [1:0] AXI_RESP_DECERR = 2'b11;
localparam [1:0] AXI_BURST_INCR = 2'b01;

// Sector layout
localparam integer SECTOR_DATA_BYTES = 2048;
localparam integer SECTOR_META_BYTES = 28;
localparam integer SECTOR_CRC_BYTES = 2076;  // bytes covered by the CRC-32
localparam integer SECTOR_INFO_BYTES = 2080;  // data, metadata and CRC
localparam integer SECTOR_BCH_INFO_BYTES = 2096;  // with the outer BCH parity and padding
localparam integer META_REC_BYTES = 32;  // host metadata record per sector
localparam integer CW_PER_PAGE_MAX = 8;
/* verilator lint_on UNUSEDPARAM */

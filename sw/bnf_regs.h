/*
 * bnf_regs.h: register map of the Basalt-NFC flash back-end controller.
 *
 * Byte offsets in the APB window, field masks and shifts, status codes and the descriptor and
 * completion layouts, as the specification's register map and interface pages define them.
 * A field FOO of register BAR has BNF_BAR_FOO_SHIFT and BNF_BAR_FOO_MASK (mask in place).
 */
#ifndef BNF_REGS_H
#define BNF_REGS_H

#include <stdint.h>

/* Identification and global control */
#define BNF_ID                      0x0000u
#define BNF_ID_VALUE                0x424E4643u /* "BNFC" */
#define BNF_VERSION                 0x0004u
#define BNF_VERSION_MINOR_MASK      0x0000FFFFu
#define BNF_VERSION_MAJOR_SHIFT     16
#define BNF_VERSION_MAJOR_MASK      0xFFFF0000u
/* Release of the block this header describes: 1.0 */
#define BNF_VERSION_MAJOR_VALUE     1u
#define BNF_VERSION_MINOR_VALUE     0u
#define BNF_VERSION_VALUE           0x00010000u
#define BNF_CONFIG0                 0x0008u
#define BNF_CONFIG0_NUM_CH_MASK     0x0000000Fu
#define BNF_CONFIG0_DIES_SHIFT      4
#define BNF_CONFIG0_DIES_MASK       0x000000F0u
#define BNF_CONFIG0_TAGS_SHIFT      8
#define BNF_CONFIG0_TAGS_MASK       0x0000FF00u
#define BNF_CONFIG0_AXI_BYTES_SHIFT 16
#define BNF_CONFIG0_AXI_BYTES_MASK  0x00FF0000u
#define BNF_CONFIG0_NUM_BF_SHIFT    24
#define BNF_CONFIG0_NUM_BF_MASK     0x0F000000u
#define BNF_CONFIG0_CPC_SHIFT       28
#define BNF_CONFIG0_CPC_MASK        0xF0000000u
#define BNF_CONFIG1                 0x000Cu
#define BNF_CONFIG1_Z_MAX_MASK      0x000000FFu
#define BNF_CONFIG1_CODES_SHIFT     8
#define BNF_CONFIG1_CODES_MASK      0x00000F00u
#define BNF_CONFIG1_BC_MAX_SHIFT    12
#define BNF_CONFIG1_BC_MAX_MASK     0x00FFF000u
#define BNF_CONFIG1_SLOTS4_SHIFT    24
#define BNF_CONFIG1_SLOTS4_MASK     0xFF000000u
#define BNF_CTRL                    0x0010u
#define BNF_CTRL_ENABLE             0x00000001u
#define BNF_CTRL_RAND_EN            0x00000002u
#define BNF_RAND_SEED               0x0014u
#define BNF_RAND_SEED_MASK          0x007FFFFFu
#define BNF_PAGE_CFG                0x0018u
#define BNF_PAGE_CFG_CW_MASK        0x0000000Fu
#define BNF_POOL                    0x001Cu
#define BNF_POOL_READ_MIN_MASK      0x000000FFu
#define BNF_POOL_FREE_SHIFT         16
#define BNF_POOL_FREE_MASK          0x00FF0000u

/* Submission rings r = 0..3 and the completion ring */
#define BNF_RING_HOST_RD            0u
#define BNF_RING_HOST_WR            1u
#define BNF_RING_BG                 2u
#define BNF_RING_MAINT              3u
#define BNF_NUM_RINGS               4u
#define BNF_SQ(r)                   (0x0100u + 0x20u * (unsigned)(r))
#define BNF_SQ_BASE_LO(r)           (BNF_SQ(r) + 0x00u)
#define BNF_SQ_BASE_HI(r)           (BNF_SQ(r) + 0x04u)
#define BNF_SQ_SIZE(r)              (BNF_SQ(r) + 0x08u)
#define BNF_SQ_TAIL(r)              (BNF_SQ(r) + 0x0Cu)
#define BNF_SQ_HEAD(r)              (BNF_SQ(r) + 0x10u)
#define BNF_SQ_ARB(r)               (BNF_SQ(r) + 0x14u)
#define BNF_SQ_ARB_WEIGHT_MASK      0x000000FFu
#define BNF_SQ_ARB_RESV_SHIFT       16
#define BNF_SQ_ARB_RESV_MASK        0x00FF0000u
#define BNF_SQ_PTR_MASK             0x0000FFFFu
#define BNF_CQ_BASE_LO              0x0180u
#define BNF_CQ_BASE_HI              0x0184u
#define BNF_CQ_SIZE                 0x0188u
#define BNF_CQ_HEAD                 0x018Cu
#define BNF_CQ_TAIL                 0x0190u
#define BNF_CQ_TAIL_TAIL_MASK       0x0000FFFFu
#define BNF_CQ_TAIL_PHASE           0x00010000u
#define BNF_CQ_TAIL_LOST_SHIFT      17
#define BNF_CQ_TAIL_LOST_MASK       0xFFFE0000u
#define BNF_ABORT                   0x01A0u
#define BNF_ABORT_STATUS            0x01A4u
#define BNF_ABORT_STATUS_BUSY       0x00000001u
#define BNF_ABORT_STATUS_FOUND      0x00000002u

/* Interrupts and errors */
#define BNF_IRQ_STATUS              0x0200u
#define BNF_IRQ_STATUS_CMPL         0x00000001u
#define BNF_CMPL_COAL               0x0204u
#define BNF_CMPL_COAL_COUNT_MASK    0x000000FFu
#define BNF_CMPL_COAL_TIMEOUT_SHIFT 16
#define BNF_CMPL_COAL_TIMEOUT_MASK  0xFFFF0000u
#define BNF_ERR_STATUS              0x0208u
#define BNF_ERR_MASK                0x020Cu
#define BNF_ERR_FETCH               0x00000001u
#define BNF_ERR_HOST_RD             0x00000002u
#define BNF_ERR_HOST_WR             0x00000004u
#define BNF_ERR_CPL_WR              0x00000008u
#define BNF_ERR_UNCORR              0x00000010u
#define BNF_ERR_PE_FAIL             0x00000020u
#define BNF_ERR_TIMEOUT             0x00000040u
#define BNF_ERR_DIE_OFFLINE         0x00000080u
#define BNF_ERR_WCRC                0x00000100u
#define BNF_ERR_CTAB_REFUSED        0x00000200u
#define BNF_ERR_LOG_OVERFLOW        0x00000400u
#define BNF_ERR_INVALID             0x00000800u
#define BNF_ERR_ALL                 0x00000FFFu

/* Scheduler */
#define BNF_SCHED_CTRL              0x0300u
#define BNF_SCHED_CTRL_MP_EN        0x00000001u
#define BNF_SCHED_CTRL_CACHE_EN     0x00000002u
#define BNF_SCHED_CTRL_SUSP_EN      0x00000004u
#define BNF_SCHED_CTRL_PAIR_HOLD_SHIFT 16
#define BNF_SCHED_CTRL_PAIR_HOLD_MASK  0xFFFF0000u
#define BNF_AGE_LIMIT               0x0304u
#define BNF_SUSP_LIMIT              0x0308u
#define BNF_SUSP_LIMIT_READS_MASK   0x000000FFu
#define BNF_SUSP_LIMIT_TIME_SHIFT   16
#define BNF_SUSP_LIMIT_TIME_MASK    0xFFFF0000u

/* Flash, global and per channel c */
#define BNF_TO_READ_PROG            0x0400u
#define BNF_TO_ERASE_OTHER          0x0404u
#define BNF_RETRY                   0x0408u
#define BNF_RETRY_MAX_MASK          0x0000000Fu
#define BNF_VENDOR_OPC              0x040Cu
#define BNF_VENDOR_OPC_SUSP_MASK    0x000000FFu
#define BNF_VENDOR_OPC_RESUME_SHIFT 8
#define BNF_VENDOR_OPC_RESUME_MASK  0x0000FF00u
#define BNF_VENDOR_OPC_ROFF_SHIFT   16
#define BNF_VENDOR_OPC_ROFF_MASK    0x00FF0000u
#define BNF_VENDOR_OPC_SBIT_SHIFT   24
#define BNF_VENDOR_OPC_SBIT_MASK    0x07000000u
#define BNF_CH(c)                   (0x1000u + 0x40u * (unsigned)(c))
#define BNF_CH_TIMING0(c)           (BNF_CH(c) + 0x00u) /* t_wb, t_whr, t_adl, t_ccs */
#define BNF_CH_TIMING1(c)           (BNF_CH(c) + 0x04u) /* t_rhw, t_rr, t_feat[31:16] */
#define BNF_CH_TIMING2(c)           (BNF_CH(c) + 0x08u) /* t_rst, t_susp[31:16] */
#define BNF_CH_CTRL(c)              (BNF_CH(c) + 0x0Cu)
#define BNF_CH_CTRL_POLL_MODE       0x00000001u
#define BNF_CH_CTRL_POLL_INT_SHIFT  16
#define BNF_CH_CTRL_POLL_INT_MASK   0xFFFF0000u

/* Codec */
#define BNF_BF_CTRL                 0x0600u
#define BNF_BF_CTRL_MAX_ITER_MASK   0x0000003Fu
#define BNF_BF_THR_W01              0x0604u
#define BNF_BF_THR_W2               0x0608u
#define BNF_BF_THR_T                0x060Cu
#define BNF_MS_CTRL                 0x0610u
#define BNF_MS_CTRL_MAX_ITER_MASK   0x0000003Fu
#define BNF_MS_CTRL_OFFSET_SHIFT    8
#define BNF_MS_CTRL_OFFSET_MASK     0x00000700u
#define BNF_MS_CTRL_HARD_MAG_SHIFT  16
#define BNF_MS_CTRL_HARD_MAG_MASK   0x007F0000u
#define BNF_MS_SOFT_MAG             0x0614u
#define BNF_SOFT_LLR                0x0618u
#define BNF_RETRY_LADDER            0x061Cu
#define BNF_RETRY_LADDER_STEPS_MASK 0x0000000Fu
#define BNF_RETRY_LADDER_SOFT_SHIFT 8
#define BNF_RETRY_LADDER_SOFT_MASK  0x000FFF00u
#define BNF_RETRY_SET(k)            (0x0620u + 4u * (unsigned)(k))
#define BNF_NUM_RETRY_SETS          8u
#define BNF_CTAB_SEL                0x0640u
#define BNF_CTAB_SEL_CODE_MASK      0x00000003u
#define BNF_CTAB_SEL_ADDR_SHIFT     16
#define BNF_CTAB_SEL_ADDR_MASK      0x1FFF0000u
#define BNF_CTAB_DATA               0x0644u
#define BNF_CTAB_STATUS             0x0648u
#define BNF_CTAB_STATUS_BUSY_MASK   0x0000000Fu
#define BNF_CTAB_STATUS_LOADED_SHIFT 8
#define BNF_CTAB_STATUS_LOADED_MASK 0x00000F00u

/* Read-level tracking (0x0E00 block) */
#define BNF_RLT_CTRL                0x0E00u
#define BNF_RLT_CTRL_NUM_MASK       0x0000000Fu /* sets of the sweep list, up to 8 */
#define BNF_RLT_CTRL_TIE_HI         0x00000010u /* equal differences: the highest index wins */
#define BNF_RLT_CTRL_TRK_EN         0x00000020u /* reads use the tracked offsets */
#define BNF_RLT_CTRL_RETRY_UPD      0x00000040u /* a retry success moves the tracked offset */
#define BNF_RLT_CLEAR               0x0E04u     /* write: every tracked offset to the default */
#define BNF_RLT_TRK_SEL             0x0E08u
#define BNF_RLT_TRK_SEL_DIE_MASK    0x000000FFu
#define BNF_RLT_TRK_SEL_GRP_SHIFT   8
#define BNF_RLT_TRK_SEL_GRP_MASK    0x00000F00u /* block group: block[11:8] */
#define BNF_RLT_TRK                 0x0E0Cu
#define BNF_RLT_TRK_IDX_MASK        0x00000007u /* sweep-list index */
#define BNF_RLT_TRK_TRK             0x00000008u /* a tracked offset is set */
#define BNF_RLT_SET(k)              (0x0E20u + 4u * (unsigned)(k))
#define BNF_NUM_RLT_SETS            8u
#define BNF_RLT_GROUPS              16u

/* Error log */
#define BNF_LOG_COUNT               0x0800u
#define BNF_LOG_COUNT_MASK          0x0000001Fu
#define BNF_LOG_DATA(i)             (0x0804u + 4u * (unsigned)(i)) /* reading i = 3 pops */

/* Performance and per-die counters */
#define BNF_PERF_CTRL               0x0900u
#define BNF_PERF_CTRL_CLEAR         0x00000001u
#define BNF_CYCLES_LO               0x0904u /* read first: latches CYCLES_HI */
#define BNF_CYCLES_HI               0x0908u
#define BNF_PHY_WORDS(c)            (0x0910u + 4u * (unsigned)(c))
#define BNF_MS_EDGES_USED           0x0940u
#define BNF_MS_EDGES_OFFERED        0x0944u
#define BNF_DEC_TIER(t)             (0x0948u + 4u * (unsigned)(t))
#define BNF_DEC_UNCORR              0x0958u
#define BNF_DIE_ERR(d)              (0x0A00u + 4u * (unsigned)(d))
#define BNF_DIE_ERR_PROG_MASK       0x000000FFu
#define BNF_DIE_ERR_ERASE_SHIFT     8
#define BNF_DIE_ERR_UNCORR_SHIFT    16
#define BNF_DIE_ERR_TIMEOUT_SHIFT   24
#define BNF_PHY_PAUSE(c)            (0x0960u + 4u * (unsigned)(c)) /* bus engine data pauses */
#define BNF_DIE_SUSP(d)             (0x0B00u + 4u * (unsigned)(d))
#define BNF_DIE_SUSP_HELD_MASK      0x0000FFFFu /* suspends that held the operation */
#define BNF_DIE_SUSP_DONE_SHIFT     16          /* suspends that found it finished */
#define BNF_DIE_SUSP_DONE_MASK      0xFFFF0000u
#define BNF_DIE_STATE(d)            (0x0C00u + 4u * (unsigned)(d)) /* live, not a counter */
#define BNF_DIE_STATE_ACTIVE        0x00000001u /* active engine holds an operation */
#define BNF_DIE_STATE_ACT_KIND_SHIFT 1
#define BNF_DIE_STATE_ACT_KIND_MASK 0x0000001Eu
#define BNF_DIE_STATE_SUSPENDED     0x00000020u /* other engine holds a suspended operation */
#define BNF_DIE_STATE_SUSP_KIND_SHIFT 6
#define BNF_DIE_STATE_SUSP_KIND_MASK 0x000003C0u
#define BNF_DIE_STATE_OFFLINE       0x00000400u
#define BNF_DIE_STATE_RESUME_PEND   0x00000800u

/* Descriptor opcodes (word 0 [7:0]) and flags */
#define BNF_OP_READ                 0x01u
#define BNF_OP_PROGRAM              0x02u
#define BNF_OP_ERASE                0x03u
#define BNF_OP_RESET                0x04u
#define BNF_OP_READ_ID              0x05u
#define BNF_OP_READ_STATUS          0x06u
#define BNF_OP_GET_FEAT             0x07u
#define BNF_OP_SET_FEAT             0x08u
#define BNF_OP_SWEEP                0x09u /* read-level sweep, erase/maintenance ring only */
#define BNF_DESC_NOPAIR             0x00000100u
#define BNF_DESC_NOCACHE            0x00000200u
#define BNF_DESC_CID_SHIFT          16
#define BNF_DESC_ROW_MASK           0x000FFFFFu
#define BNF_DESC_DIE_SHIFT          24
#define BNF_DESC_CWS_MASK           0x00000007u
#define BNF_DESC_CWC_SHIFT          4
#define BNF_DESC_CWC_MASK           0x000000F0u
#define BNF_DESC_CODE_SHIFT         8
#define BNF_DESC_CODE_MASK          0x00000300u
#define BNF_DESC_FADDR_SHIFT        16
#define BNF_DESC_FADDR_MASK         0x00FF0000u
#define BNF_DESC_BYTES              64u
#define BNF_SECTOR_BYTES            2048u
#define BNF_META_REC_BYTES          32u

/* Completion entry (16 bytes) */
#define BNF_CPL_BYTES               16u
#define BNF_CPL_CID_MASK            0x0000FFFFu
#define BNF_CPL_STATUS_SHIFT        16
#define BNF_CPL_STATUS_MASK         0x00FF0000u
#define BNF_CPL_PHASE               0x01000000u
#define BNF_CPL_RING_SHIFT          25
#define BNF_CPL_RING_MASK           0x06000000u
#define BNF_CPL_SUM_ITER_MASK       0x0000003Fu /* word 1 of a read */
#define BNF_CPL_SUM_TIER_SHIFT      6
#define BNF_CPL_SUM_TIER_MASK       0x000001C0u
#define BNF_CPL_SUM_RETRY_SHIFT     9
#define BNF_CPL_SUM_RETRY_MASK      0x00001E00u
#define BNF_CPL_SUM_BCH             0x00002000u /* a codeword corrected by the outer BCH */
#define BNF_CPL_SUM_CRC             0x00008000u
#define BNF_CPL_SUM_FLIPS_SHIFT     16
#define BNF_CPL_SLOT_MASK           0x0000FFFFu /* word 2 */
#define BNF_CPL_TAG_SHIFT           16
#define BNF_CPL_TAG_MASK            0x00FF0000u
#define BNF_CPL_FAILED_SHIFT        24
#define BNF_CPL_FAILED_MASK         0xFF000000u
#define BNF_CPL_HEAD_MASK           0x0000FFFFu /* word 3 */
#define BNF_CID_NONE                0xFFFFu

/* Status codes */
#define BNF_ST_OK                   0x00u
#define BNF_ST_INVALID              0x01u
#define BNF_ST_FETCH_ERR            0x02u
#define BNF_ST_HOST_RD_ERR          0x03u
#define BNF_ST_HOST_WR_ERR          0x04u
#define BNF_ST_PROG_FAIL            0x05u
#define BNF_ST_ERASE_FAIL           0x06u
#define BNF_ST_TIMEOUT              0x07u
#define BNF_ST_UNCORR               0x08u
#define BNF_ST_INT_DATA_ERR         0x09u
#define BNF_ST_ABORTED              0x0Au
#define BNF_ST_DIE_OFFLINE          0x0Bu
#define BNF_ST_STRIPE_INC           0x0Du /* parity program: member count differs */
#define BNF_ST_REBUILT              0x0Eu /* rebuild read: success */

/* Error-log record (LOG_DATA0..3 as words 0..3) */
#define BNF_LOG_W0_CID_MASK         0x0000FFFFu
#define BNF_LOG_W0_STATUS_SHIFT     16
#define BNF_LOG_W0_TAG_SHIFT        24
#define BNF_LOG_W1_ROW_MASK         0x000FFFFFu
#define BNF_LOG_W1_DIE_SHIFT        20
#define BNF_LOG_W1_DIE_MASK         0x0FF00000u
#define BNF_LOG_W1_RING_SHIFT       28
#define BNF_LOG_W1_RING_MASK        0x30000000u
#define BNF_LOG_W2_FAILED_MASK      0x000000FFu
#define BNF_LOG_W2_TIER_SHIFT       8
#define BNF_LOG_W2_TIER_MASK        0x00000700u
#define BNF_LOG_W2_RETRY_SHIFT      11
#define BNF_LOG_W2_RETRY_MASK       0x00007800u
#define BNF_LOG_W2_ITER_SHIFT       15
#define BNF_LOG_W2_ITER_MASK        0x001F8000u
#define BNF_LOG_W2_CRC              0x00200000u
#define BNF_LOG_W2_LOST             0x00400000u
#define BNF_LOG_W2_BCH              0x00800000u /* record bit 87: corrected by the outer BCH */

/* Outer BCH code (the Outer BCH code page, Registers); header word 2 [19:16] holds bch_t */
#define BNF_CTAB_HDR2_BCH_T_SHIFT   16
#define BNF_CTAB_HDR2_BCH_T_MASK    0x000F0000u
#define BNF_BCH_CTRL                0x0680u
#define BNF_BCH_CTRL_EN             0x00000001u /* reset value 1 */
#define BNF_BCH_STATUS              0x0684u
#define BNF_BCH_STATUS_TMAX_MASK    0x0000000Fu
#define BNF_BCH_STATUS_BAD_SHIFT    8           /* codes whose strength write was refused */
#define BNF_BCH_STATUS_BAD_MASK     0x00000F00u
#define BNF_BCH_STATUS_QUEUE_SHIFT  16          /* jobs in the correction engine's queue */
#define BNF_BCH_STATUS_QUEUE_MASK   0x00070000u
#define BNF_BCH_SYN_NZ              0x0688u /* counters: wrap, cleared by PERF_CTRL's clear */
#define BNF_BCH_CORR                0x068Cu
#define BNF_BCH_FAIL                0x0690u
#define BNF_BCH_BITS                0x0694u

/* Cross-die XOR parity (the Cross-die XOR parity page) */
#define BNF_XOR_CTRL                0x0D00u
#define BNF_XOR_CTRL_EN             0x00000001u
#define BNF_XOR_INFO                0x0D04u
#define BNF_XOR_INFO_CTX_MASK       0x0000000Fu
#define BNF_XOR_INFO_RB_BUSY        0x00000100u
#define BNF_XOR_CTX_STATE(c)        (0x0D10u + 4u * (unsigned)(c)) /* c = 0 .. 15 */
#define BNF_XOR_CTX_ST_MASK         0x00000003u /* 0 free, 1 accumulating, 2 parity */
#define BNF_XOR_CTX_ST_FREE         0u
#define BNF_XOR_CTX_ST_ACCUM        1u
#define BNF_XOR_CTX_ST_PARITY       2u
#define BNF_XOR_CTX_BROKEN          0x00000004u
#define BNF_XOR_CTX_COUNT_SHIFT     8
#define BNF_XOR_CTX_COUNT_MASK      0x00001F00u
#define BNF_XOR_CTX_RECS_SHIFT      16
#define BNF_XOR_CTX_RECS_MASK       0x00030000u
#define BNF_XOR_ERR_CNT             0x0D50u /* [15:0] stripe incomplete, [31:16] member fails */
#define BNF_XOR_REB_CNT             0x0D54u /* [15:0] rebuilt, [31:16] rebuild failures */
/* Descriptor word 8 and words 10-11 */
#define BNF_DESC_XMODE_NONE         0u
#define BNF_DESC_XMODE_MEMBER       1u
#define BNF_DESC_XMODE_PARITY       2u
#define BNF_DESC_XMODE_REBUILD      3u
#define BNF_DESC_XMODE_MASK         0x00000003u
#define BNF_DESC_XCTX_SHIFT         4
#define BNF_DESC_XCTX_MASK          0x000000F0u
#define BNF_DESC_XCNT_SHIFT         8
#define BNF_DESC_XCNT_MASK          0x00001F00u
#define BNF_DESC_SWP_APPLY          0x00010000u /* word 8 of a sweep: apply the chosen offset */
#define BNF_SWP_RES_ALIGN           32u /* sweep result-area address alignment and size */
/* Completion word 1 of a sweep */
#define BNF_CPL_SWP_IDX_MASK        0x00000007u /* chosen sweep-list index */
#define BNF_CPL_SWP_NONE            0x00000008u /* fewer than two sets: no valley */
#define BNF_CPL_SWP_APPLIED         0x00000010u /* the tracked-offset entry was written */
#define BNF_CPL_SWP_NUM_SHIFT       8
#define BNF_CPL_SWP_NUM_MASK        0x00000F00u /* reads made (sweep_num, at most 8) */
#define BNF_CPL_SWP_DIFF_SHIFT      16          /* smallest difference, saturated */
/* Sweep result area (32 bytes): 16-bit counts c_0 .. c_7 at bytes 0 .. 15, then these */
#define BNF_SWP_RES_IDX_BYTE        16u
#define BNF_SWP_RES_FLAGS_BYTE      17u /* bit 0 none, bit 1 applied */
#define BNF_SWP_RES_NUM_BYTE        18u
#define BNF_SWP_RES_DIFF_BYTE       20u /* 16 bits, little-endian */
#define BNF_XOR_LIST_ALIGN          256u /* member-list address alignment */
#define BNF_XOR_LIST_MAX            31u
/* Member-list entry: word 0 row [19:0], die [31:24]; word 1 code [1:0] */
#define BNF_XOR_ENTRY_BYTES         8u
/* Completion word 3 [23:16]: failing member of a rebuild (FFh when none) */
#define BNF_CPL_MEMBER_SHIFT        16
#define BNF_CPL_MEMBER_MASK         0x00FF0000u
#define BNF_CPL_MEMBER_NONE         0xFFu

/* Code-table image */
#define BNF_CTAB_HDR0_NB_SHIFT      16
#define BNF_CTAB_HDR0_NB_MASK       0x03FF0000u

#endif /* BNF_REGS_H */

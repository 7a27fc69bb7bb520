/*
 * bnf_drv.c: a small driver for the Basalt-NFC flash back-end controller (see bnf_drv.h).
 */
#include "bnf_drv.h"

#ifndef BNF_WMB
#define BNF_WMB() __sync_synchronize()
#endif
#ifndef BNF_RMB
#define BNF_RMB() __sync_synchronize()
#endif

static uint32_t rd(const struct bnf_dev *d, uint32_t off) { return d->regs[off >> 2]; }

static void wr(const struct bnf_dev *d, uint32_t off, uint32_t v) { d->regs[off >> 2] = v; }

int bnf_init(struct bnf_dev *d, volatile uint32_t *regs) {
  unsigned r;
  if (d == NULL || regs == NULL) return BNF_E_INVAL;
  d->regs = regs;
  if (rd(d, BNF_ID) != BNF_ID_VALUE) return BNF_E_NODEV;
  if ((rd(d, BNF_VERSION) & BNF_VERSION_MAJOR_MASK) >> BNF_VERSION_MAJOR_SHIFT !=
      BNF_VERSION_MAJOR_VALUE)
    return BNF_E_NODEV;
  d->config0 = rd(d, BNF_CONFIG0);
  d->config1 = rd(d, BNF_CONFIG1);
  wr(d, BNF_CTRL, rd(d, BNF_CTRL) & ~BNF_CTRL_ENABLE);
  for (r = 0; r < BNF_NUM_RINGS; r++) {
    d->sq[r].va = NULL;
    d->sq[r].size = 0;
    d->sq[r].tail = 0;
  }
  d->cq.va = NULL;
  d->cq.size = 0;
  d->cq.head = 0;
  d->cq.phase = BNF_CPL_PHASE;
  wr(d, BNF_ERR_STATUS, BNF_ERR_ALL);
  wr(d, BNF_IRQ_STATUS, BNF_IRQ_STATUS_CMPL);
  return BNF_OK;
}

/* A ring is (re)configured while the block is disabled: size 0 resets its pointers. */
int bnf_sq_setup(struct bnf_dev *d, unsigned ring, volatile uint32_t *va, uint64_t pa,
                 uint16_t entries, uint8_t weight, uint8_t tag_resv) {
  size_t i;
  if (ring >= BNF_NUM_RINGS || entries < 2 || va == NULL || (pa & (BNF_DESC_BYTES - 1)) != 0)
    return BNF_E_INVAL;
  for (i = 0; i < (size_t)entries * (BNF_DESC_BYTES / 4); i++) va[i] = 0;
  wr(d, BNF_SQ_SIZE(ring), 0);
  wr(d, BNF_SQ_TAIL(ring), 0);
  wr(d, BNF_SQ_BASE_LO(ring), (uint32_t)pa);
  wr(d, BNF_SQ_BASE_HI(ring), (uint32_t)(pa >> 32));
  wr(d, BNF_SQ_ARB(ring), (uint32_t)weight | ((uint32_t)tag_resv << BNF_SQ_ARB_RESV_SHIFT));
  wr(d, BNF_SQ_SIZE(ring), entries);
  d->sq[ring].va = va;
  d->sq[ring].pa = pa;
  d->sq[ring].size = entries;
  d->sq[ring].tail = 0;
  return BNF_OK;
}

/* The completion ring memory is cleared, so every phase bit starts at 0 and the first pass
 * of the block (phase 1) is recognised. */
int bnf_cq_setup(struct bnf_dev *d, volatile uint32_t *va, uint64_t pa, uint16_t entries,
                 uint8_t coal_count, uint16_t coal_timeout) {
  size_t i;
  if (entries < 2 || va == NULL || (pa & (BNF_CPL_BYTES - 1)) != 0) return BNF_E_INVAL;
  for (i = 0; i < (size_t)entries * (BNF_CPL_BYTES / 4); i++) va[i] = 0;
  BNF_WMB();
  wr(d, BNF_CQ_SIZE, 0);
  wr(d, BNF_CQ_HEAD, 0);
  wr(d, BNF_CQ_BASE_LO, (uint32_t)pa);
  wr(d, BNF_CQ_BASE_HI, (uint32_t)(pa >> 32));
  wr(d, BNF_CMPL_COAL,
     (uint32_t)coal_count | ((uint32_t)coal_timeout << BNF_CMPL_COAL_TIMEOUT_SHIFT));
  wr(d, BNF_CQ_SIZE, entries);
  d->cq.va = va;
  d->cq.pa = pa;
  d->cq.size = entries;
  d->cq.head = 0;
  d->cq.phase = BNF_CPL_PHASE;
  return BNF_OK;
}

void bnf_enable(struct bnf_dev *d, int on) {
  uint32_t v = rd(d, BNF_CTRL);
  wr(d, BNF_CTRL, on ? (v | BNF_CTRL_ENABLE) : (v & ~BNF_CTRL_ENABLE));
}

int bnf_set_suspend(struct bnf_dev *d, int on, unsigned reads, unsigned time_units) {
  uint32_t v;
  if (reads == 0 || reads > 255 || time_units > 0xFFFFu) return BNF_E_INVAL;
  v = rd(d, BNF_SCHED_CTRL);
  wr(d, BNF_SUSP_LIMIT, ((uint32_t)time_units << BNF_SUSP_LIMIT_TIME_SHIFT) |
                            ((uint32_t)reads & BNF_SUSP_LIMIT_READS_MASK));
  wr(d, BNF_SCHED_CTRL, on ? (v | BNF_SCHED_CTRL_SUSP_EN) : (v & ~BNF_SCHED_CTRL_SUSP_EN));
  return BNF_OK;
}

int bnf_set_vendor_suspend(struct bnf_dev *d, uint8_t opc_suspend, uint8_t opc_resume,
                           unsigned stat_susp_bit) {
  uint32_t v;
  if (stat_susp_bit > 7 || opc_suspend == opc_resume) return BNF_E_INVAL;
  v = rd(d, BNF_VENDOR_OPC) & BNF_VENDOR_OPC_ROFF_MASK;
  v |= (uint32_t)opc_suspend;
  v |= (uint32_t)opc_resume << BNF_VENDOR_OPC_RESUME_SHIFT;
  v |= ((uint32_t)stat_susp_bit << BNF_VENDOR_OPC_SBIT_SHIFT) & BNF_VENDOR_OPC_SBIT_MASK;
  wr(d, BNF_VENDOR_OPC, v);
  return BNF_OK;
}

static void desc_clear(struct bnf_desc *x) {
  unsigned i;
  for (i = 0; i < 16; i++) x->w[i] = 0;
}

void bnf_desc_read(struct bnf_desc *x, uint16_t cid, uint8_t die, uint32_t row,
                   unsigned cw_start, unsigned cw_count, unsigned code, uint64_t data_pa,
                   uint64_t meta_pa) {
  desc_clear(x);
  x->w[0] = BNF_OP_READ | ((uint32_t)cid << BNF_DESC_CID_SHIFT);
  x->w[1] = (row & BNF_DESC_ROW_MASK) | ((uint32_t)die << BNF_DESC_DIE_SHIFT);
  x->w[2] = (cw_start & BNF_DESC_CWS_MASK) |
            ((cw_count << BNF_DESC_CWC_SHIFT) & BNF_DESC_CWC_MASK) |
            ((code << BNF_DESC_CODE_SHIFT) & BNF_DESC_CODE_MASK);
  x->w[4] = (uint32_t)data_pa;
  x->w[5] = (uint32_t)(data_pa >> 32);
  x->w[6] = (uint32_t)meta_pa;
  x->w[7] = (uint32_t)(meta_pa >> 32);
}

void bnf_desc_program(struct bnf_desc *x, uint16_t cid, uint8_t die, uint32_t row,
                      unsigned cw_per_page, unsigned code, uint64_t data_pa, uint64_t meta_pa) {
  bnf_desc_read(x, cid, die, row, 0, cw_per_page, code, data_pa, meta_pa);
  x->w[0] = BNF_OP_PROGRAM | ((uint32_t)cid << BNF_DESC_CID_SHIFT);
}

void bnf_desc_simple(struct bnf_desc *x, uint8_t opcode, uint16_t cid, uint8_t die,
                     uint32_t row, uint8_t faddr, uint32_t fdata) {
  desc_clear(x);
  x->w[0] = opcode | ((uint32_t)cid << BNF_DESC_CID_SHIFT);
  x->w[1] = (row & BNF_DESC_ROW_MASK) | ((uint32_t)die << BNF_DESC_DIE_SHIFT);
  x->w[2] = (uint32_t)faddr << BNF_DESC_FADDR_SHIFT;
  x->w[3] = fdata;
}

/* The ring is full when the next tail would reach the head that the block reports (the slot
 * at the head may not have been fetched yet). */
int bnf_submit(struct bnf_dev *d, unsigned ring, const struct bnf_desc *x) {
  struct bnf_sq *q;
  uint16_t next;
  unsigned i;
  if (ring >= BNF_NUM_RINGS || d->sq[ring].va == NULL) return BNF_E_INVAL;
  q = &d->sq[ring];
  next = (uint16_t)((q->tail + 1u == q->size) ? 0u : q->tail + 1u);
  if (next == (uint16_t)(rd(d, BNF_SQ_HEAD(ring)) & BNF_SQ_PTR_MASK)) return BNF_E_FULL;
  for (i = 0; i < 16; i++) q->va[(size_t)q->tail * 16 + i] = x->w[i];
  BNF_WMB();
  q->tail = next;
  wr(d, BNF_SQ_TAIL(ring), q->tail);
  return BNF_OK;
}

/* Consumes the entry at the head if its phase bit is the current pass's. The block makes word 0
 * (with the phase bit) visible last, so once the phase matches, the words read after the read
 * barrier are the entry's. An entry lost to a completion-write error (ERR_STATUS completion
 * write error, CQ_TAIL lost count) keeps the phase bit of its last successful write, which two
 * passes later is the expected phase again: software that steps over a lost entry first writes
 * the current pass's phase into that entry's phase bit. Recovering from it (reading the error
 * log, resetting the ring) is the caller's. */
int bnf_poll_cpl(struct bnf_dev *d, struct bnf_cpl *out) {
  volatile uint32_t *e;
  uint32_t w0;
  uint32_t w2;
  if (d->cq.va == NULL) return BNF_E_INVAL;
  e = &d->cq.va[(size_t)d->cq.head * 4];
  w0 = e[0];
  if ((w0 & BNF_CPL_PHASE) != d->cq.phase) return BNF_E_EMPTY;
  BNF_RMB();
  w2 = e[2];
  out->cid = (uint16_t)(w0 & BNF_CPL_CID_MASK);
  out->status = (uint8_t)((w0 & BNF_CPL_STATUS_MASK) >> BNF_CPL_STATUS_SHIFT);
  out->ring = (uint8_t)((w0 & BNF_CPL_RING_MASK) >> BNF_CPL_RING_SHIFT);
  out->result = e[1];
  out->slot = (uint16_t)(w2 & BNF_CPL_SLOT_MASK);
  out->tag = (uint8_t)((w2 & BNF_CPL_TAG_MASK) >> BNF_CPL_TAG_SHIFT);
  out->failed_mask = (uint8_t)((w2 & BNF_CPL_FAILED_MASK) >> BNF_CPL_FAILED_SHIFT);
  out->sq_head = (uint16_t)(e[3] & BNF_CPL_HEAD_MASK);
  d->cq.head = (uint16_t)(d->cq.head + 1u);
  if (d->cq.head == d->cq.size) {
    d->cq.head = 0;
    d->cq.phase ^= BNF_CPL_PHASE;
  }
  wr(d, BNF_CQ_HEAD, d->cq.head);
  return BNF_OK;
}

/* Acknowledge the completion interrupt; poll the ring again afterwards, since entries written
 * while it was pending are not counted. */
void bnf_irq_ack(struct bnf_dev *d) { wr(d, BNF_IRQ_STATUS, BNF_IRQ_STATUS_CMPL); }

/* Loads one code image (word address 0 first, as the code-table generator writes it): every
 * word but the header first, header word 0 last, so the code becomes usable only when whole. */
int bnf_load_code(struct bnf_dev *d, unsigned code, const uint32_t *image, size_t words) {
  size_t i;
  uint32_t codes = (d->config1 & BNF_CONFIG1_CODES_MASK) >> BNF_CONFIG1_CODES_SHIFT;
  if (code >= codes || image == NULL || words < 3 ||
      words > (BNF_CTAB_SEL_ADDR_MASK >> BNF_CTAB_SEL_ADDR_SHIFT) + 1u)
    return BNF_E_INVAL;
  if (rd(d, BNF_CTAB_STATUS) & (1u << code)) return BNF_E_BUSY;
  wr(d, BNF_CTAB_SEL, code | (1u << BNF_CTAB_SEL_ADDR_SHIFT));
  for (i = 1; i < words; i++) wr(d, BNF_CTAB_DATA, image[i]);
  wr(d, BNF_CTAB_SEL, code);
  wr(d, BNF_CTAB_DATA, image[0]);
  if (rd(d, BNF_ERR_STATUS) & BNF_ERR_CTAB_REFUSED) {
    wr(d, BNF_ERR_STATUS, BNF_ERR_CTAB_REFUSED);
    return BNF_E_BUSY;
  }
  return (rd(d, BNF_CTAB_STATUS) & (1u << (BNF_CTAB_STATUS_LOADED_SHIFT + code))) ? BNF_OK
                                                                                 : BNF_E_INVAL;
}

int bnf_abort(struct bnf_dev *d, uint16_t cid, int *found) {
  uint32_t s;
  unsigned n = 0;
  wr(d, BNF_ABORT, cid);
  do {
    s = rd(d, BNF_ABORT_STATUS);
  } while ((s & BNF_ABORT_STATUS_BUSY) && ++n < 1000u);
  if (found != NULL) *found = (s & BNF_ABORT_STATUS_FOUND) ? 1 : 0;
  return BNF_OK;
}

int bnf_read_log(struct bnf_dev *d, struct bnf_log_rec *rec) {
  uint32_t w[4];
  unsigned i;
  if ((rd(d, BNF_LOG_COUNT) & BNF_LOG_COUNT_MASK) == 0) return BNF_E_EMPTY;
  for (i = 0; i < 4; i++) w[i] = rd(d, BNF_LOG_DATA(i)); /* LOG_DATA3 last: it pops */
  rec->cid = (uint16_t)(w[0] & BNF_LOG_W0_CID_MASK);
  rec->status = (uint8_t)(w[0] >> BNF_LOG_W0_STATUS_SHIFT);
  rec->tag = (uint8_t)(w[0] >> BNF_LOG_W0_TAG_SHIFT);
  rec->row = w[1] & BNF_LOG_W1_ROW_MASK;
  rec->die = (uint8_t)((w[1] & BNF_LOG_W1_DIE_MASK) >> BNF_LOG_W1_DIE_SHIFT);
  rec->ring = (uint8_t)((w[1] & BNF_LOG_W1_RING_MASK) >> BNF_LOG_W1_RING_SHIFT);
  rec->failed_mask = (uint8_t)(w[2] & BNF_LOG_W2_FAILED_MASK);
  rec->tier = (uint8_t)((w[2] & BNF_LOG_W2_TIER_MASK) >> BNF_LOG_W2_TIER_SHIFT);
  rec->retry_steps = (uint8_t)((w[2] & BNF_LOG_W2_RETRY_MASK) >> BNF_LOG_W2_RETRY_SHIFT);
  rec->iterations = (uint8_t)((w[2] & BNF_LOG_W2_ITER_MASK) >> BNF_LOG_W2_ITER_SHIFT);
  rec->crc_mismatch = (w[2] & BNF_LOG_W2_CRC) ? 1u : 0u;
  rec->lost = (w[2] & BNF_LOG_W2_LOST) ? 1u : 0u;
  rec->timestamp = w[3];
  return BNF_OK;
}

uint32_t bnf_err_status(struct bnf_dev *d, int clear) {
  uint32_t s = rd(d, BNF_ERR_STATUS) & BNF_ERR_ALL;
  if (clear && s != 0) wr(d, BNF_ERR_STATUS, s);
  return s;
}

void bnf_susp_get(struct bnf_dev *d, struct bnf_susp_cfg *c) {
  uint32_t v;
  c->enable = (rd(d, BNF_SCHED_CTRL) & BNF_SCHED_CTRL_SUSP_EN) != 0;
  v = rd(d, BNF_SUSP_LIMIT);
  c->reads = (uint8_t)(v & BNF_SUSP_LIMIT_READS_MASK);
  c->time = (uint16_t)((v & BNF_SUSP_LIMIT_TIME_MASK) >> BNF_SUSP_LIMIT_TIME_SHIFT);
  v = rd(d, BNF_VENDOR_OPC);
  c->opc_suspend = (uint8_t)(v & BNF_VENDOR_OPC_SUSP_MASK);
  c->opc_resume = (uint8_t)((v & BNF_VENDOR_OPC_RESUME_MASK) >> BNF_VENDOR_OPC_RESUME_SHIFT);
  c->feat_read_offset = (uint8_t)((v & BNF_VENDOR_OPC_ROFF_MASK) >> BNF_VENDOR_OPC_ROFF_SHIFT);
  c->stat_susp_bit = (uint8_t)((v & BNF_VENDOR_OPC_SBIT_MASK) >> BNF_VENDOR_OPC_SBIT_SHIFT);
}

int bnf_susp_set(struct bnf_dev *d, const struct bnf_susp_cfg *c) {
  uint32_t v;
  if (c->stat_susp_bit > 7)
    return BNF_E_INVAL;
  v = rd(d, BNF_SCHED_CTRL) & ~BNF_SCHED_CTRL_SUSP_EN;
  wr(d, BNF_SCHED_CTRL, v | (c->enable ? BNF_SCHED_CTRL_SUSP_EN : 0u));
  wr(d, BNF_SUSP_LIMIT, (uint32_t)c->reads | ((uint32_t)c->time << BNF_SUSP_LIMIT_TIME_SHIFT));
  wr(d, BNF_VENDOR_OPC,
     (uint32_t)c->opc_suspend | ((uint32_t)c->opc_resume << BNF_VENDOR_OPC_RESUME_SHIFT) |
         ((uint32_t)c->feat_read_offset << BNF_VENDOR_OPC_ROFF_SHIFT) |
         ((uint32_t)c->stat_susp_bit << BNF_VENDOR_OPC_SBIT_SHIFT));
  return BNF_OK;
}

int bnf_die_stat(struct bnf_dev *d, unsigned die, struct bnf_die_stat *s) {
  uint32_t v;
  unsigned dies = (d->config0 & BNF_CONFIG0_NUM_CH_MASK) *
                  ((d->config0 & BNF_CONFIG0_DIES_MASK) >> BNF_CONFIG0_DIES_SHIFT);
  if (die >= dies)
    return BNF_E_INVAL;
  v = rd(d, BNF_DIE_SUSP(die));
  s->susp_held = (uint16_t)(v & BNF_DIE_SUSP_HELD_MASK);
  s->susp_done = (uint16_t)((v & BNF_DIE_SUSP_DONE_MASK) >> BNF_DIE_SUSP_DONE_SHIFT);
  s->state = rd(d, BNF_DIE_STATE(die));
  s->errors = rd(d, BNF_DIE_ERR(die));
  return BNF_OK;
}

int bnf_phy_pauses(struct bnf_dev *d, unsigned ch, uint32_t *count) {
  if (ch >= (d->config0 & BNF_CONFIG0_NUM_CH_MASK))
    return BNF_E_INVAL;
  *count = rd(d, BNF_PHY_PAUSE(ch));
  return BNF_OK;
}

void bnf_perf_clear(struct bnf_dev *d) { wr(d, BNF_PERF_CTRL, BNF_PERF_CTRL_CLEAR); }

static unsigned num_dies(const struct bnf_dev *d) {
  return (d->config0 & BNF_CONFIG0_NUM_CH_MASK) *
         ((d->config0 & BNF_CONFIG0_DIES_MASK) >> BNF_CONFIG0_DIES_SHIFT);
}

int bnf_rlt_setup(struct bnf_dev *d, const uint32_t *sets, unsigned nsets, uint32_t ctrl_flags) {
  unsigned k;
  if (nsets > BNF_NUM_RLT_SETS || (ctrl_flags & BNF_RLT_CTRL_NUM_MASK) != 0)
    return BNF_E_INVAL;
  for (k = 0; k < nsets; k++)
    wr(d, BNF_RLT_SET(k), sets[k]);
  wr(d, BNF_RLT_CTRL, (uint32_t)nsets | ctrl_flags);
  return BNF_OK;
}

static void rlt_select(struct bnf_dev *d, unsigned die, unsigned grp) {
  wr(d, BNF_RLT_TRK_SEL, (uint32_t)die | ((uint32_t)grp << BNF_RLT_TRK_SEL_GRP_SHIFT));
}

int bnf_rlt_get(struct bnf_dev *d, unsigned die, unsigned grp, int *trk, unsigned *idx) {
  uint32_t v;
  if (die >= num_dies(d) || grp >= BNF_RLT_GROUPS)
    return BNF_E_INVAL;
  rlt_select(d, die, grp);
  /* The entry reaches RLT_TRK a few cycles after the selection: two transfers in between. */
  (void)rd(d, BNF_RLT_TRK_SEL);
  (void)rd(d, BNF_RLT_TRK_SEL);
  v = rd(d, BNF_RLT_TRK);
  *trk = (v & BNF_RLT_TRK_TRK) != 0;
  *idx = v & BNF_RLT_TRK_IDX_MASK;
  return BNF_OK;
}

int bnf_rlt_set(struct bnf_dev *d, unsigned die, unsigned grp, int trk, unsigned idx) {
  if (die >= num_dies(d) || grp >= BNF_RLT_GROUPS || idx > 6)
    return BNF_E_INVAL;
  rlt_select(d, die, grp);
  wr(d, BNF_RLT_TRK, (trk ? BNF_RLT_TRK_TRK : 0u) | (uint32_t)idx);
  return BNF_OK;
}

void bnf_rlt_clear(struct bnf_dev *d) { wr(d, BNF_RLT_CLEAR, 1u); }

void bnf_bch_enable(struct bnf_dev *d, int on) {
  wr(d, BNF_BCH_CTRL, on ? BNF_BCH_CTRL_EN : 0u);
}

void bnf_bch_counts(struct bnf_dev *d, struct bnf_bch_counts *out) {
  out->syn_nz = rd(d, BNF_BCH_SYN_NZ);
  out->corr = rd(d, BNF_BCH_CORR);
  out->fail = rd(d, BNF_BCH_FAIL);
  out->bits = rd(d, BNF_BCH_BITS);
}

void bnf_xor_enable(struct bnf_dev *d, int on) {
  wr(d, BNF_XOR_CTRL, on ? BNF_XOR_CTRL_EN : 0u);
}

int bnf_desc_sweep(struct bnf_desc *x, uint16_t cid, uint8_t die, uint32_t row, unsigned cw,
                   unsigned code, int apply, uint64_t res_pa) {
  if (cw > BNF_DESC_CWS_MASK || code > 3u || (res_pa & (BNF_SWP_RES_ALIGN - 1u)) != 0u)
    return BNF_E_INVAL;
  desc_clear(x);
  x->w[0] = BNF_OP_SWEEP | ((uint32_t)cid << BNF_DESC_CID_SHIFT);
  x->w[1] = (row & BNF_DESC_ROW_MASK) | ((uint32_t)die << BNF_DESC_DIE_SHIFT);
  x->w[2] = (cw & BNF_DESC_CWS_MASK) | (1u << BNF_DESC_CWC_SHIFT) |
            ((code << BNF_DESC_CODE_SHIFT) & BNF_DESC_CODE_MASK);
  x->w[4] = (uint32_t)res_pa;
  x->w[5] = (uint32_t)(res_pa >> 32);
  x->w[8] = apply ? BNF_DESC_SWP_APPLY : 0u;
  return BNF_OK;
}

int bnf_desc_xor_member(struct bnf_desc *x, unsigned ctx) {
  if (ctx > 15u) return BNF_E_INVAL;
  x->w[8] = BNF_DESC_XMODE_MEMBER | (ctx << BNF_DESC_XCTX_SHIFT);
  return BNF_OK;
}

int bnf_desc_xor_parity(struct bnf_desc *x, unsigned ctx, unsigned members) {
  if (ctx > 15u || members == 0u || members > BNF_XOR_LIST_MAX) return BNF_E_INVAL;
  x->w[8] = BNF_DESC_XMODE_PARITY | (ctx << BNF_DESC_XCTX_SHIFT) |
            (members << BNF_DESC_XCNT_SHIFT);
  return BNF_OK;
}

int bnf_desc_xor_rebuild(struct bnf_desc *x, uint64_t list_pa, unsigned n) {
  if (n == 0u || n > BNF_XOR_LIST_MAX || (list_pa & (BNF_XOR_LIST_ALIGN - 1u)) != 0u)
    return BNF_E_INVAL;
  x->w[8] = BNF_DESC_XMODE_REBUILD | (n << BNF_DESC_XCNT_SHIFT);
  x->w[10] = (uint32_t)list_pa;
  x->w[11] = (uint32_t)(list_pa >> 32);
  return BNF_OK;
}

void bnf_xor_list_entry(volatile uint32_t *entry, uint8_t die, uint32_t row, unsigned code) {
  entry[0] = (row & BNF_DESC_ROW_MASK) | ((uint32_t)die << BNF_DESC_DIE_SHIFT);
  entry[1] = code & 3u;
}

uint32_t bnf_xor_ctx_state(struct bnf_dev *d, unsigned ctx) {
  return rd(d, BNF_XOR_CTX_STATE(ctx & 15u));
}

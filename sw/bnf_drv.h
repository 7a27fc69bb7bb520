/*
 * bnf_drv.h: a small driver for the Basalt-NFC flash back-end controller.
 *
 * The caller provides the register window (32-bit accesses) and, for each ring, host memory
 * that the block can reach by DMA at a known bus address. The driver sets up the rings,
 * builds and submits descriptors, consumes completions by their phase bit, loads code-table
 * images and reads the error log. It does no locking and assumes coherent DMA memory; the
 * caller supplies a write barrier through BNF_WMB if its platform needs one other than the
 * compiler's full barrier.
 */
#ifndef BNF_DRV_H
#define BNF_DRV_H

#include <stddef.h>
#include <stdint.h>

#include "bnf_regs.h"

struct bnf_sq {
  volatile uint32_t *va; /* BNF_DESC_BYTES per entry */
  uint64_t pa;
  uint16_t size;
  uint16_t tail;
};

struct bnf_cq {
  volatile uint32_t *va; /* BNF_CPL_BYTES per entry */
  uint64_t pa;
  uint16_t size;
  uint16_t head;
  uint32_t phase;
};

struct bnf_dev {
  volatile uint32_t *regs;
  struct bnf_sq sq[BNF_NUM_RINGS];
  struct bnf_cq cq;
  uint32_t config0;
  uint32_t config1;
};

/* One descriptor: 16 little-endian words. */
struct bnf_desc {
  uint32_t w[16];
};

/* A consumed completion entry, decoded. */
struct bnf_cpl {
  uint16_t cid;
  uint8_t status;
  uint8_t ring;
  uint32_t result;     /* word 1: data bytes or the read decode summary */
  uint16_t slot;
  uint8_t tag;
  uint8_t failed_mask;
  uint16_t sq_head;
};

/* An error-log record. */
struct bnf_log_rec {
  uint16_t cid;
  uint8_t status;
  uint8_t tag;
  uint32_t row;
  uint8_t die;
  uint8_t ring;
  uint8_t failed_mask;
  uint8_t tier;
  uint8_t retry_steps;
  uint8_t iterations;
  uint8_t crc_mismatch;
  uint8_t lost;
  uint32_t timestamp;
};

enum {
  BNF_OK = 0,
  BNF_E_NODEV = -1,   /* wrong ID register or major version */
  BNF_E_INVAL = -2,   /* bad argument */
  BNF_E_FULL = -3,    /* submission ring full */
  BNF_E_BUSY = -4,    /* code-table write refused: a job uses the code */
  BNF_E_EMPTY = -5    /* nothing to consume */
};

int bnf_init(struct bnf_dev *d, volatile uint32_t *regs);
int bnf_sq_setup(struct bnf_dev *d, unsigned ring, volatile uint32_t *va, uint64_t pa,
                 uint16_t entries, uint8_t weight, uint8_t tag_resv);
int bnf_cq_setup(struct bnf_dev *d, volatile uint32_t *va, uint64_t pa, uint16_t entries,
                 uint8_t coal_count, uint16_t coal_timeout);
void bnf_enable(struct bnf_dev *d, int on);

/* Program and erase suspend for reads: on/off (SCHED_CTRL susp_en), reads served per suspend
 * (1 to 255) and the time limit in units of 64 core cycles (SUSP_LIMIT); the vendor suspend
 * and resume opcodes and the status bit that reads 1 while suspended (VENDOR_OPC). */
int bnf_set_suspend(struct bnf_dev *d, int on, unsigned reads, unsigned time_units);
int bnf_set_vendor_suspend(struct bnf_dev *d, uint8_t opc_suspend, uint8_t opc_resume,
                           unsigned stat_susp_bit);

void bnf_desc_read(struct bnf_desc *x, uint16_t cid, uint8_t die, uint32_t row,
                   unsigned cw_start, unsigned cw_count, unsigned code, uint64_t data_pa,
                   uint64_t meta_pa);
void bnf_desc_program(struct bnf_desc *x, uint16_t cid, uint8_t die, uint32_t row,
                      unsigned cw_per_page, unsigned code, uint64_t data_pa, uint64_t meta_pa);
void bnf_desc_simple(struct bnf_desc *x, uint8_t opcode, uint16_t cid, uint8_t die,
                     uint32_t row, uint8_t faddr, uint32_t fdata);

int bnf_submit(struct bnf_dev *d, unsigned ring, const struct bnf_desc *x);
int bnf_poll_cpl(struct bnf_dev *d, struct bnf_cpl *out);
void bnf_irq_ack(struct bnf_dev *d);

int bnf_load_code(struct bnf_dev *d, unsigned code, const uint32_t *image, size_t words);
int bnf_abort(struct bnf_dev *d, uint16_t cid, int *found);
int bnf_read_log(struct bnf_dev *d, struct bnf_log_rec *rec);
uint32_t bnf_err_status(struct bnf_dev *d, int clear);

/* Suspend settings (SCHED_CTRL.susp_en, SUSP_LIMIT, VENDOR_OPC); reads in units of reads,
 * susp_time in units of 64 core cycles; stat_susp_bit is the status bit that reads 1 while the
 * die is suspended. */
struct bnf_susp_cfg {
  int enable;
  uint8_t reads;
  uint16_t time;
  uint8_t opc_suspend;
  uint8_t opc_resume;
  uint8_t feat_read_offset;
  uint8_t stat_susp_bit;
};
void bnf_susp_get(struct bnf_dev *d, struct bnf_susp_cfg *c);
int bnf_susp_set(struct bnf_dev *d, const struct bnf_susp_cfg *c);

/* Per-die and per-channel status: suspend counts, sequencer state, PHY data-phase pauses. */
struct bnf_die_stat {
  uint16_t susp_held;   /* suspends that held the program or erase (saturating) */
  uint16_t susp_done;   /* suspends that found it already finished (saturating) */
  uint32_t state;       /* DIE_STATE: BNF_DIE_STATE_* fields */
  uint32_t errors;      /* DIE_ERR: four saturating byte counts */
};
int bnf_die_stat(struct bnf_dev *d, unsigned die, struct bnf_die_stat *s);
int bnf_phy_pauses(struct bnf_dev *d, unsigned ch, uint32_t *count);
void bnf_perf_clear(struct bnf_dev *d);

/* Read-level tracking: the sweep list (nsets offset sets, lowest reference first, each the four
 * read-offset feature bytes) and RLT_CTRL; one tracked offset (die, block group) read or set
 * (trk = 0: none) through RLT_TRK_SEL and RLT_TRK; every tracked offset cleared. */
int bnf_rlt_setup(struct bnf_dev *d, const uint32_t *sets, unsigned nsets, uint32_t ctrl_flags);
int bnf_rlt_get(struct bnf_dev *d, unsigned die, unsigned grp, int *trk, unsigned *idx);
int bnf_rlt_set(struct bnf_dev *d, unsigned die, unsigned grp, int trk, unsigned idx);
void bnf_rlt_clear(struct bnf_dev *d);
/* Outer BCH code (the Outer BCH code page): BCH_CTRL.en, and the four counters (results with
 * nonzero syndromes, engine successes, engine failures, corrected bits). */
struct bnf_bch_counts {
  uint32_t syn_nz;
  uint32_t corr;
  uint32_t fail;
  uint32_t bits;
};
void bnf_bch_enable(struct bnf_dev *d, int on);
void bnf_bch_counts(struct bnf_dev *d, struct bnf_bch_counts *out);
/* A read-level sweep of codeword cw of the page at (die, row) with code: the die reads it at
 * each sweep-list set; apply writes the chosen offset to the tracked-offset table; res_pa is
 * the 32-byte result area (BNF_SWP_RES_ALIGN-aligned) or 0 for none. Submit it on the
 * erase/maintenance ring. Arguments out of range return BNF_E_INVAL and change nothing. */
int bnf_desc_sweep(struct bnf_desc *x, uint16_t cid, uint8_t die, uint32_t row, unsigned cw,
                   unsigned code, int apply, uint64_t res_pa);
/* Cross-die XOR parity (the Cross-die XOR parity page). A member or parity descriptor is built
 * by bnf_desc_program first, a rebuild by bnf_desc_read; the calls below add word 8 (and the
 * member-list address). Arguments out of range return BNF_E_INVAL and change nothing. */
void bnf_xor_enable(struct bnf_dev *d, int on);
int bnf_desc_xor_member(struct bnf_desc *x, unsigned ctx);
int bnf_desc_xor_parity(struct bnf_desc *x, unsigned ctx, unsigned members);
int bnf_desc_xor_rebuild(struct bnf_desc *x, uint64_t list_pa, unsigned n);
void bnf_xor_list_entry(volatile uint32_t *entry, uint8_t die, uint32_t row, unsigned code);
uint32_t bnf_xor_ctx_state(struct bnf_dev *d, unsigned ctx);

#endif /* BNF_DRV_H */

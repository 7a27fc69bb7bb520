// bnf_sm_phy_job: one job of a PHY adapter model: a codeword read into freshly allocated slots
// (one, or three for a soft read) with its ph_cw reports, a read of a whole slot through the
// PHY read port, or a slot free.
class bnf_sm_phy_job;
  typedef enum int {
    PJ_READ,
    PJ_SLOT_READ,
    PJ_FREE
  } kind_e;
  kind_e kind;
  int case_id;
  int reads[$];  // read attempt per slot
  int rctx;
  bit rctx_vld;
  int slot;
  logic [W-1:0] rd_data[$];
  int got_slots[$];
  bit done;

  function new(kind_e kind);
    this.kind = kind;
    this.done = 1'b0;
    this.rctx = 0;
    this.rctx_vld = 1'b0;
    this.slot = 0;
    this.case_id = 0;
  endfunction
endclass

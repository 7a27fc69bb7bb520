# Timing constraints of bnf_top (units: ASAP7 libraries use picoseconds).
#
# clk: core clock, 500 MHz. phy_clk[c]: one PHY clock per channel, 200 MHz, asynchronous to clk
# and to each other. Every port has a delay relative to its own clock: the APB, AXI, interrupt,
# reset and test-mode ports to clk, the PHY interface of channel c to phy_clk[c]. The only paths
# between clock domains are the Gray-coded pointers of the asynchronous FIFOs and the ready/busy
# levels into their synchronizers (bnf_fifo_async, bnf_sync_bit), the FIFO storage that the
# read side selects once the synchronized pointer says a word is there, and the reset and
# test-mode levels that the PHY side synchronizes. The core clock and each PHY clock are one
# asynchronous clock group each; since an asynchronous group alone would leave these paths
# untimed, the groups let the paths through (-allow_paths) and each crossing is bounded to one
# core period of data path alone (-ignore_clock_latency: the two clock trees share no timing
# relation), so the bits of a Gray pointer arrive within one destination cycle of each other
# (a skew bound below the faster period) and a pointer value never decodes to a word that is
# not yet written. Hold is not checked between unrelated clocks: a synchronizer samples at any
# phase anyway. The PHY clocks have no paths among themselves.
#
# Port budgets. The ports of bnf_top face the SoC: the APB and AXI interconnect and the
# interrupt controller on clk, the flash PHY on phy_clk[c]. Their budget is a system one: a
# quarter of the port's clock period outside the block, for a registered neighbour's clock to
# output and the wire to or from it (every output of bnf_top is registered, and the
# requirements' interfaces are registered at the far end), leaving three quarters inside.
#
# Unit by unit (syn/synth.mk synthesizes each module bnf_top instantiates with this same file),
# a port of a unit is either a port of bnf_top wired straight through (the APB, AXI, interrupt
# and test-mode ports of bnf_regs, bnf_axi_mst, bnf_phy_adapter and bnf_rst_sync, whose rst_n_in
# is bnf_top's rst_n), which keeps its system budget, or an internal net of bnf_top, where the
# unit at the other end spends the rest of the period on the same path. Each such net has an
# arrival budget: the time after the clk edge at which the driving unit must have its output
# settled (output delay = period - arrival) and from which the receiving units count (input
# delay = arrival). A flop-to-flop path from one unit to another thus gets the arrival in the
# driver and the rest of the period in the receiver: the two ends add up to one period. The
# default arrival is half a period (1000 ps). A unit with a combinational path from an input to
# an output (a ready computed from the valids it arbitrates, a grant from a configuration level
# and a counter) adds its part in the middle: the path gets arrival(output) - arrival(input) in
# that unit, the driver of the input its arrival and the receiver of the output the rest, again
# one period in all. bnf_port_budget below sets the arrival of every port that differs from the
# default, unit by unit; the comment above each unit's list names every input-to-output path of
# the unit (output <- inputs, with their arrivals). The arrivals were chosen from the synthesis
# of both configurations (make synth, make synth SYNTH_CFG=boot) so that every part of every such
# chain meets its budget at WC and BC in both, with at least 100 ps to spare at WC in boot-2ch;
# enterprise-8ch, whose paths are deeper, meets them with less, and the ends in bnf_qm and
# bnf_sched are not timed against them (Integration page, "Synthesis and timing", "Port budgets
# of the units"). A path the list does not name has the default at both ends. The PHY
# interface of bnf_phy_adapter keeps the system budget relative to its own PHY clock (it is a
# port of bnf_top too). A unit carries one channel, so its PHY ports are scalars
# (phy_clk, phy_cle, ...) or buses of one channel (phy_din[15:0], phy_ce_n[DIES_PER_CH-1:0])
# instead of bnf_top's per-channel bits; bnf_ch_port below accepts both, and with no PHY ports
# (every other unit) no PHY clock exists.
#
# Hold: every input has a minimum delay of 20 ps and every output of 0, so each side of a port
# meets hold on its own. An input is driven by a flop of the neighbour (through its logic, if
# any), which switches no sooner than its clock to output: at least 27 ps for an ASAP7 flop at
# BC with no load, 59 ps at WC. 20 ps lies below that and above the flops' hold time (at most
# 10 ps at BC, 19 ps at WC), so a flop that samples an input port directly passes with ideal
# clocks; the clock skew between the two ends is the layout's (clock tree, hold repair).

set core_period 2000
set phy_period  5000
# system budget of a port of bnf_top, fraction of its clock period
set top_io_pct  0.25
# default arrival at a unit port (an internal net of bnf_top), fraction of the core period
set unit_io_pct 0.5
set min_in_delay  20
set min_out_delay 0
set bnf_is_top [expr {[current_design] eq "bnf_top"}]

create_clock -name clk -period $core_period [get_ports clk]

# Ports are looked up by name among all ports: get_ports of a bus pattern that matches no port
# ("phy_clk[*]" in a unit) stops OpenSTA with "stoi" instead of returning nothing.
proc bnf_ports_re {re} {
  set r [list]
  foreach p [concat [all_inputs] [all_outputs]] {
    if {[regexp $re [get_full_name $p]]} {
      lappend r $p
    }
  }
  return $r
}

# Port of channel c: bit c of a per-channel port of bnf_top, or the scalar port of the one
# channel of a unit (bnf_phy_adapter).
proc bnf_ch_port {name c} {
  set p [bnf_ports_re "^${name}\\\[${c}\\\]\$"]
  if {[llength $p] == 0 && $c == 0} {
    set p [bnf_ports_re "^${name}\$"]
  }
  if {[llength $p] != 1} {
    error "bnf_top.sdc: no port $name for channel $c"
  }
  return $p
}

set phy_clocks {}
set num_ch [llength [bnf_ports_re {^phy_clk\[[0-9]+\]$}]]
if {$num_ch == 0 && [llength [bnf_ports_re {^phy_clk$}]] == 1} {
  set num_ch 1
}
for {set c 0} {$c < $num_ch} {incr c} {
  create_clock -name phy_clk_$c -period $phy_period [bnf_ch_port phy_clk $c]
  lappend phy_clocks phy_clk_$c
}

foreach pc $phy_clocks {
  # Unrelated clocks: asynchronous, paths kept so that the bounds below time them.
  set_clock_groups -asynchronous -allow_paths -group clk -group $pc
  # Gray pointers, synchronizer inputs, FIFO storage to read data: one core period of data
  # path, bit to bit skew below one destination period.
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks $pc]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks $pc] -to [get_clocks clk]
  # A synchronizer's first flop resolves metastability; no hold relation between the clocks.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks $pc]
  set_false_path -hold -from [get_clocks $pc] -to [get_clocks clk]
}
if {[llength $phy_clocks] > 1} {
  # PHY clocks of different channels: no path between them (each channel's logic is its own).
  set groups [list]
  foreach pc $phy_clocks {
    lappend groups -group $pc
  }
  set_clock_groups -asynchronous {*}$groups
}

# ---- Arrival budgets of unit ports (ps after the clk edge), by unit ----
# bnf_port_budget <unit> {<port> <arrival> ...}: the ports of the unit being timed whose arrival
# is not the default; a bus is named without its index. The paths listed in the comments are
# all the input-to-output paths of the units (found by timing every input port to every output
# port of each unit synthesized in both configurations; bnf_qm and bnf_sched in boot-2ch only):
# "out (out at A) <- in1, in2 at B" means the unit's output settles by A given its inputs at B.
set bnf_budget [dict create]
proc bnf_port_budget {unit ports} {
  global bnf_budget
  if {[current_design] eq $unit} {
    set bnf_budget [dict create {*}$ports]
  }
}
# bnf_axi_mst
#   dh_ar_ready (out at 1000) <- qf_ar_valid at 500; dh_ar_valid at 690
#   ds_aw_ready (out at 1000) <- ds_aw_valid, qc_aw_valid at 500
#   qc_aw_ready (out at 1000) <- ds_aw_valid, qc_aw_valid at 500
#   qf_ar_ready (out at 1000) <- qf_ar_valid at 500; dh_ar_valid at 690
bnf_port_budget bnf_axi_mst {
  dh_ar_addr                   1250
  dh_ar_len                    1250
  dh_ar_valid                  690
  dh_r_data                    750
  dh_r_id                      500
  dh_r_last                    750
  dh_r_ready                   1250
  dh_r_resp                    500
  dh_r_valid                   750
  ds_aw_valid                  500
  ds_b_id                      750
  ds_w_data                    1500
  ds_w_last                    1250
  ds_w_ready                   750
  qc_aw_valid                  500
  qf_ar_valid                  500
}
# bnf_bch_rd
#   ev_corr (out at 1100) <- bc_res_ready at 950
#   ev_fail (out at 1100) <- bc_res_ready at 950
#   ev_nz (out at 1200) <- bf_res_ready[*], ms_res_ready at 1000
bnf_port_budget bnf_bch_rd {
  bc_res_ctx                   250
  bc_res_ready                 950
  bc_res_valid                 500
  bf_res_ctx                   250
  bf_res_valid                 500
  ev_corr                      1100
  ev_fail                      1100
  ev_nz                        1200
  ms_res_ctx                   250
  ms_res_valid                 500
}
# bnf_buf
#   cs_alloc_ready[*] (out at 1250) <- cfg_pool_read_min[*], cs_alloc_n[*], cs_alloc_pool[*],
#       dh_alloc_pool at 250; dh_alloc_n[*] at 490; cs_alloc_valid[*], cs_rc_alloc_n[*],
#       cs_rc_alloc_valid[*], dh_alloc_valid at 500
#   cs_rc_alloc_ready[*] (out at 1250) <- cfg_pool_read_min[*], cs_alloc_n[*], cs_alloc_pool[*],
#       dh_alloc_pool at 250; dh_alloc_n[*] at 490; cs_alloc_valid[*], cs_rc_alloc_n[*],
#       cs_rc_alloc_valid[*], dh_alloc_valid at 500
#   dh_alloc_ready (out at 1200) <- cfg_pool_read_min[*], cs_alloc_n[*], cs_alloc_pool[*],
#       dh_alloc_pool at 250; dh_alloc_n[*] at 490; cs_alloc_valid[*], cs_rc_alloc_n[*],
#       cs_rc_alloc_valid[*], dh_alloc_valid at 500
#   dh_free_ready (out at 1000) <- ph_free_valid[*] at 350; dh_free_valid, ds_free_valid,
#       rc_free_valid, sd_free_valid at 500
#   ds_free_ready (out at 1000) <- ph_free_valid[*] at 350; dh_free_valid, ds_free_valid,
#       rc_free_valid, sd_free_valid at 500
#   ph_free_ready[*] (out at 1000) <- ph_free_valid[*] at 350; dh_free_valid, ds_free_valid,
#       rc_free_valid, sd_free_valid at 500
#   rc_free_ready (out at 1000) <- ph_free_valid[*] at 350; dh_free_valid, ds_free_valid,
#       rc_free_valid, sd_free_valid at 500
#   sd_free_ready (out at 1250) <- ph_free_valid[*] at 350; dh_free_valid, ds_free_valid,
#       rc_free_valid, sd_free_valid at 500
bnf_port_budget bnf_buf {
  cfg_pool_read_min            250
  cs_alloc_n                   250
  cs_alloc_pool                250
  cs_alloc_ready               1250
  cs_alloc_valid               500
  cs_rc_alloc_n                500
  cs_rc_alloc_ready            1250
  cs_rc_alloc_valid            500
  dh_alloc_n                   490
  dh_alloc_pool                250
  dh_alloc_ready               1200
  dh_alloc_valid               500
  dh_free_valid                500
  dh_wr_ready                  750
  ds_free_valid                500
  ds_rdat_valid                750
  ph_free_valid                350
  ph_rdat_ready                1250
  ph_rdat_valid                750
  rc_free_valid                500
  sc0_rdat_ready               1250
  sc0_rdat_valid               500
  sc1_rdat_ready               1250
  sc1_rdat_valid               500
  sc2_rdat_ready               1250
  sc2_rdat_valid               500
  sd_free_ready                1250
  sd_free_valid                500
}
# bnf_chseq
#   cs_sw_start (out at 1500) <- cfg_to_erase[*], cfg_to_other[*], ph_st_valid at 500;
#       cfg_to_prog[*], cfg_to_read[*] at 750; cfg_poll_mode, cfg_retry_max[*], ph_rb_n[*],
#       ph_st_data[*] at 1000
bnf_port_budget bnf_chseq {
  cfg_to_erase                 500
  cfg_to_other                 500
  cfg_to_prog                  750
  cfg_to_read                  750
  cs_alloc_n                   250
  cs_alloc_pool                250
  cs_alloc_ready               1250
  cs_alloc_valid               500
  cs_free_ready                1250
  cs_rc_alloc_n                250
  cs_rc_alloc_ready            1250
  cs_rc_alloc_valid            500
  cs_sw_start                  1500
  ctab_wr_addr                 600
  ctab_wr_code                 600
  ctab_wr_valid                600
  ph_st_valid                  500
}
# bnf_dma
#   da_data[*] (out at 1250) <- ds_rdat_data[*], xo_rdat_data[*] at 1000
#   da_valid (out at 1000) <- ds_rdat_valid, xo_rdat_valid at 750
#   dh_r_ready (out at 1000) <- dh_wr_ready at 750
#   dh_xa_valid (out at 1000) <- dh_wr_ready at 750
#   dh_xe_clear[*] (out at 1530) <- dh_stg_ready, enc_done_slot[*], enc_done_valid at 500;
#       ctab_hold[*], dh_xr_req_ready, qm_h2s_code[*], qm_h2s_valid at 1000; dh_alloc_ready at 1200
#   dh_xe_mfail (out at 1000) <- dh_stg_ready, enc_done_valid at 500
#   dh_xe_sinc (out at 1250) <- xs_broken[*], xs_count[*] at 750
#   dh_xe_staged (out at 1000) <- dh_stg_ready, enc_done_slot[*], enc_done_valid at 500
#   dh_xe_staged_ctx[*] (out at 1000) <- enc_done_slot[*] at 500
#   ds_b_ready (out at 1000) <- ds_b_id[*] at 750
#   ds_rdat_ready (out at 1000) <- ds_w_ready at 750
#   ds_w_data[*] (out at 1250) <- ds_rdat_data[*], xo_rdat_data[*] at 1000
#   ds_w_last (out at 1250) <- ds_rdat_last, xo_rdat_last at 1000
#   ds_w_valid (out at 1000) <- ds_rdat_valid, xo_rdat_valid at 750
#   enc_done_ready (out at 1000) <- dh_stg_ready at 500
#   qm_h2s_ready (out at 1250) <- ctab_hold[*], qm_h2s_code[*] at 1000
#   rc_s2h_ready (out at 1250) <- xo_valid at 1000
#   xo_rdat_ready (out at 1000) <- ds_w_ready at 750
#   xs_xr_ready (out at 1000) <- dh_wr_ready at 750
bnf_port_budget bnf_dma {
  da_data                      1250
  dh_alloc_n                   490
  dh_alloc_pool                250
  dh_alloc_ready               1200
  dh_alloc_valid               500
  dh_ar_id                     750
  dh_ar_ready                  1250
  dh_ar_valid                  500
  dh_free_valid                500
  dh_stg_ready                 500
  dh_wr_ready                  750
  dh_xe_clear                  1530
  dh_xe_sinc                   1250
  dh_xrec_ctx                  750
  dh_xrec_live                 750
  dh_xrec_mode                 750
  ds_aw_valid                  500
  ds_b_id                      750
  ds_done_ctx                  500
  ds_done_valid                500
  ds_free_valid                500
  ds_rdat_valid                750
  ds_w_data                    1250
  ds_w_last                    1250
  ds_w_ready                   750
  enc_done_slot                500
  enc_done_valid               500
  enc_job_code                 750
  enc_job_ready                1250
  qm_h2s_ready                 1250
  rc_s2h_ready                 1250
  xo_rdat_valid                750
  xs_broken                    750
  xs_count                     750
}
# bnf_ldpc_bf
#   bf_job_ready (out at 1000) <- bf_job_code[*] at 500; ctab_hold[*] at 750
bnf_port_budget bnf_ldpc_bf {
  bf_job_code                  500
  ctab_hold                    750
  ctab_wr_addr                 600
  ctab_wr_code                 600
  ctab_wr_valid                600
}
# bnf_ldpc_enc
#   enc_job_ready (out at 1250) <- ctab_hold[*], enc_job_code[*] at 750
bnf_port_budget bnf_ldpc_enc {
  ctab_hold                    750
  ctab_wr_addr                 600
  ctab_wr_code                 600
  ctab_wr_valid                600
  enc_done_slot                500
  enc_done_valid               500
  enc_job_code                 750
  enc_job_ready                1250
}
# bnf_ldpc_ms
#   ms_job_ready (out at 1000) <- ctab_hold[*], ms_job_code[*], sc_pair_valid at 750
#   ms_pair_take (out at 1250) <- ctab_hold[*], ms_job_code[*], sc_pair_valid at 750; ms_job_valid
#       at 1000
bnf_port_budget bnf_ldpc_ms {
  ctab_hold                    750
  ctab_wr_addr                 600
  ctab_wr_code                 600
  ctab_wr_valid                600
  ms_job_code                  750
  ms_pair_take                 1250
  sc_llr_ready                 500
  sc_pair_valid                750
}
# bnf_ldpc_soft
#   sc0_rdat_ready (out at 1250) <- sc0_rdat_valid, sc1_rdat_valid, sc2_rdat_valid at 500;
#       sc_llr_ready at 750
#   sc1_rdat_ready (out at 1250) <- sc0_rdat_valid, sc1_rdat_valid, sc2_rdat_valid at 500;
#       sc_llr_ready at 750
#   sc2_rdat_ready (out at 1250) <- sc0_rdat_valid, sc1_rdat_valid, sc2_rdat_valid at 500;
#       sc_llr_ready at 750
#   sc_job_ready (out at 1250) <- sc_job_code[*] at 750; ctab_hold[*] at 1000
bnf_port_budget bnf_ldpc_soft {
  ctab_wr_addr                 600
  ctab_wr_code                 600
  ctab_wr_valid                600
  ms_pair_take                 1250
  sc0_rdat_ready               1250
  sc0_rdat_valid               500
  sc1_rdat_ready               1250
  sc1_rdat_valid               500
  sc2_rdat_ready               1250
  sc2_rdat_valid               500
  sc_job_code                  750
  sc_job_ready                 1250
  sc_llr_ready                 750
  sc_pair_valid                500
}
# bnf_phy_adapter
#   cs_free_ready (out at 1250) <- ph_free_ready at 1000
#   ph_rdat_ready (out at 1250) <- ph_rdat_valid at 750
bnf_port_budget bnf_phy_adapter {
  cs_free_ready                1250
  ph_cw_rctx                   750
  ph_cw_rctx_vld               750
  ph_cw_ready                  1500
  ph_cw_slot                   750
  ph_free_valid                350
  ph_rdat_ready                1250
  ph_rdat_valid                750
  ph_st_valid                  500
}
# bnf_qm
#   mr_take (out at 1500) <- mr_ring[*], mr_valid at 1000
#   rc_cw_ready (out at 1000) <- sd_done_valid, xd_valid at 500; rc_cw_valid, xc_valid at 750
#   sd_done_ready (out at 1000) <- sd_done_valid, xd_valid at 500
#   sts_abort_busy (out at 1000) <- rg_abort_valid at 750
#   xc_ready (out at 1000) <- sd_done_valid, xd_valid at 500; xc_valid at 750
#   xd_ready (out at 1000) <- xd_valid at 500
bnf_port_budget bnf_qm {
  mr_take                      1500
  qc_aw_valid                  500
  qf_ar_valid                  500
  qm_ab_aborted                500
  qm_abort_valid               500
  qm_cmd_valid                 750
  qm_h2s_ready                 1250
  qm_pc_open                   500
  rc_cw_valid                  750
  rg_abort_valid               750
  sd_done_valid                500
  xa_tag                       1250
  xa_valid                     1250
  xc_valid                     750
  xd_valid                     500
}
# bnf_rcv
#   bc_res_ready (out at 950) <- bc_res_ctx[*], bc_res_valid, ds_done_ctx[*], ds_done_valid,
#       ms_res_ctx[*], ms_res_valid at 500
#   bf_res_ready[*] (out at 1000) <- bc_res_ctx[*], bc_res_valid, bf_res_ctx[*], bf_res_valid[*],
#       ds_done_ctx[*], ds_done_valid, ms_res_ctx[*], ms_res_valid at 500
#   ds_done_ready (out at 1000) <- ds_done_ctx[*], ds_done_valid at 500
#   ms_res_ready (out at 1000) <- ds_done_ctx[*], ds_done_valid, ms_res_ctx[*], ms_res_valid at 500
#   ph_cw_ready[*] (out at 1500) <- bc_res_ctx[*], bc_res_valid, bf_res_ctx[*], bf_res_valid[*],
#       ds_done_ctx[*], ds_done_valid, ms_res_ctx[*], ms_res_valid at 500; ph_cw_rctx[*],
#       ph_cw_rctx_vld[*], ph_cw_slot[*], sd_rd_drop_ctx[*] at 750; ph_cw_valid[*], sd_rd_drop_valid
#       at 1000
#   sd_rd_drop_ready (out at 1250) <- bc_res_ctx[*], bc_res_valid, bf_res_ctx[*], bf_res_valid[*],
#       ds_done_ctx[*], ds_done_valid, ms_res_ctx[*], ms_res_valid at 500; sd_rd_drop_ctx[*] at 750;
#       sd_rd_drop_valid at 1000
bnf_port_budget bnf_rcv {
  bc_res_ctx                   500
  bc_res_ready                 950
  bc_res_valid                 500
  bf_job_code                  500
  bf_res_ctx                   500
  bf_res_valid                 500
  ds_done_ctx                  500
  ds_done_valid                500
  ms_job_code                  500
  ms_res_ctx                   500
  ms_res_valid                 500
  ph_cw_rctx                   750
  ph_cw_rctx_vld               750
  ph_cw_ready                  1500
  ph_cw_slot                   750
  rc_cw_valid                  750
  rc_free_valid                500
  rc_s2h_ready                 1250
  sc_job_code                  500
  sc_job_ready                 1250
  sd_rd_drop_ctx               750
  sd_rd_drop_ready             1250
}
# bnf_regs
bnf_port_budget bnf_regs {
  cfg_pool_read_min            250
  cfg_susp_time                500
  cfg_to_erase                 500
  cfg_to_other                 500
  cfg_to_prog                  500
  cfg_to_read                  500
  ctab_hold                    500
  ctab_wr_addr                 600
  ctab_wr_code                 600
  ctab_wr_valid                600
  ev_bch_corr                  1100
  ev_bch_fail                  1100
  ev_bch_nz                    1200
  rg_abort_valid               750
  sts_xor_ctx_state            1250
}
# bnf_rlt_sweep
bnf_port_budget bnf_rlt_sweep {
  cs_sw_start                  1500
}
# bnf_rst_sync
#   rst_n_out (out at 1000) <- rst_n_in, test_mode at 500
bnf_port_budget bnf_rst_sync {
  rst_n_in                     500
}
# bnf_sched
#   rc_rd_ready (out at 1000) <- qm_cmd_valid at 750
bnf_port_budget bnf_sched {
  cfg_susp_time                750
  dh_stg_ready                 500
  qm_abort_valid               500
  qm_cmd_valid                 750
  sd_done_valid                500
  sd_free_ready                1250
  sd_free_valid                500
  sd_rd_drop_ctx               750
  sd_rd_drop_ready             1250
}
# bnf_xor
#   sts_xor_ctx_state[*] (out at 1250) <- dh_xrec_ctx[*], dh_xrec_live[*], dh_xrec_mode[*] at 750
bnf_port_budget bnf_xor {
  dh_xe_clear                  1530
  dh_xe_sinc                   1250
  dh_xrec_ctx                  750
  dh_xrec_live                 750
  dh_xrec_mode                 750
  sts_xor_ctx_state            1250
  xs_broken                    750
  xs_count                     750
}
# bnf_xor_rb
#   dh_ar_ready (out at 1250) <- m_ar_ready at 1000
#   dh_r_data[*] (out at 1000) <- m_r_data[*] at 750
#   dh_r_id[*] (out at 1000) <- m_r_id[*] at 500
#   dh_r_last (out at 1000) <- m_r_last at 750
#   dh_r_resp[*] (out at 1000) <- m_r_resp[*] at 500
#   dh_r_valid (out at 1000) <- m_r_id[*] at 500; m_r_valid at 750
#   m_ar_addr[*] (out at 1250) <- dh_ar_addr[*] at 1000
#   m_ar_id[*] (out at 1000) <- dh_ar_id[*] at 750
#   m_ar_len[*] (out at 1250) <- dh_ar_len[*] at 1000
#   m_ar_valid (out at 690) <- dh_ar_valid at 500
#   m_r_ready (out at 1250) <- m_r_id[*] at 500; dh_r_ready at 1000
#   mr_valid (out at 1000) <- ab_aborted[*] at 500
#   xa_tag[*] (out at 1250) <- ab_aborted[*], pc_open[*] at 500
#   xa_valid (out at 1250) <- ab_aborted[*], pc_open[*] at 500
bnf_port_budget bnf_xor_rb {
  ab_aborted                   500
  da_data                      1250
  dh_ar_id                     750
  dh_ar_ready                  1250
  dh_ar_valid                  500
  m_ar_addr                    1250
  m_ar_len                     1250
  m_ar_valid                   690
  m_r_data                     750
  m_r_id                       500
  m_r_last                     750
  m_r_ready                    1250
  m_r_resp                     500
  m_r_valid                    750
  mr_take                      1500
  pc_open                      500
  xa_tag                       1250
  xa_valid                     1250
  xc_valid                     500
  xd_valid                     500
  xo_rdat_valid                500
}

# Core-side ports.
set core_in [list]
foreach p [all_inputs -no_clocks] {
  set n [get_full_name $p]
  if {![string match "phy_*" $n]} {
    lappend core_in $p
  }
}
set core_out [list]
foreach p [all_outputs] {
  set n [get_full_name $p]
  if {![string match "phy_*" $n]} {
    lappend core_out $p
  }
}
# Delay of a core-side port: bnf_top's own ports and the ports of a unit that are bnf_top's
# ports under the same name get the system budget (bnf_rst_sync's rst_n_in, bnf_top's rst_n,
# has it in the unit's list); every other port of a unit its arrival from bnf_port_budget, or
# the default.
set top_io_delay [expr {$core_period * $top_io_pct}]
set unit_arrival [expr {$core_period * $unit_io_pct}]
set sys_ports {test_mode paddr psel penable pwrite pwdata pstrb pprot prdata pready pslverr
               irq_cmpl irq_err m_axi_*}
proc bnf_arrival {p} {
  global bnf_is_top sys_ports bnf_budget unit_arrival core_period top_io_delay
  set base [regsub {\[[0-9]+\]$} [get_full_name $p] ""]
  set is_in [expr {[get_property $p direction] eq "input"}]
  set sys $bnf_is_top
  foreach pat $sys_ports {
    if {[string match $pat $base]} {
      set sys 1
    }
  }
  if {$sys} {
    return [expr {$is_in ? $top_io_delay : $core_period - $top_io_delay}]
  }
  if {[dict exists $bnf_budget $base]} {
    return [dict get $bnf_budget $base]
  }
  return $unit_arrival
}
# Port delays count from the arrival of the port's clock at a clock pin of one of the design's
# own flops (-reference_pin): the flops at the other end of a port, a neighbouring unit's or the
# SoC's, sit on the same balanced clock tree once integrated. With ideal clocks (synthesis) the
# reference is the clock edge itself; after clock-tree synthesis it is the tree's insertion
# delay, so a port's hold and setup are checked against a neighbour clocked as late as this
# design's own flops, not against an ideal clock at the port.
proc bnf_ref_pin {clk} {
  set pins [all_registers -clock_pins -clock $clk]
  if {[llength $pins] == 0} {
    error "bnf_top.sdc: no flop clocked by $clk for the ports' reference pin"
  }
  return [lindex $pins 0]
}
set clk_ref [bnf_ref_pin clk]
foreach p $core_in {
  set_input_delay -max [bnf_arrival $p] -clock clk -reference_pin $clk_ref $p
  set_input_delay -min $min_in_delay -clock clk -reference_pin $clk_ref $p
}
foreach p $core_out {
  set_output_delay -max [expr {$core_period - [bnf_arrival $p]}] -clock clk \
    -reference_pin $clk_ref $p
  set_output_delay -min $min_out_delay -clock clk -reference_pin $clk_ref $p
}

# PHY ports of channel c, relative to phy_clk[c]; ce_n and rb_n are per die.
set dies [expr {$num_ch > 0 ? [llength [bnf_ports_re {^phy_ce_n\[[0-9]+\]$}]] / $num_ch : 0}]
for {set c 0} {$c < $num_ch} {incr c} {
  set ins  [list [bnf_ch_port phy_rst_n $c] [bnf_ch_port phy_din_valid $c]]
  set outs [list [bnf_ch_port phy_cle $c] [bnf_ch_port phy_ale $c] \
                 [bnf_ch_port phy_wen $c] [bnf_ch_port phy_ren $c]]
  for {set b 0} {$b < 16} {incr b} {
    set i [expr {$c * 16 + $b}]
    lappend ins  [get_ports "phy_din\[$i\]"]
    lappend outs [get_ports "phy_dout\[$i\]"]
  }
  for {set d 0} {$d < $dies} {incr d} {
    set i [expr {$c * $dies + $d}]
    lappend ins  [get_ports "phy_rb_n\[$i\]"]
    lappend outs [get_ports "phy_ce_n\[$i\]"]
  }
  set phy_ref [bnf_ref_pin phy_clk_$c]
  set_input_delay  -max [expr {$phy_period * $top_io_pct}] -clock phy_clk_$c \
    -reference_pin $phy_ref $ins
  set_output_delay -max [expr {$phy_period * $top_io_pct}] -clock phy_clk_$c \
    -reference_pin $phy_ref $outs
  set_input_delay  -min $min_in_delay  -clock phy_clk_$c -reference_pin $phy_ref $ins
  set_output_delay -min $min_out_delay -clock phy_clk_$c -reference_pin $phy_ref $outs
}

// xor_stripe: stripes across all channels, their parity pages, and the rebuild of every page of
// a failed die (Cross-die XOR parity, sections Function and Member list).
//
// Two rounds of XOR_CTX stripes, one per context: in round 0 each stripe has P pages (P = 8, or
// the number of dies when fewer), P - 1 member programs and the parity program, on P dies in
// channel-first order (so at enterprise-8ch every stripe spans all eight channels); in round 1
// each has P - 1 pages and its parity first, so that the lists of its rebuilds have an even
// length (the K0 correction of the CRC field) and a parity page is rebuilt. Pages of two
// codewords (PAGE_CFG 2), a few bit errors per codeword (bit-flip corrects them, so the XOR
// takes the decoders' output). The scoreboard checks every parity page on its die against the
// model's image, and every page is read back and checked. Then die F (in both rounds' first
// stripe, a member in round 0 and the parity in round 1) is marked failed (every read of it
// noise), and every page of it is rebuilt from the other pages of its stripe: whole pages, one
// codeword alone (the second rebuild), lists reversed and in submission order. Each rebuild's
// REBUILT completion, member index FFh and word 1 (its members' decode summary) come from the
// model, its sectors are checked in host memory, and the model's rebuilt sectors are compared
// with the programmed data. At the end: no error-log record (REBUILT is a success),
// XOR_REB_CNT counts the rebuilds, XOR_ERR_CNT is zero and every context is free.
class bnf_test_xor_stripe extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_stripe", env);
  endfunction

  virtual task body();
    int pp;
    int f;
    int n_rb;
    bnf_desc mem[2][XOR_NCTX][$];
    bnf_desc par[2][XOR_NCTX];
    bnf_desc all[$];
    bnf_desc rbs[$];
    logic [31:0] v;
    int n;
    env.set_array_times(600, 2500, 3000);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 3;
    env.fw.cw_per_page = 2;
    xor_init();
    if (failed()) return;
    pp = (NUM_DIES < 8) ? NUM_DIES : 8;
    f  = die_striped(0);
    // Programs: round r, stripe s on dies d[P * s + k], its parity at k = P - 1 (round 0) or
    // k = 0 (round 1).
    for (int r = 0; r < 2; r++) begin
      for (int s = 0; s < XOR_NCTX; s++) begin
        int dies [$];
        int pdie;
        int np;
        int row;
        np  = pp - r;
        row = env.make_row(60, 4 * r + s);
        stripe_dies(pp * s, np, dies);
        if (r == 0) begin
          pdie = dies[np-1];
          dies.delete(np - 1);
        end else begin
          pdie = dies[0];
          dies.delete(0);
        end
        submit_stripe(dies, pdie, row, s, mem[r][s], par[r][s]);
        foreach (mem[r][s][i]) all.push_back(mem[r][s][i]);
        all.push_back(par[r][s]);
      end
    end
    settle(3_000_000, "stripes programmed");
    if (failed()) return;
    check_ctx_free("after the parity programs");
    // Every page read back.
    foreach (all[i]) begin
      bnf_desc rd;
      rd = env.new_read(RING_HOST_RD, all[i].die, int'(all[i].row), 0, env.fw.cw_per_page);
      env.submit(rd);
    end
    settle(3_000_000, "every page read back");
    if (failed()) return;
    if (!rebuild_on) return;
    // Die F fails; every page of it is rebuilt.
    env.err.set_die_fail(f, DF_UNCORR);
    n_rb = 0;
    for (int r = 0; r < 2; r++) begin
      for (int s = 0; s < XOR_NCTX; s++) begin
        bnf_desc target;
        bnf_desc ps[$];
        bnf_desc rb;
        bnf_tlm_pred p;
        longint unsigned la;
        target = null;
        foreach (mem[r][s][i]) if (mem[r][s][i].die == f) target = mem[r][s][i];
        if (par[r][s].die == f) target = par[r][s];
        if (target == null) continue;
        others(mem[r][s], par[r][s], target, ps);
        if ((n_rb % 2) == 0) ps.reverse();
        la = write_list(ps);
        // one codeword alone in the second rebuild, the whole page otherwise
        if (n_rb == 1) rb = new_rebuild(f, int'(target.row), 1, 1, la, ps.size());
        else rb = new_rebuild(f, int'(target.row), 0, env.fw.cw_per_page, la, ps.size());
        env.submit(rb);
        p = find_pred(rb);
        if (p != null) check_rebuild_model(p, target, mem[r][s]);
        rbs.push_back(rb);
        n_rb++;
      end
    end
    if (n_rb < 2) fail($sformatf("%0d pages of the failed die rebuilt, expected at least 2", n_rb));
    settle(3_000_000, "pages of the failed die rebuilt");
    if (failed()) return;
    env.err.set_die_fail(f, DF_NONE);
    if (env.sb.n_rebuilt_checked != n_rb)
      fail($sformatf(
           "%0d rebuild reads completed REBUILT as predicted, expected %0d",
           env.sb.n_rebuilt_checked,
           n_rb
           ));
    env.fw.log_count(n);
    if (n != 0) fail($sformatf("%0d error-log records after successful rebuilds, expected 0", n));
    env.fw.rd(R_XOR_REB_CNT, v);
    if (v != 32'(n_rb))
      fail($sformatf("XOR_REB_CNT %08h, expected %0d rebuilt and none failed", v, n_rb));
    env.fw.rd(R_XOR_ERR_CNT, v);
    if (v != 32'h0) fail($sformatf("XOR_ERR_CNT %08h, expected 0", v));
    check_ctx_free("at the end");
    bnf_report::info(1, name, $sformatf(
                     "%0d programs (%0d parity pages), %0d rebuilds of die %0d",
                     all.size(),
                     2 * XOR_NCTX,
                     n_rb,
                     f
                     ));
  endtask

endclass

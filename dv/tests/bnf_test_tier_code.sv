// tier_code: the recovery ladder's four tiers with each resident code other than code 0.
//
// With the offset sets of bnf_test_rcv_base and a two-step ladder (RETRY_STEPS = 2), for every
// code c = 1 .. NUM_CODES - 1 (one at boot-2ch, three at enterprise-8ch): a page programmed with
// code c, its read-offset optimum and cell noise chosen so that the reference model predicts
// for its first codeword, read with code c: bit-flip (tier 0); hard min-sum after bit-flip fails
// (tier 1); the second ladder step (tier 2, two retry steps, page optimum at RETRY_SET[1]);
// soft decoding after both steps fail (tier 3). The reads run together across the dies. For
// every codeword the scoreboard checks its decoder runs, re-read requests, recovery report, the
// die's array reads with their offset bytes, and the host data; the decode counters are
// compared with the predicted tiers at the end. recovery_tiers walks the full ladder with
// code 0.
class bnf_test_tier_code extends bnf_test_rcv_base;

  function new(bnf_env env);
    super.new("tier_code", env);
  endfunction

  virtual task body();
    page_err_t cand[$];
    string what[$];
    bnf_desc rd[$];
    int n;
    setup_ladder();
    env.fw.retry_steps = 2;
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    n = 0;
    for (int c = 1; c < NUM_CODES; c++) begin
      for (int t = 0; t < 4; t++) begin
        int die;
        int row;
        bnf_desc p;
        bnf_desc r;
        bit ok;
        die = n % NUM_DIES;
        row = env.make_row(16 + 2 * n + env.rng.range(0, 1), env.rng.range(0, 255));
        n++;
        p = env.new_program(RING_HOST_WR, die, row, c);
        run_one(p);
        if (failed()) return;
        case (t)
          0: begin
            what.push_back($sformatf("code %0d bit-flip", c));
            cand = '{'{0.30, 0}, '{0.28, 0}, '{0.25, 0}, '{0.22, 0}, '{0.31, 1}};
            ok   = search_page(what[$], die, row, 0, cand, TIER_BF, 0, 1'b1, 1'b0, c);
          end
          1: begin
            what.push_back($sformatf("code %0d hard min-sum", c));
            cand = '{
                '{0.30, 3},
                '{0.30, -3},
                '{0.30, 2},
                '{0.30, -2},
                '{0.32, 2},
                '{0.28, 3},
                '{0.34, 0},
                '{0.33, 1}
            };
            ok = search_page(what[$], die, row, 0, cand, TIER_MS_HARD, 0, 1'b1, 1'b0, c);
          end
          2: begin
            what.push_back($sformatf("code %0d ladder step 1", c));
            cand = '{
                '{0.35, OFFS[1]},
                '{0.30, OFFS[1]},
                '{0.33, OFFS[1]},
                '{0.37, OFFS[1]},
                '{0.28, OFFS[1]},
                '{0.39, OFFS[1]}
            };
            ok = search_page(what[$], die, row, 0, cand, TIER_RETRY, 2, 1'b1, 1'b0, c);
          end
          default: begin
            what.push_back($sformatf("code %0d soft", c));
            cand = '{
                '{0.44, 0},
                '{0.42, 0},
                '{0.46, 0},
                '{0.40, 0},
                '{0.48, 0},
                '{0.38, 0},
                '{0.50, 0}
            };
            ok = search_page(what[$], die, row, 0, cand, TIER_SOFT, 2, 1'b1, 1'b0, c);
          end
        endcase
        if (!ok || failed()) return;
        r = env.new_read(RING_HOST_RD, die, row, 0, 1, c);
        rd.push_back(r);
      end
    end
    foreach (rd[i]) begin
      env.submit(rd[i]);
      rd_cmds.push_back(rd[i]);
    end
    wait_all(plusarg_int("MAX_CYCLES", 3_500_000));
    if (failed()) return;
    check_counters();
    check_counts(rd.size());
    foreach (rd[i]) measure(what[i], rd[i]);
  endtask

endclass

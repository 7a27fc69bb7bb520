// bnf_sched_dnin_chk: bound checker of bnf_sched_dnin, the die scheduler's done input stage.
//
// Per channel: the sender's rule on cs_done (valid and fields held until ready); the output
// handshake (dbuf valid and fields held until ready); that every done leaves in order, with
// every field unchanged and none lost or added, against a reference queue; that at most two
// dones are held, that cs_done_ready is high exactly while fewer than two are held (so it never
// depends on this cycle's grant) and that dbuf_valid is high exactly while one is held (a done
// accepted at the port is presented in the next cycle); and that the handshake flags are known.
module bnf_sched_dnin_chk #(
    parameter int NUM_CH = 8,
    parameter int CEW    = 2,
    parameter int TAG_W  = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    // dones from the channel sequencers
    input logic [      NUM_CH-1:0] cs_done_valid,
    input logic [      NUM_CH-1:0] cs_done_ready,
    input logic [  NUM_CH*CEW-1:0] cs_done_ce,
    input logic [    NUM_CH*4-1:0] cs_done_kind,
    input logic [NUM_CH*TAG_W-1:0] cs_done_tag2,
    input logic [      NUM_CH-1:0] cs_done_mp,
    input logic [    NUM_CH*8-1:0] cs_done_status,
    input logic [   NUM_CH*32-1:0] cs_done_data,
    input logic [      NUM_CH-1:0] cs_done_offline,
    input logic [      NUM_CH-1:0] cs_done_susp_done,
    // buffered dones
    input logic [      NUM_CH-1:0] dbuf_valid,
    input logic [      NUM_CH-1:0] dbuf_ready,
    input logic [  NUM_CH*CEW-1:0] dbuf_ce,
    input logic [    NUM_CH*4-1:0] dbuf_kind,
    input logic [NUM_CH*TAG_W-1:0] dbuf_tag2,
    input logic [      NUM_CH-1:0] dbuf_mp,
    input logic [    NUM_CH*8-1:0] dbuf_status,
    input logic [   NUM_CH*32-1:0] dbuf_data,
    input logic [      NUM_CH-1:0] dbuf_offline,
    input logic [      NUM_CH-1:0] dbuf_susp_done
);

  import bnf_chk_pkg::chk_fail;

  localparam int WORD_W = CEW + 4 + TAG_W + 1 + 8 + 32 + 1 + 1;
  localparam int DEPTH = 2;

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc++) begin : g_ch
      logic [WORD_W-1:0] in_word;
      logic [WORD_W-1:0] out_word;
      logic [WORD_W-1:0] model_q  [$];

      assign in_word = {
        cs_done_ce[gc*CEW+:CEW],
        cs_done_kind[gc*4+:4],
        cs_done_tag2[gc*TAG_W+:TAG_W],
        cs_done_mp[gc],
        cs_done_status[gc*8+:8],
        cs_done_data[gc*32+:32],
        cs_done_offline[gc],
        cs_done_susp_done[gc]
      };
      assign out_word = {
        dbuf_ce[gc*CEW+:CEW],
        dbuf_kind[gc*4+:4],
        dbuf_tag2[gc*TAG_W+:TAG_W],
        dbuf_mp[gc],
        dbuf_status[gc*8+:8],
        dbuf_data[gc*32+:32],
        dbuf_offline[gc],
        dbuf_susp_done[gc]
      };

      // Reference queue: a done enters at its port handshake and leaves at its grant.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          model_q.delete();
        end else begin
          if (dbuf_valid[gc] && dbuf_ready[gc]) begin
            if (model_q.size() == 0) begin
              chk_fail($sformatf("%m: channel %0d: done taken with none held", gc));
            end else begin
              if (out_word !== model_q[0]) begin
                chk_fail($sformatf(
                         "%m: channel %0d: done %h leaves, expected %h", gc, out_word, model_q[0]));
              end
              void'(model_q.pop_front());
            end
          end
          if (cs_done_valid[gc] && cs_done_ready[gc]) begin
            model_q.push_back(in_word);
          end
        end
      end

      a_in_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          cs_done_valid[gc] && !cs_done_ready[gc] |=> cs_done_valid[gc] && $stable(
          {cs_done_ce[gc*CEW+:CEW], cs_done_kind[gc*4+:4], cs_done_tag2[gc*TAG_W+:TAG_W]}
      ) && $stable(
          {cs_done_mp[gc], cs_done_status[gc*8+:8], cs_done_data[gc*32+:32]}
      ) && $stable(
          {cs_done_offline[gc], cs_done_susp_done[gc]}
      ))
      else chk_fail($sformatf("%m: channel %0d: cs_done dropped or changed before ready", gc));

      a_out_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          dbuf_valid[gc] && !dbuf_ready[gc] |=> dbuf_valid[gc] && $stable(
          {dbuf_ce[gc*CEW+:CEW], dbuf_kind[gc*4+:4], dbuf_tag2[gc*TAG_W+:TAG_W]}
      ) && $stable(
          {dbuf_mp[gc], dbuf_status[gc*8+:8], dbuf_data[gc*32+:32]}
      ) && $stable(
          {dbuf_offline[gc], dbuf_susp_done[gc]}
      ))
      else chk_fail($sformatf("%m: channel %0d: buffered done dropped or changed", gc));

      a_depth :
      assert property (@(posedge clk) disable iff (!rst_n) model_q.size() <= DEPTH)
      else chk_fail($sformatf("%m: channel %0d: more than %0d dones held", gc, DEPTH));

      a_ready_not_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          cs_done_ready[gc] == (model_q.size() < DEPTH))
      else
        chk_fail($sformatf(
                 "%m: channel %0d: cs_done_ready %0b with %0d dones held",
                 gc,
                 cs_done_ready[gc],
                 model_q.size()
                 ));

      a_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) dbuf_valid[gc] == (model_q.size() != 0))
      else
        chk_fail($sformatf(
                 "%m: channel %0d: dbuf_valid %0b with %0d dones held",
                 gc,
                 dbuf_valid[gc],
                 model_q.size()
                 ));

      a_no_x :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
          {cs_done_ready[gc], dbuf_valid[gc]}
      ))
      else chk_fail($sformatf("%m: channel %0d: unknown cs_done_ready or dbuf_valid", gc));
    end
  endgenerate

endmodule

bind bnf_sched_dnin bnf_sched_dnin_chk #(
    .NUM_CH(NUM_CH),
    .CEW   (CEW),
    .TAG_W (TAG_W)
) u_bnf_sched_dnin_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cs_done_valid    (cs_done_valid),
    .cs_done_ready    (cs_done_ready),
    .cs_done_ce       (cs_done_ce),
    .cs_done_kind     (cs_done_kind),
    .cs_done_tag2     (cs_done_tag2),
    .cs_done_mp       (cs_done_mp),
    .cs_done_status   (cs_done_status),
    .cs_done_data     (cs_done_data),
    .cs_done_offline  (cs_done_offline),
    .cs_done_susp_done(cs_done_susp_done),
    .dbuf_valid       (dbuf_valid),
    .dbuf_ready       (dbuf_ready),
    .dbuf_ce          (dbuf_ce),
    .dbuf_kind        (dbuf_kind),
    .dbuf_tag2        (dbuf_tag2),
    .dbuf_mp          (dbuf_mp),
    .dbuf_status      (dbuf_status),
    .dbuf_data        (dbuf_data),
    .dbuf_offline     (dbuf_offline),
    .dbuf_susp_done   (dbuf_susp_done)
);

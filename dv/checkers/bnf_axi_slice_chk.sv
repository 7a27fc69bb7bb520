// bnf_axi_slice_chk: bound checker of bnf_axi_slice.
//
// Checks the output handshake (out_valid and out_data held until out_ready), that payloads
// leave in order, unchanged and without loss against a reference queue, that at most two
// payloads are held, and that the control outputs are known after reset.
module bnf_axi_slice_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  import bnf_chk_pkg::chk_fail;

  logic [WIDTH-1:0] model_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (model_q.size() == 0) begin
          chk_fail($sformatf("%m: output transfer with no payload held"));
        end else begin
          if (out_data !== model_q[0]) begin
            chk_fail($sformatf("%m: out_data %h, expected %h", out_data, model_q[0]));
          end
          void'(model_q.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        model_q.push_back(in_data);
      end
    end
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else chk_fail($sformatf("%m: out_valid or out_data changed before out_ready"));

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) model_q.size() <= 2)
  else chk_fail($sformatf("%m: more than two payloads held"));

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) model_q.size() == 0 |-> in_ready)
  else chk_fail($sformatf("%m: in_ready low while empty"));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}))
  else chk_fail($sformatf("%m: unknown in_ready or out_valid"));

endmodule

bind bnf_axi_slice bnf_axi_slice_chk #(
    .WIDTH(WIDTH)
) u_bnf_axi_slice_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

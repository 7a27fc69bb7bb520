// bnf_cc_rst_sync_test: bnf_rst_sync. Reset pulses at random times between clock edges: the
// output must fall in the same time step as the input, rise on exactly the STAGES-th rising
// clock edge after the input rises, and follow the input directly in test_mode.
module bnf_cc_rst_sync_test #(
    parameter int STAGES = 3
) (
    input logic clk,
    input logic start
);

  localparam int PULSES = 200;

  logic rst_n_in;
  logic test_mode;
  logic rst_n_out;

  bnf_rst_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .test_mode(test_mode),
      .rst_n_out(rst_n_out)
  );

  initial begin
    rst_n_in  = 1'b1;
    test_mode = 1'b0;
    wait (start);
    for (int p = 0; p < PULSES; p++) begin
      @(posedge clk);
      #(1 + 2 * $urandom_range(900));
      test_mode = (p % 10 == 9);
      rst_n_in  = 1'b0;
      #1;
      if (rst_n_out !== 1'b0) begin
        bnf_cc_result::fail($sformatf("pulse %0d: rst_n_out did not fall with rst_n_in", p));
      end
      repeat ($urandom_range(4)) @(posedge clk);
      #(1 + 2 * $urandom_range(900));
      rst_n_in = 1'b1;
      #1;
      if (test_mode) begin
        if (rst_n_out !== 1'b1) begin
          bnf_cc_result::fail($sformatf("pulse %0d: test_mode does not pass the reset", p));
        end
      end else begin
        for (int e = 1; e <= STAGES; e++) begin
          if (rst_n_out !== 1'b0) begin
            bnf_cc_result::fail($sformatf("pulse %0d: released before edge %0d", p, e));
          end
          @(posedge clk);
          #1;
        end
        if (rst_n_out !== 1'b1) begin
          bnf_cc_result::fail($sformatf("pulse %0d: not released after %0d edges", p, STAGES));
        end
      end
      test_mode = 1'b0;
    end
    $display("rst_sync_s%0d: %0d reset pulses", STAGES, PULSES);
    bnf_cc_result::finish($sformatf("rst_sync_s%0d", STAGES));
  end

endmodule

// bnf_fakeram_2p_model: behavioural simulation model of an ASAP7 fakeregfile (1R1W) macro.
//
// Written for this project from the macro's pin list (the flow treats the macro as a black box).
// wen_in writes the bits of wdata_in selected by wmask_in at waddr_in on wclk; ren_in reads
// raddr_in into rdata_out on rclk. After a cycle without a read rdata_out is scrambled. A read
// and a write of one address in the same cycle return scrambled data.
module bnf_fakeram_2p_model #(
    parameter int WORDS = 64,
    parameter int BITS  = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORDS];

  function automatic logic [BITS-1:0] scramble();
    logic [BITS-1:0] v;
    for (int i = 0; i < BITS; i++) begin
      v[i] = 1'($urandom());
    end
    return v;
  endfunction

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= scramble();
    end
  end

endmodule

// Ports of the slot-credit pool under test (bnf_buf_pool), driven and sampled by the test.
interface bnf_pool_tb_if #(
    parameter int NA        = 3,
    parameter int NF        = 2,
    parameter int BUF_SLOTS = 16
) (
    input logic clk
);
  logic                            rst_n;
  logic [                  NA-1:0] alloc_valid;
  logic [                  NA-1:0] alloc_ready;
  logic [                  NA-1:0] alloc_pool;
  logic [                NA*4-1:0] alloc_n;
  logic [                  NA-1:0] alloc_prog;
  logic [                  NA-1:0] agnt_valid;
  logic [   $clog2(BUF_SLOTS)-1:0] agnt_slot;
  logic [                  NF-1:0] free_valid;
  logic [                  NF-1:0] free_ready;
  logic [NF*$clog2(BUF_SLOTS)-1:0] free_slot;
  logic [                     7:0] cfg_pool_read_min;
  logic [     $clog2(BUF_SLOTS):0] sts_pool_free;
endinterface

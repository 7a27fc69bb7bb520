// bnf_fifo_async_ctl_if: system reset of the asynchronous FIFO testbench. Both domain resets
// come from sys_rst_n through bnf_rst_sync, as in the block.
interface bnf_fifo_async_ctl_if;
  logic sys_rst_n;
endinterface

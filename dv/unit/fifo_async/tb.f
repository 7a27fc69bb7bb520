bnf_fifo_async_wr_if.sv
bnf_fifo_async_rd_if.sv
bnf_fifo_async_ctl_if.sv
bnf_fifo_async_scoreboard.sv
bnf_fifo_async_writer.sv
bnf_fifo_async_reader.sv
bnf_fifo_async_test.sv
bnf_fifo_async_tb.sv

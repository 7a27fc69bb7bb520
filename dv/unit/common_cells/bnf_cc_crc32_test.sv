// bnf_cc_crc32_test: bnf_crc32 against CRC-32 values computed by zlib.crc32.
//
// The vector file (+crc_vectors=<file>, written by gen_crc32_vectors.py) holds messages and their
// zlib CRC. Each message is fed in random chunks of 0 .. DW/8 bytes with idle cycles between
// them and random bytes above nbytes; it starts with init alone or with init together with the
// first chunk. The CRC is checked after the last chunk and again after idle cycles (it holds).
module bnf_cc_crc32_test #(
    parameter int DW = 128
) (
    input logic clk,
    input logic start
);

  localparam int NB = DW / 8;

  logic                rst_n;
  logic                init;
  logic                en;
  logic [$clog2(NB):0] nbytes;
  logic [      DW-1:0] data;
  logic [        31:0] crc;

  bnf_crc32 #(
      .DW(DW)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (init),
      .en    (en),
      .nbytes(nbytes),
      .data  (data),
      .crc   (crc)
  );

  function automatic logic [DW-1:0] random_word();
    logic [DW-1:0] w;
    for (int i = 0; i < DW; i += 8) begin
      w[i+:8] = 8'($urandom());
    end
    return w;
  endfunction

  initial begin
    string path;
    int fd;
    int count;
    int len;
    int code;
    logic [31:0] expected;
    logic [7:0] msg[$];
    logic [7:0] b;
    rst_n  = 1'b1;
    init   = 1'b0;
    en     = 1'b0;
    nbytes = '0;
    data   = '0;
    wait (start);
    if (!$value$plusargs("crc_vectors=%s", path)) begin
      bnf_cc_result::fail("no +crc_vectors file given");
      bnf_cc_result::finish($sformatf("crc32_dw%0d", DW));
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      bnf_cc_result::fail($sformatf("cannot open %s", path));
      bnf_cc_result::finish($sformatf("crc32_dw%0d", DW));
    end
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (crc !== 32'h0) begin
      bnf_cc_result::fail($sformatf("crc after reset %h, expected 0 (empty message)", crc));
    end
    code = $fscanf(fd, "%d", count);
    if (code != 1 || count < 1) begin
      bnf_cc_result::fail("vector file has no messages");
    end
    for (int m = 0; m < count; m++) begin
      bit first;
      int pos;
      code = $fscanf(fd, "%d %h", len, expected);
      msg.delete();
      for (int i = 0; i < len; i++) begin
        code = $fscanf(fd, "%h", b);
        msg.push_back(b);
      end
      // Start: init alone, or init with the first chunk.
      first = 1'b1;
      if ($urandom_range(1) == 0 || len == 0) begin
        init = 1'b1;
        @(negedge clk);
        init  = 1'b0;
        first = 1'b0;
      end
      pos = 0;
      while (pos < len || first) begin
        automatic int n = $urandom_range(NB);
        if (n > len - pos) n = len - pos;
        data = random_word();
        for (int k = 0; k < n; k++) begin
          data[k*8+:8] = msg[pos+k];
        end
        init   = first;
        en     = 1'b1;
        nbytes = ($clog2(NB) + 1)'(n);
        first  = 1'b0;
        pos += n;
        @(negedge clk);
        init = 1'b0;
        en   = 1'b0;
        data = random_word();
        repeat ($urandom_range(3) == 0 ? $urandom_range(3) : 0) @(negedge clk);
      end
      if (crc !== expected) begin
        bnf_cc_result::fail($sformatf(
                            "message %0d (%0d bytes): crc %h, zlib %h", m, len, crc, expected));
      end
      repeat (2) @(negedge clk);
      if (crc !== expected) begin
        bnf_cc_result::fail($sformatf("message %0d: crc did not hold", m));
      end
    end
    $fclose(fd);
    $display("crc32_dw%0d: %0d messages checked against zlib", DW, count);
    bnf_cc_result::finish($sformatf("crc32_dw%0d", DW));
  end

endmodule

// bnf_cpl: one completion entry (Interfaces, "Completion entry") as read by the
// firmware from the completion ring, with its field accessors.
class bnf_cpl;

  logic [31:0] w[4];
  int unsigned cq_index;  // entry index in the completion ring
  longint unsigned cycle;  // core cycle at which the firmware saw it

  function logic [15:0] cid();
    return w[0][15:0];
  endfunction
  function logic [7:0] status();
    return w[0][23:16];
  endfunction
  function bit phase();
    return w[0][24];
  endfunction
  function int ring();
    return int'(w[0][26:25]);
  endfunction
  function logic [31:0] info();
    return w[1];
  endfunction
  function int slot();
    return int'(w[2][15:0]);
  endfunction
  function int tag();
    return int'(w[2][23:16]);
  endfunction
  function logic [7:0] fail_mask();
    return w[2][31:24];
  endfunction
  function int head();
    return int'(w[3][15:0]);
  endfunction
  // Rebuild reads: index of the failing member in the member list (FFh when none).
  function logic [7:0] member();
    return w[3][23:16];
  endfunction

  function string sprint();
    return $sformatf(
        "cid %04h status %02h ring %0d slot %0d tag %0d info %08h mask %02h head %0d member %02h",
        cid(),
        status(),
        ring(),
        slot(),
        tag(),
        info(),
        fail_mask(),
        head(),
        member()
    );
  endfunction

endclass

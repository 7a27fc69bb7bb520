// bnf_xor_ref: reference model of the stripe context store, from the Cross-die XOR parity page
// (sections "Function", "Units and interfaces"): per context and sector IW words and an empty
// flag; an accumulated word is written while its sector is empty and XORed in otherwise; a
// sector turns non-empty with its last word (IW - 1); a readout returns the sector (zeros when
// empty) and empties it; a clear or a reset empties every sector. A context that had a write
// dropped (reported by the store) is broken: its content is unknown until it is cleared.
class bnf_xor_ref #(
    int XOR_CTX = 4,
    int W = 128,
    int IW = 130
);
  bit [W-1:0] mem[XOR_CTX][8][IW];
  bit empty[XOR_CTX][8];
  bit broken[XOR_CTX];

  function new();
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < XOR_CTX; c++) clear(c);
  endfunction

  function void clear(int c);
    for (int s = 0; s < 8; s++) empty[c][s] = 1'b1;
    broken[c] = 1'b0;
  endfunction

  function void accumulate(int c, int s, int w, bit [W-1:0] d);
    if (empty[c][s]) mem[c][s][w] = d;
    else mem[c][s][w] ^= d;
    if (w == IW - 1) empty[c][s] = 1'b0;
  endfunction

  // The IW words a readout of sector s of context c returns; the sector is empty afterwards.
  function void readout(int c, int s, output bit [W-1:0] q[$]);
    q.delete();
    for (int w = 0; w < IW; w++) q.push_back(empty[c][s] ? '0 : mem[c][s][w]);
    empty[c][s] = 1'b1;
  endfunction
endclass

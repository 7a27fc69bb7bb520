// encbf_slot_mem: codeword buffer model of the smoke test. Serves buffer agent ports
// (the Interfaces page, "Buffer agent port") with a random read latency, random gaps in the
// read data and random stalls of every ready; counts the writes per slot. Signals are driven
// at the falling edge and handshakes sampled one time unit later: a handshake seen then
// completes at the next rising edge.
class encbf_slot_mem;
  word_t mem[BUF_SLOTS][WPS];
  int unsigned writes[BUF_SLOTS];
  int unsigned stall_pct;
  int unsigned lat_max;
  string errors[$];

  function new(int unsigned stall_pct, int unsigned lat_max);
    this.stall_pct = stall_pct;
    this.lat_max   = lat_max;
  endfunction

  function void put_cw(int slot, colv_t cw[], int z_log2);
    int cpw = AXI_DW >> z_log2;
    int z = 1 << z_log2;
    foreach (mem[slot][w]) mem[slot][w] = '0;
    foreach (cw[j]) begin
      for (int k = 0; k < z; k++) mem[slot][j/cpw][(j%cpw)*z+k] = cw[j][k];
    end
  endfunction

  function void get_cw(int slot, int ncols, int z_log2, ref colv_t cw[]);
    int cpw = AXI_DW >> z_log2;
    int z = 1 << z_log2;
    cw = new[ncols];
    foreach (cw[j]) begin
      cw[j] = '0;
      for (int k = 0; k < z; k++) cw[j][k] = mem[slot][j/cpw][(j%cpw)*z+k];
    end
  endfunction

  task serve_read(virtual encbf_buf_if vif, string name);
    int req_slot[$];
    int req_word[$];
    int req_left[$];
    longint unsigned req_due[$];
    longint unsigned cyc = 0;
    bit fire = 1'b0;
    encbf_stall st = new(stall_pct);
    vif.rreq_ready = 1'b0;
    vif.rdat_valid = 1'b0;
    vif.rdat_data  = '0;
    vif.rdat_last  = 1'b0;
    forever begin
      @(negedge vif.clk);
      cyc++;
      st.pct = stall_pct;
      vif.rreq_ready = !st.stall();
      // Data of the oldest request, once due; a word offered stays until it is taken.
      if (!vif.rdat_valid || fire) begin
        vif.rdat_valid = 1'b0;
        if (req_slot.size() != 0 && cyc >= req_due[0] && !st.stall()) begin
          if (req_word[0] >= WPS) begin
            errors.push_back($sformatf("%s: read beyond the slot (word %0d)", name, req_word[0]));
          end else begin
            vif.rdat_valid = 1'b1;
            vif.rdat_data  = mem[req_slot[0]][req_word[0]];
            vif.rdat_last  = (req_left[0] == 1);
          end
        end
      end
      #1;
      if (vif.rreq_valid && vif.rreq_ready) begin
        req_slot.push_back(int'(vif.rreq_slot));
        req_word.push_back(int'(vif.rreq_word));
        req_left.push_back(int'(vif.rreq_len) + 1);
        req_due.push_back(cyc + 1 + $urandom_range(lat_max));
      end
      fire = vif.rdat_valid && vif.rdat_ready;
      if (fire) begin
        req_word[0]++;
        req_left[0]--;
        if (req_left[0] == 0) begin
          void'(req_slot.pop_front());
          void'(req_word.pop_front());
          void'(req_left.pop_front());
          void'(req_due.pop_front());
        end
      end
    end
  endtask

  task serve_write(virtual encbf_buf_if vif, string name);
    encbf_stall st = new(stall_pct);
    vif.wr_ready = 1'b0;
    forever begin
      @(negedge vif.clk);
      st.pct = stall_pct;
      vif.wr_ready = !st.stall();
      #1;
      if (vif.wr_valid && vif.wr_ready) begin
        if (int'(vif.wr_word) >= WPS) begin
          errors.push_back($sformatf("%s: write beyond the slot (word %0d)", name, vif.wr_word));
        end else begin
          mem[vif.wr_slot][vif.wr_word] = vif.wr_data;
          writes[vif.wr_slot]++;
        end
      end
    end
  endtask
endclass

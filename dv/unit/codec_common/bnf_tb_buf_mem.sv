// Buffer-slot memory model: serves one buffer agent port ("Interfaces", "Buffer agent port").
//
// Read requests are accepted under random rreq_ready stalls (and at most max_req requests
// outstanding); the words of a request are taken from the slot when the request is accepted (so
// every write accepted before it is seen), returned in order after a random latency of
// lat_min .. lat_max cycles with random rdat_valid gaps, held until rdat_ready. Writes are
// accepted under random wr_ready stalls. Every write is counted per word; a write to a slot the
// test has not opened, a word or request outside the slot, or a payload that changes while
// valid waits for ready is an error. Components drive at the falling edge and sample
// SAMPLE_DLY later: a handshake seen then completes at the next rising edge.
class bnf_tb_buf_mem;
  typedef bit [W-1:0] word_t;
  typedef struct {
    word_t data;
    bit last;
    int slot;
    longint unsigned due;
  } rword_t;

  string name;
  virtual bnf_tb_buf_if vif;
  bnf_tb_stall rreq_stall;
  bnf_tb_stall rdat_stall;
  bnf_tb_stall wr_stall;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned max_req;

  word_t mem[BUF_SLOTS*WPS];
  int unsigned wr_count[BUF_SLOTS*WPS];
  bit slot_open[BUF_SLOTS];
  int unsigned slot_rreq_word[BUF_SLOTS][$];  // read requests of each open slot since opening
  int unsigned slot_rreq_len[BUF_SLOTS][$];
  int unsigned slot_rwords[BUF_SLOTS];  // words of the slot taken by the unit since opening
  longint unsigned slot_last_rdat[BUF_SLOTS];  // cycle of the last of them
  rword_t rq[$];
  int unsigned req_words[$];  // words left per outstanding request
  bit rdat_on;
  int unsigned n_rreq;
  int unsigned n_rwords;
  int unsigned n_writes;
  longint unsigned last_activity;
  int unsigned n_err;
  string first_err;
  int unsigned verbose;  // +verbose=2: one line per request and write
  // previous cycle's handshake state, for the stability checks
  bit rreq_wait;
  bit [SLOT_W+2*WORD_W-1:0] rreq_prev;
  bit wr_wait;
  bit [SLOT_W+WORD_W+W-1:0] wr_prev;

  function new(string name, virtual bnf_tb_buf_if vif);
    this.name = name;
    this.vif = vif;
    rreq_stall = new(0, 1);
    rdat_stall = new(0, 1);
    wr_stall = new(0, 1);
    lat_min = 1;
    lat_max = 1;
    max_req = 4;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    for (int i = 0; i < BUF_SLOTS * WPS; i++) mem[i] = random_word();
  endfunction

  static function word_t random_word();
    word_t d;
    for (int i = 0; i < WS_PER_WORD; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  // Random stalls on every handshake: pct percent burst starts, bursts up to max_len cycles.
  function void set_stalls(int unsigned pct, int unsigned max_len, int unsigned lat_max);
    rreq_stall.set(pct, max_len);
    rdat_stall.set(pct, max_len);
    wr_stall.set(pct, max_len);
    this.lat_min = 1;
    this.lat_max = (lat_max < 1) ? 1 : lat_max;
  endfunction

  function void error(string why);
    n_err++;
    if (n_err == 1) first_err = $sformatf("%s: %s", name, why);
    if (n_err <= 5) $display("ERROR: buffer %s: %s (cycle %0d)", name, why, vif.cycle);
  endfunction

  // Test-side access
  function word_t read_word(int slot, int w);
    return mem[slot*WPS+w];
  endfunction

  function void write_word(int slot, int w, word_t d);
    mem[slot*WPS+w] = d;
  endfunction

  function void fill_random(int slot);
    for (int w = 0; w < WPS; w++) mem[slot*WPS+w] = random_word();
  endfunction

  // Slot words 0 .. nwords-1 from model workspace ws.
  function void load_ws(int slot, int ws, int nwords);
    for (int w = 0; w < nwords; w++) mem[slot*WPS+w] = bnf_tb_ws::get_word(ws, w);
  endfunction

  // Model workspace ws from slot words 0 .. nwords-1.
  function void store_ws(int slot, int ws, int nwords);
    bnf_m_ws_clear(ws);
    for (int w = 0; w < nwords; w++) bnf_tb_ws::set_word(ws, w, mem[slot*WPS+w]);
  endfunction

  // A slot is open for the unit's writes while a test job owns it; opening clears its counts.
  function void open_slot(int slot);
    slot_open[slot] = 1'b1;
    slot_rreq_word[slot].delete();
    slot_rreq_len[slot].delete();
    slot_rwords[slot] = 0;
    slot_last_rdat[slot] = 0;
    for (int w = 0; w < WPS; w++) wr_count[slot*WPS+w] = 0;
  endfunction

  function void close_slot(int slot);
    slot_open[slot] = 1'b0;
  endfunction

  function int unsigned writes(int slot, int w);
    return wr_count[slot*WPS+w];
  endfunction

  function int unsigned slot_writes(int slot);
    int unsigned n = 0;
    for (int w = 0; w < WPS; w++) n += wr_count[slot*WPS+w];
    return n;
  endfunction

  function bit idle();
    return rq.size() == 0 && req_words.size() == 0;
  endfunction

  function void drive();
    vif.rreq_ready = !rreq_stall.tick() && (req_words.size() < max_req);
    vif.wr_ready   = !wr_stall.tick();
    if (!rdat_on && rq.size() != 0 && rq[0].due <= vif.cycle && !rdat_stall.tick()) rdat_on = 1;
    vif.rdat_valid = rdat_on;
    vif.rdat_data  = rdat_on ? rq[0].data : random_word();
    vif.rdat_last  = rdat_on ? rq[0].last : 1'($urandom_range(1));
  endfunction

  function void accept_rreq();
    int slot = int'(vif.rreq_slot);
    int word = int'(vif.rreq_word);
    int len = int'(vif.rreq_len);
    longint unsigned due;
    n_rreq++;
    if (verbose >= 2)
      $display(
          "INFO: buffer %s: read request slot %0d word %0d len %0d (cycle %0d)",
          name,
          slot,
          word,
          len,
          vif.cycle
      );
    if (word + len >= WPS) begin
      error($sformatf("read request slot %0d word %0d len %0d runs past the slot", slot, word, len
            ));
      return;
    end
    if (!slot_open[slot])
      error($sformatf("read request for slot %0d, which no job of the unit owns", slot));
    else begin
      slot_rreq_word[slot].push_back(word);
      slot_rreq_len[slot].push_back(len);
    end
    due = vif.cycle + 1 + 64'($urandom_range(lat_max, lat_min));
    if (rq.size() != 0 && rq[rq.size()-1].due >= due) due = rq[rq.size()-1].due + 1;
    for (int i = 0; i <= len; i++) begin
      rword_t r;
      r.data = mem[slot*WPS+word+i];
      r.last = (i == len);
      r.slot = slot;
      r.due  = due + 64'(i);
      rq.push_back(r);
    end
    req_words.push_back(len + 1);
  endfunction

  function void accept_write();
    int slot = int'(vif.wr_slot);
    int word = int'(vif.wr_word);
    n_writes++;
    if (verbose >= 2)
      $display(
          "INFO: buffer %s: write slot %0d word %0d data %h (cycle %0d)",
          name,
          slot,
          word,
          vif.wr_data,
          vif.cycle
      );
    if (word >= WPS) begin
      error($sformatf("write to slot %0d word %0d past the slot", slot, word));
      return;
    end
    if (!slot_open[slot])
      error($sformatf("write to slot %0d word %0d, which no job of the unit owns", slot, word));
    mem[slot*WPS+word] = vif.wr_data;
    wr_count[slot*WPS+word]++;
  endfunction

  function void check_stable();
    bit [SLOT_W+2*WORD_W-1:0] rreq_now = {vif.rreq_slot, vif.rreq_word, vif.rreq_len};
    bit [SLOT_W+WORD_W+W-1:0] wr_now = {vif.wr_slot, vif.wr_word, vif.wr_data};
    if (rreq_wait && (!vif.rreq_valid || rreq_now != rreq_prev))
      error("read request valid or payload changed before rreq_ready");
    if (wr_wait && (!vif.wr_valid || wr_now != wr_prev))
      error("write valid or payload changed before wr_ready");
    rreq_wait = vif.rreq_valid && !vif.rreq_ready;
    rreq_prev = rreq_now;
    wr_wait   = vif.wr_valid && !vif.wr_ready;
    wr_prev   = wr_now;
  endfunction

  function void sample ();
    if (!vif.rst_n) begin
      rreq_wait = 0;
      wr_wait   = 0;
      return;
    end
    check_stable();
    // Reads before writes: a write in the same cycle as a request need not be seen by it.
    if (vif.rreq_valid && vif.rreq_ready) begin
      accept_rreq();
      last_activity = vif.cycle;
    end
    if (vif.rdat_valid && vif.rdat_ready) begin
      n_rwords++;
      rdat_on = 0;
      slot_rwords[rq[0].slot]++;
      slot_last_rdat[rq[0].slot] = vif.cycle;
      void'(rq.pop_front());
      if (req_words.size() != 0) begin
        req_words[0]--;
        if (req_words[0] == 0) void'(req_words.pop_front());
      end
      last_activity = vif.cycle;
    end
    if (vif.wr_valid && vif.wr_ready) begin
      accept_write();
      last_activity = vif.cycle;
    end
  endfunction

  // Drops outstanding reads (the unit was reset).
  function void flush();
    rq.delete();
    req_words.delete();
    rdat_on   = 0;
    rreq_wait = 0;
    wr_wait   = 0;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #(SAMPLE_DLY);
      sample ();
    end
  endtask
endclass

// The multi-plane flag of every done (the Interfaces page, "Channel sequencer c to die
// scheduler: done"): mp = 1 names a multi-plane operation (a program, erase or read of two
// planes, accepted with mp = 1), whose one done carries tag and tag2. So a read's, program's or
// erase's done has the mp of its operation as accepted on sd_op (by kind and tag), and every
// other done (reset, read ID, status, features, suspend, resume, also a suspend or resume that
// completes at once) has mp = 0. Checked on every accepted done of every phase; a mismatch is a
// failure of the test.
bit dm_op_mp[int];  // mp of the last accepted operation, by kind * 256 + tag
int dm_n_checked = 0;

always @(posedge clk) begin
  if (rst_n && sd_op_valid && sd_op_ready) begin
    dm_op_mp[int'(sd_op_kind)*256+int'(sd_op_tag)] = sd_op_mp;
  end
  if (rst_n && cs_done_valid && cs_done_ready) begin
    bit exp_mp;
    int key;
    key = int'(cs_done_kind) * 256 + int'(cs_done_tag);
    exp_mp = 1'b0;
    if ((cs_done_kind == OPK_READ || cs_done_kind == OPK_PROGRAM || cs_done_kind == OPK_ERASE) &&
        dm_op_mp.exists(
            key
        ))
      exp_mp = dm_op_mp[key];
    dm_n_checked++;
    if (cs_done_mp != exp_mp)
      fail($sformatf(
           "done of kind %0d, tag %0d, die %0d: mp %0d, expected %0d",
           cs_done_kind,
           cs_done_tag,
           cs_done_ce,
           cs_done_mp,
           exp_mp
           ));
  end
end

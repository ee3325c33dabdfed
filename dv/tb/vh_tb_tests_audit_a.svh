// Requests meeting on one line, error completions and strays from I/O agents, included in
// vh_tb_tests

// Error completions
// ---------------------------------------------------------------------------

function bit data_error_form(bit [4:0] opc);
  return opc inside {VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE, VH_REQ_RD_NOSNP, VH_REQ_EXCL_LOAD,
                     VH_REQ_PREFETCH} || is_atomic(opc);
endfunction

// One malformed request, its error completion, its count and its log record
task expect_malformed(int n, bit [4:0] opc, bit [47:0] addr, bit [2:0] size, int cls);
  vh_tb_txn t;
  int prior;
  bit [31:0] count;
  bit [31:0] info;
  bit [31:0] addr_lo;
  bit [31:0] addr_hi;
  bit [31:0] syn;
  string what = $sformatf(
      "node %0d opcode %h size %0d addr %h (class %0d)", n, opc, size, addr, cls
  );
  bit known = opc <= VH_REQ_PREFETCH || is_atomic(opc);

  read_count(cls, prior);
  clear_log();
  t = nd[n].request(opc, addr, size);
  t.expect_err = 1;
  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf("%s: err %0d", what, t.err));
  expect_that(t.htid == 9'd0, $sformatf("%s: error completion carries htid %h", what, t.htid));
  if (known && data_error_form(opc))
    expect_that(!t.got_comp && t.beats == (is_atomic(opc) ? 2'b01 : 2'b11), $sformatf(
                "%s: answered with Comp %0d and CompData beats %b", what, t.got_comp, t.beats));
  else
    expect_that(t.got_comp && t.beats == 2'b00 && !t.got_dbid, $sformatf(
                "%s: answered with Comp %0d, DBID %0d and CompData beats %b",
                what,
                t.got_comp,
                t.got_dbid,
                t.beats
                ));
  env.cycles(20);

  expect_count(cls, prior + 1, what);
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  env.reg_read(VH_REG_RAS_LOG_BASE, info);
  env.reg_read(12'(VH_REG_RAS_LOG_BASE + 4), addr_lo);
  env.reg_read(12'(VH_REG_RAS_LOG_BASE + 8), addr_hi);
  env.reg_read(12'(VH_REG_RAS_LOG_BASE + 12), syn);
  expect_that(count[3:0] == 4'd1, $sformatf("%s: %0d log records", what, count[3:0]));
  expect_that(info[31] && info[4:0] == 5'(cls) && info[14:8] == 7'(n), $sformatf(
              "%s: log record info %h", what, info));
  expect_that(addr_lo == addr[31:0] && addr_hi[15:0] == addr[47:32], $sformatf(
              "%s: log record address %h_%h", what, addr_hi[15:0], addr_lo));
  expect_that(
      syn[15:0] == {2'd0, 1'b0, opc, t.txnid}, $sformatf(
      "%s: log record info field %h, expected %h", what, syn[15:0], {2'd0, 1'b0, opc, t.txnid}));
endtask

// Every opcode of the table is sent malformed in each way that applies to it, from a node
// allowed to send it, and then the undefined opcodes. A malformed request takes no tracker,
// so a read of the same line afterwards must be served at once.
task t_error_completion_opcodes();
  bit [4:0] core_only[9] = '{
      VH_REQ_RD_SHARED,
      VH_REQ_RD_UNIQUE,
      VH_REQ_UPGRADE,
      VH_REQ_WB_DIRTY,
      VH_REQ_WB_CLEAN,
      VH_REQ_EVICT,
      VH_REQ_EXCL_LOAD,
      VH_REQ_EXCL_STORE,
      VH_REQ_PREFETCH
  };
  bit [4:0] io_only[3] = '{VH_REQ_RD_NOSNP, VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL};
  bit [4:0] either[9] = '{
      VH_REQ_CLEAN_SHARED,
      VH_REQ_MAKE_INVALID,
      VH_REQ_ATOM_ADD,
      VH_REQ_ATOM_SWAP,
      VH_REQ_ATOM_CAS,
      VH_REQ_ATOM_SMIN,
      VH_REQ_ATOM_SMAX,
      VH_REQ_ATOM_UMIN,
      VH_REQ_ATOM_UMAX
  };
  line_t x = env.line_at(610, 81);
  bit [47:0] home = addr_of(x);
  bit [47:0] alien = addr_of(line_of(sla_of(x), env.slice ^ 5'd3));
  vh_tb_txn t;
  start();

  // Core-only opcodes: wrong size, misaligned line, other slice, sent by an I/O agent
  foreach (core_only[i]) begin
    expect_malformed(i % 8, core_only[i], home, 3'd5, VH_EV_BAD_SIZE);
    expect_malformed(i % 8, core_only[i], home | 48'd32, VH_SIZE_LINE, VH_EV_BAD_SIZE);
    expect_malformed(8 + i, core_only[i], alien, VH_SIZE_LINE, VH_EV_WRONG_SLICE);
    expect_malformed(32 + i % 8, core_only[i], home, VH_SIZE_LINE, VH_EV_BAD_SRC_KIND);
  end

  // I/O-only opcodes: 128 bytes, misaligned, other slice, sent by a core
  foreach (io_only[i]) begin
    expect_malformed(33 + i, io_only[i], home, 3'd7, VH_EV_BAD_SIZE);
    expect_malformed(33 + i, io_only[i], home | 48'd2, 3'd2, VH_EV_BAD_SIZE);
    expect_malformed(36 + i, io_only[i], alien, VH_SIZE_LINE, VH_EV_WRONG_SLICE);
    expect_malformed(20 + i, io_only[i], home, VH_SIZE_LINE, VH_EV_BAD_SRC_KIND);
  end
  // A full write has exactly one size
  expect_malformed(38, VH_REQ_WR_NOSNP_FULL, home, 3'd5, VH_EV_BAD_SIZE);

  // Opcodes for both kinds
  foreach (either[i]) begin
    bit atomic = is_atomic(either[i]);
    int core = 24 + i % 8;
    int agent = 32 + i % 8;
    if (atomic) begin
      expect_malformed(core, either[i], home, 3'd4, VH_EV_BAD_SIZE);
      expect_malformed(agent, either[i], home, 3'd1, VH_EV_BAD_SIZE);
      expect_malformed(core, either[i], home | 48'd4, 3'd3, VH_EV_BAD_SIZE);
      expect_malformed(agent, either[i], home | 48'd2, 3'd2, VH_EV_BAD_SIZE);
    end else begin
      expect_malformed(core, either[i], home, 3'd3, VH_EV_BAD_SIZE);
      expect_malformed(agent, either[i], home | 48'd16, VH_SIZE_LINE, VH_EV_BAD_SIZE);
    end
    expect_malformed(core, either[i], alien | (atomic ? 48'd8 : 48'd0),
                     atomic ? 3'd3 : VH_SIZE_LINE, VH_EV_WRONG_SLICE);
    expect_malformed(agent, either[i], alien | (atomic ? 48'd4 : 48'd0),
                     atomic ? 3'd2 : VH_SIZE_LINE, VH_EV_WRONG_SLICE);
  end

  // Undefined opcodes, from cores and agents in turn
  for (int opc = 5'h0e; opc <= 5'h1f; opc++) begin
    if (opc >= VH_REQ_ATOM_ADD && opc <= VH_REQ_ATOM_UMAX) continue;
    expect_malformed(opc % 2 ? 39 : 30, 5'(opc), home, VH_SIZE_LINE, VH_EV_UNKNOWN_OPC);
  end

  // The first failing check names the class: opcode, then size, then slice, then source
  expect_malformed(5, 5'h0f, alien | 48'd1, 3'd7, VH_EV_UNKNOWN_OPC);
  expect_malformed(34, VH_REQ_RD_SHARED, alien | 48'd8, 3'd3, VH_EV_BAD_SIZE);
  expect_malformed(6, VH_REQ_WR_NOSNP_PTL, alien | 48'd8, 3'd4, VH_EV_BAD_SIZE);
  expect_malformed(35, VH_REQ_EXCL_STORE, alien, VH_SIZE_LINE, VH_EV_WRONG_SLICE);
  expect_malformed(7, VH_REQ_RD_NOSNP, alien | 48'd8, 3'd3, VH_EV_WRONG_SLICE);
  expect_malformed(8, VH_REQ_RD_NOSNP, home | 48'd8, 3'd3, VH_EV_BAD_SRC_KIND);
  expect_malformed(36, VH_REQ_UPGRADE, home, VH_SIZE_LINE, VH_EV_BAD_SRC_KIND);

  // Nothing was left behind on the line
  t = nd[9].read_shared(x);
  env.wait_done(t);
  expect_grant(t, VH_ST_UC, "ReadShared after the malformed requests");
  expect_that(t.retries == 0, "ReadShared after the malformed requests was retried");
  env.finish();
endtask

// SnpSharedFwd answered without forwarding
// ---------------------------------------------------------------------------

// A dirty owner sends its line home instead of forwarding it (alone, and beside a sharer), a
// clean owner and a lone sharer have dropped their copies. The slice serves every read
// itself. Data sent home is granted SC and kept dirty in the LLC, so reads after the
// remaining copies are dropped come from the LLC. Only a line read from memory with no
// other core listed is granted UC.
task t_read_no_forward();
  line_t x = env.line_at(620, 82);
  line_t y = env.line_at(621, 82);
  line_t z = env.line_at(622, 82);
  line_t w = env.line_at(623, 82);
  vh_tb_txn t;
  int snoops;
  int reads;
  start();
  env.chk.llc_holder = 1;

  // Dirty owner alone
  own_dirty(0, x);
  nd[0].no_fwd_next = 1;
  snoops = nd[0].snp_seen[VH_SNP_SHARED_FWD];
  t = nd[1].read_shared(x);
  env.wait_done(t);
  expect_that(nd[0].snp_seen[VH_SNP_SHARED_FWD] == snoops + 1,
              "dirty owner was not sent SnpSharedFwd");
  expect_that(nd[0].no_fwd_next == 0, "dirty owner forwarded after all");
  expect_src(t, env.home_id, "ReadShared whose dirty owner sent its data home");
  expect_grant(t, VH_ST_SC, "ReadShared whose dirty owner sent its data home and left");
  settle();
  nd[1].silent_drop(x);
  reads = rd_count(x);
  read_expect(2, x, VH_ST_SC, env.home_id, "read after the SC copy of dirty data was dropped");
  expect_that(rd_count(x) == reads, "read after the owner's data came home went to memory");

  // Dirty owner beside a sharer
  own_dirty(3, y);
  read_expect(4, y, VH_ST_SC, 3, "sharer beside a dirty owner");
  nd[3].no_fwd_next = 1;
  t = nd[5].read_shared(y);
  env.wait_done(t);
  expect_that(nd[3].no_fwd_next == 0, "SD owner forwarded after all");
  expect_src(t, env.home_id, "ReadShared whose SD owner sent its data home");
  expect_grant(t, VH_ST_SC, "ReadShared whose SD owner left beside a sharer");
  settle();
  nd[4].silent_drop(y);
  nd[5].silent_drop(y);
  reads = rd_count(y);
  read_expect(6, y, VH_ST_SC, env.home_id, "read after every copy of the owner's data was dropped");
  expect_that(rd_count(y) == reads, "read after the SD owner's data came home went to memory");

  // Clean owner that dropped its copy
  own_clean(7, z);
  nd[7].silent_drop(z);
  snoops = nd[7].snp_seen[VH_SNP_SHARED_FWD];
  t = nd[8].read_shared(z);
  env.wait_done(t);
  expect_that(nd[7].snp_seen[VH_SNP_SHARED_FWD] == snoops + 1, "stale owner was not snooped");
  expect_src(t, env.home_id, "ReadShared whose owner had dropped the line");
  expect_grant(t, VH_ST_UC, "ReadShared whose owner had dropped the line");
  read_expect(9, z, VH_ST_SC, 8, "read after a UC grant from memory");

  // Lone sharer that dropped its copy
  own_clean(10, w);
  read_expect(11, w, VH_ST_SC, 10, "second sharer");
  writeback(11, w, WB_EVICT);
  nd[10].silent_drop(w);
  snoops = nd[10].snp_seen[VH_SNP_SHARED_FWD];
  t = nd[12].read_shared(w);
  env.wait_done(t);
  expect_that(nd[10].snp_seen[VH_SNP_SHARED_FWD] == snoops + 1, "lone sharer was not snooped");
  expect_src(t, env.home_id, "ReadShared whose lone sharer had dropped the line");
  expect_grant(t, VH_ST_UC, "ReadShared whose lone sharer had dropped the line");
  read_expect(13, w, VH_ST_SC, 12, "read after a UC grant to the only listed core");
  env.finish();
endtask

// Writebacks crossing snoops
// ---------------------------------------------------------------------------

// Hold the snoop in core n's queue until its writeback of the line has been sent
task cross_writeback(int n, line_t line, output vh_tb_txn w);
  longint limit = env.now + 2000;
  while (nd[n].snpq.size() == 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[n].snpq.size() > 0, $sformatf("core %0d was never snooped for %h", n, line));
  w = nd[n].evict_line(line, WB_DIRTY);
endtask

// A core holding a line dirty writes it back while a snoop for it waits in its queue, so
// the snoop is served from the writeback buffer with wbpend: SnpSharedFwd (forward and
// data home), SnpUnique beside a sharer (data home) and SnpUniqueFwd (forward only). The
// writeback data then goes with inval set and must not overwrite anything. After the
// SnpSharedFwd the reader drops its copy, so the line must then come from the LLC.
task t_wb_cross_dropped();
  line_t x = env.line_at(630, 83);
  line_t y = env.line_at(631, 83);
  line_t z = env.line_at(632, 83);
  vh_tb_txn tr;
  vh_tb_txn tw;
  int sent;
  int prior;
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  start();
  env.chk.llc_holder = 1;
  for (int n = 0; n < 9; n++) begin
    nd[n].snp_delay_min = 30 + 10 * seed;
    nd[n].snp_delay_max = 30 + 10 * seed;
  end

  // SnpSharedFwd
  own_dirty(0, x);
  sent = nd[0].wbpend_sent;
  tr   = nd[1].read_shared(x);
  cross_writeback(0, x, tw);
  env.wait_done(tr);
  env.wait_done(tw);
  expect_that(nd[0].wbpend_sent == sent + 1, "SnpSharedFwd did not cross the writeback");
  expect_src(tr, 0, "ReadShared crossing a dirty writeback");
  expect_grant(tr, VH_ST_SC, "ReadShared crossing a dirty writeback");
  settle();
  nd[1].silent_drop(x);
  prior = rd_count(x);
  read_expect(2, x, VH_ST_SC, env.home_id, "read after the forwarded copy was dropped");
  expect_that(rd_count(x) == prior, "data sent home with the forward was not kept in the LLC");

  // SnpUnique beside a sharer
  own_dirty(3, y);
  read_expect(4, y, VH_ST_SC, 3, "sharer beside a dirty owner");
  sent = nd[3].wbpend_sent;
  tr   = nd[5].read_unique(y);
  cross_writeback(3, y, tw);
  env.wait_done(tr);
  env.wait_done(tw);
  expect_that(nd[3].wbpend_sent == sent + 1, "SnpUnique did not cross the writeback");
  expect_src(tr, env.home_id, "ReadUnique crossing a dirty writeback");
  expect_grant(tr, VH_ST_UD, "ReadUnique crossing a dirty writeback");
  expect_that(nd[4].state(y) == VH_ST_I, "sharer kept its copy over a ReadUnique");
  nd[5].write_local(y);
  settle();
  read_expect(6, y, VH_ST_SC, 5, "read after the ReadUnique");

  // SnpUniqueFwd
  own_dirty(7, z);
  sent = nd[7].wbpend_sent;
  tr   = nd[8].read_unique(z);
  cross_writeback(7, z, tw);
  env.wait_done(tr);
  env.wait_done(tw);
  expect_that(nd[7].wbpend_sent == sent + 1, "SnpUniqueFwd did not cross the writeback");
  expect_src(tr, 7, "ReadUnique forwarded from a writeback buffer");
  expect_grant(tr, VH_ST_UD, "ReadUnique forwarded from a writeback buffer");
  settle();
  writeback(8, z, WB_DIRTY);
  settle();
  read_expect(9, z, VH_ST_SC, env.home_id, "read after the new owner wrote the line back");

  expect_count(VH_EV_WB_UNLISTED, 0, "writebacks crossing snoops");
  env.finish();
endtask

// MakeInvalid and CleanShared beside holders
// ---------------------------------------------------------------------------

// Memory's copy becomes the line's value once a MakeInvalid has dropped every other one
task make_invalid(int n, line_t line, int holders[$], string what);
  vh_tb_txn t;
  int seen[$];
  int writes = wr_count(line);
  ldata_t d;
  lpsn_t p;
  foreach (holders[i]) seen.push_back(nd[holders[i]].snp_seen[VH_SNP_MAKE_INVALID]);
  env.chk.home_begin(line);
  t = nd[n].request(VH_REQ_MAKE_INVALID, addr_of(line), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.got_comp && t.err == VH_ERR_OK, $sformatf("%s: no plain Comp", what));
  foreach (holders[i]) begin
    int c = holders[i];
    expect_that(nd[c].snp_seen[VH_SNP_MAKE_INVALID] == seen[i] + 1, $sformatf(
                "%s: core %0d saw %0d SnpMakeInvalid",
                what,
                c,
                nd[c].snp_seen[VH_SNP_MAKE_INVALID] - seen[i]
                ));
    expect_that(nd[c].state(line) == VH_ST_I, $sformatf(
                "%s: Comp while core %0d still holds %s", what, c, st_name(nd[c].state(line))));
  end
  settle();
  expect_that(wr_count(line) == writes, $sformatf("%s: line written to memory", what));
  env.mem.peek(line, d, p);
  env.chk.home_end(line, d, p, t.t_issue);
endtask

// MakeInvalid from a listed sharer, from an agent beside a dirty owner, from the sharer of a
// dirty LLC line and from an unlisted core beside an SD owner and its sharer. Every listed
// core is snooped, the requester too, and holds the snoop for a while, so a Comp sent
// before the answers shows. Nothing dirty is written, and the next read comes from memory.
task t_make_invalid_holders();
  line_t x = env.line_at(640, 84);
  line_t y = env.line_at(641, 84);
  line_t z = env.line_at(642, 84);
  line_t v = env.line_at(643, 84);
  line_t lines[4];
  int holders[$];
  int prior;
  start();
  env.chk.llc_holder = 1;
  lines = '{x, y, z, v};

  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, "second sharer");
  own_dirty(4, y);
  own_dirty(6, z);
  read_expect(7, z, VH_ST_SC, 6, "sharer beside a dirty owner");
  writeback(6, z, WB_DIRTY);
  own_dirty(9, v);
  read_expect(10, v, VH_ST_SC, 9, "sharer beside a dirty owner");
  settle();
  for (int n = 0; n < 12; n++) begin
    nd[n].snp_delay_min = 40;
    nd[n].snp_delay_max = 60;
  end

  holders = {1, 2};
  make_invalid(2, x, holders, "MakeInvalid from a sharer");
  holders = {4};
  make_invalid(33, y, holders, "MakeInvalid beside a Modified owner");
  holders = {7};
  make_invalid(7, z, holders, "MakeInvalid beside a dirty LLC copy");
  holders = {9, 10};
  make_invalid(11, v, holders, "MakeInvalid beside an SD owner");

  foreach (lines[i]) begin
    prior = rd_count(lines[i]);
    read_expect(20 + i, lines[i], VH_ST_UC, env.home_id, "read after a MakeInvalid");
    expect_that(rd_count(lines[i]) == prior + 1, "read after a MakeInvalid did not read memory");
  end
  env.finish();
endtask

// CleanShared from a core, each time from a core that is not the owner
task clean_shared_from(int n, line_t line, int owner, bit [2:0] owner_after, string what);
  vh_tb_txn t;
  ldata_t d;
  lpsn_t p;
  int seen = nd[owner].snp_seen[VH_SNP_CLEAN_SHARED];
  int writes = wr_count(line);
  bit dirty = is_dirty(nd[owner].state(line));
  t = nd[n].clean_shared(line);
  env.wait_done(t);
  expect_that(t.got_comp && t.err == VH_ERR_OK, $sformatf("%s: no plain Comp", what));
  expect_that(nd[owner].snp_seen[VH_SNP_CLEAN_SHARED] == seen + 1, $sformatf(
              "%s: owner %0d saw %0d SnpCleanShared",
              what,
              owner,
              nd[owner].snp_seen[VH_SNP_CLEAN_SHARED] - seen
              ));
  expect_that(nd[owner].state(line) == owner_after, $sformatf(
              "%s: owner in %s", what, st_name(nd[owner].state(line))));
  expect_that(wr_count(line) == writes + (dirty ? 1 : 0), $sformatf(
              "%s: %0d memory writes before the Comp", what, wr_count(line) - writes));
  env.mem.peek(line, d, p);
  expect_that(!dirty || (d == env.chk.current(line) && p == env.chk.current_psn(line)), $sformatf(
              "%s: memory does not hold the owner's data at the Comp", what));
endtask

// CleanShared sent by cores: beside an M owner, by the sharer of an SD owner, beside a clean
// owner and by the sharer of a dirty LLC line. The owner stays listed, so the next read is
// forwarded by it, or by the lowest sharer once the line is S.
task t_clean_shared_core();
  line_t x = env.line_at(650, 85);
  line_t y = env.line_at(651, 85);
  line_t z = env.line_at(652, 85);
  line_t v = env.line_at(653, 85);
  vh_tb_txn t;
  ldata_t d;
  lpsn_t p;
  int writes;
  start();
  env.chk.llc_holder = 1;
  for (int n = 0; n < 16; n++) nd[n].snp_delay_max = 30;

  own_dirty(0, x);
  clean_shared_from(1, x, 0, VH_ST_UC, "CleanShared beside a Modified owner");
  read_expect(2, x, VH_ST_SC, 0, "read after a CleanShared left the owner in UC");

  own_dirty(3, y);
  read_expect(4, y, VH_ST_SC, 3, "sharer beside a dirty owner");
  clean_shared_from(4, y, 3, VH_ST_SC, "CleanShared from the sharer of an SD owner");
  read_expect(5, y, VH_ST_SC, 3, "read after a CleanShared left only sharers");

  own_clean(6, z);
  clean_shared_from(7, z, 6, VH_ST_UC, "CleanShared beside a clean owner");
  read_expect(8, z, VH_ST_SC, 6, "read after a CleanShared of a clean line");

  own_dirty(9, v);
  read_expect(10, v, VH_ST_SC, 9, "sharer beside a dirty owner");
  writeback(9, v, WB_DIRTY);
  settle();
  writes = wr_count(v);
  t = nd[10].clean_shared(v);
  env.wait_done(t);
  expect_that(t.got_comp && t.err == VH_ERR_OK, "CleanShared of a dirty LLC line: no plain Comp");
  expect_that(wr_count(v) == writes + 1, "CleanShared of a dirty LLC line wrote no memory");
  env.mem.peek(v, d, p);
  expect_that(d == env.chk.current(v) && p == env.chk.current_psn(v),
              "CleanShared of a dirty LLC line: memory does not hold the line at the Comp");
  expect_that(nd[10].state(v) == VH_ST_SC, "CleanShared took the requester's own copy");
  env.finish();
endtask

// Strays from I/O agents
// ---------------------------------------------------------------------------

// A CompAck from an I/O agent is a stray whatever its HTID, so a line whose reader still owes
// its CompAck stays with that reader. SnpData from an agent is a stray too, and the owner's
// own beats must still complete the ReadUnique that waits for them.
task t_io_strays();
  line_t x = env.line_at(660, 86);
  line_t y = env.line_at(661, 86);
  vh_tb_txn t;
  vh_tb_txn r;
  ldata_t junk;
  dat_t held;
  int snoops;
  start();
  for (int i = 0; i < 16; i++) junk[i*32+:32] = 32'(env.rng.next());

  // CompAck with the live HTID of a core's read
  t = nd[3].read_shared(x);
  t.no_ack = 1;
  env.wait_done(t);
  clear_log();
  raw_rsp_txn(34, VH_RSP_COMP_ACK, t.htid, t.txnid);
  env.cycles(50);
  expect_count(VH_EV_ACK_STRAY, 1, "CompAck from an I/O agent");
  expect_log_from(VH_EV_ACK_STRAY, 34, {7'd0, t.htid}, 16'h01ff, "CompAck from an I/O agent");
  snoops = snoops_of(3);
  r = nd[5].read_unique(x);
  env.cycles(300);
  expect_that(!r.done && snoops_of(3) == snoops,
              "ReadUnique went ahead of the reader's own CompAck after an agent's CompAck");
  raw_rsp_txn(3, VH_RSP_COMP_ACK, t.htid, t.txnid);
  env.wait_done(r);
  expect_that(snoops_of(3) == snoops + 1, "reader was not snooped once after its CompAck");
  expect_that(nd[3].state(x) == VH_ST_I, "reader kept its copy over a ReadUnique");

  // SnpData with the owner's snoop HTID from an agent, ahead of the owner's own
  own_dirty(6, y);
  read_expect(7, y, VH_ST_SC, 6, "sharer beside a dirty owner");
  nd[6].hold_data_next = 1;
  clear_log();
  r = nd[8].read_unique(y);
  while (nd[6].held_dat.size() < 2 && !r.done) @(posedge env.vif.clk);
  expect_that(!r.done, "ReadUnique completed without the owner's data");
  held = dat_unpack(nd[6].held_dat[0]);
  send_dat_line(35, VH_DAT_SNP_DATA, held.htid, junk, '0);
  env.cycles(100);
  expect_that(!r.done, "ReadUnique completed on SnpData from an I/O agent");
  expect_count(VH_EV_DAT_STRAY, 2, "SnpData from an I/O agent");
  expect_stray_log(35, VH_DAT_SNP_DATA, held.htid, "SnpData from an I/O agent");
  nd[6].release_data();
  env.wait_done(r);
  expect_src(r, env.home_id, "ReadUnique of a line an owner sent home");
  expect_grant(r, VH_ST_UD, "ReadUnique of a line an owner sent home");
  nd[8].write_local(y);
  read_expect(9, y, VH_ST_SC, 8, "read after the ReadUnique");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "strays from I/O agents");
  env.finish();
endtask

// ReadNoSnp beside an owner
// ---------------------------------------------------------------------------

// ReadNoSnp of lines owned clean, owned dirty and owned by a core that dropped its copy,
// in part and whole. The owner gets SnpOnce and keeps its state, so the next read is
// forwarded by it, or snoops it again when it has dropped the line. A dirty owner's data
// is returned and neither written to memory nor kept in the LLC.
task t_read_nosnp_owner();
  line_t x = env.line_at(670, 87);
  line_t y = env.line_at(671, 87);
  line_t z = env.line_at(672, 87);
  vh_tb_txn t;
  int seen;
  int reads;
  int writes;
  start();
  env.chk.llc_holder = 1;

  own_clean(0, x);
  seen = nd[0].snp_seen[VH_SNP_ONCE];
  t = nd[32].read_nosnp(addr_of(x) | 48'd8, 3'd3);
  env.wait_done(t);
  expect_that(nd[0].snp_seen[VH_SNP_ONCE] == seen + 1, "clean owner was not sent SnpOnce");
  expect_that(nd[0].state(x) == VH_ST_UC, "SnpOnce changed the clean owner's state");
  read_expect(1, x, VH_ST_SC, 0, "read after a ReadNoSnp beside a clean owner");

  own_dirty(2, y);
  writes = wr_count(y);
  seen = nd[2].snp_seen[VH_SNP_ONCE];
  t = nd[33].read_nosnp(addr_of(y), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(nd[2].snp_seen[VH_SNP_ONCE] == seen + 1, "dirty owner was not sent SnpOnce");
  expect_that(nd[2].state(y) == VH_ST_UD, "SnpOnce changed the dirty owner's state");
  t = nd[34].read_nosnp(addr_of(y) | 48'd32, 3'd5);
  env.wait_done(t);
  nd[2].write_local(y);
  read_expect(3, y, VH_ST_SC, 2, "read after ReadNoSnps beside a dirty owner");
  settle();
  expect_that(wr_count(y) == writes, "ReadNoSnp wrote the owner's data to memory");

  own_clean(4, z);
  nd[4].silent_drop(z);
  seen = nd[4].snp_seen[VH_SNP_ONCE];
  reads = rd_count(z);
  t = nd[35].read_nosnp(addr_of(z) | 48'd60, 3'd2);
  env.wait_done(t);
  expect_that(nd[4].snp_seen[VH_SNP_ONCE] == seen + 1, "stale owner was not sent SnpOnce");
  expect_that(rd_count(z) == reads + 1, "ReadNoSnp answered I did not read memory");
  seen = nd[4].snp_seen[VH_SNP_SHARED_FWD];
  read_expect(5, z, VH_ST_UC, env.home_id, "read after a ReadNoSnp whose owner answered I");
  expect_that(nd[4].snp_seen[VH_SNP_SHARED_FWD] == seen + 1,
              "owner that answered SnpOnce with I was no longer listed");
  env.finish();
endtask

// Unconfirmed mark
// ---------------------------------------------------------------------------

// Core 6 loses its copy of x to the SnpUnique of core 3's ReadUnique and answers after the
// tracker timeout, so x is unconfirmed with core 6 still listed. Core 3 writes x back, which
// keeps the mark because core 6 is listed too, and core 8 reads x from the LLC beside core 6,
// which keeps it as well. Core 8's Upgrade must then be served as a ReadUnique, with the
// dirty LLC data granted UD.
task t_unconfirmed_kept();
  line_t x = env.line_at(680, 88);
  vh_tb_txn t;
  int prior;
  int reads;
  int snoops;
  start();
  env.chk.llc_holder = 1;
  own_clean(5, x);
  read_expect(6, x, VH_ST_SC, 5, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[6].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  env.wait_done(t);
  expect_that(t.psn == 0, "ReadUnique beside a silent sharer returned poison");
  nd[3].write_local(x);
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "ReadUnique beside a silent sharer");
  nd[6].release_rsp();
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  writeback(3, x, WB_DIRTY);
  settle();
  reads = rd_count(x);
  read_expect(8, x, VH_ST_SC, env.home_id, "read of the LLC copy beside a stale sharer");
  expect_that(rd_count(x) == reads, "read beside a stale sharer did not hit the LLC");

  snoops = snoops_of(6);
  t = nd[8].upgrade(x);
  env.wait_done(t);
  expect_that(!t.got_comp && t.beats == 2'b11, $sformatf(
              "Upgrade of an unconfirmed line: Comp %0d, CompData beats %b", t.got_comp, t.beats));
  expect_grant(t, VH_ST_UD, "Upgrade of an unconfirmed line with a dirty LLC copy");
  expect_that(snoops_of(6) == snoops + 1, "stale sharer was not snooped by the Upgrade");
  nd[8].write_local(x);
  settle();
  read_expect(9, x, VH_ST_SC, 8, "read after the Upgrade");
  env.finish();
endtask

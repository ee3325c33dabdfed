// Missing and stray messages, back-invalidation faults and backdoor ECC tests, included in
// vh_tb_tests

function void raw_rsp_txn(int n, bit [3:0] opc, bit [8:0] htid, bit [7:0] txnid);
  rsp_t r = '{default: 0};
  r.opc   = opc;
  r.src   = 7'(n);
  r.tgt   = env.home_id;
  r.txnid = txnid;
  r.htid  = htid;
  env.mesh.send(CH_RSP, n, fbits_t'(rsp_pack(r)));
endfunction

function void raw_wrdata(int n, bit [8:0] htid, bit beat, bit [255:0] data);
  dat_t w = '{default: 0};
  w.opc = VH_DAT_WR_DATA;
  w.src = 7'(n);
  w.tgt = env.home_id;
  w.txnid = 8'hfd;
  w.htid = htid;
  w.beat = beat;
  w.be = '1;
  w.data = data;
  env.mesh.send(CH_DAT, n, dat_pack(w));
endfunction

function int snoops_of(int n);
  int s = 0;
  foreach (nd[n].snp_seen[k]) s += nd[n].snp_seen[k];
  return s;
endfunction

task clear_log();
  env.apb_write(VH_REG_RAS_LOG_CTRL, 32'h8000_0000);
endtask

// A log entry of the class with the given address and info under a mask
task expect_log(int cls, bit [31:0] addr_lo, bit [15:0] info, bit [15:0] info_mask, string what);
  bit [31:0] count;
  bit found = 0;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), w1);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == 5'(cls) && w1 == addr_lo && (w3[15:0] & info_mask) == (info & info_mask))
      found = 1;
  end
  expect_that(found, $sformatf(
              "%s: no log entry of class %0d with address %h and info %h under mask %h",
              what,
              cls,
              addr_lo,
              info,
              info_mask
              ));
endtask

// Sixteen lines of one SF set held by one core, clean or dirty
task fill_sf_set(int n, int set, int tag, bit dirty, ref line_t held[$]);
  vh_tb_txn ts[$];
  nd[n].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, tag + w);
    held.push_back(l);
    ts.push_back(dirty ? nd[n].read_unique(l) : nd[n].read_shared(l));
  end
  env.wait_all(ts);
  if (dirty) foreach (held[w]) nd[n].write_local(held[w]);
  settle();
endtask

// Back-invalidation whose second SnpData beat never comes
task t_missing_snoop_data_bi();
  line_t held[$];
  line_t v;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  start();
  set_timeout(64, 4);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd2);
  fill_sf_set(0, 710, 20, 1, held);
  nd[0].snp_data_left = 1;
  nd[0].snp_data_mask = 2'b01;
  t = nd[1].read_shared(env.line_at(710, 60));
  env.wait_done(t);
  env.cycles(600);
  expect_that(nd[0].cut_count == 1, "no back-invalidation took dirty data from core 0");
  v = nd[0].cut_line;

  // Chunks 0 to 3 arrived, chunks 4 to 7 are poisoned
  d = nd[0].cut_data;
  p = nd[0].cut_psn | 8'hf0;
  env.chk.home_end(v, d, p, env.now);
  t = nd[2].read_shared(v);
  env.wait_done(t);
  expect_that(t.psn == p && t.data[255:0] == d[255:0], $sformatf(
              "line %h after half its back-invalidation data: psn %b, expected %b", v, t.psn, p));
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation data missing");
  expect_count(VH_EV_UNCONTAINED, 1, "back-invalidation data missing");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A dirty owner answers a forwarding snoop with data home only, and the data never comes
task t_missing_snoop_data_fwd();
  line_t x = env.line_at(720, 21);
  vh_tb_txn t;
  start();
  set_timeout(64, 2);
  own_dirty(0, x);
  nd[0].no_fwd_next = 1;
  nd[0].snp_data_left = 1;
  nd[0].snp_data_mask = 2'b00;
  t = nd[1].read_shared(x);
  t.expect_poison = 1;
  env.wait_done(t);
  expect_that(nd[0].cut_count == 1, "owner was not asked to forward");
  expect_count(VH_EV_TRK_TIMEOUT, 1, "snoop data missing");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// TRK_TIMEOUT of the requester is the only record, and nothing is uncontained or stray
task expect_one_timeout(int n, bit [47:0] addr, string what);
  bit [31:0] count;
  expect_count(VH_EV_TRK_TIMEOUT, 1, what);
  expect_count(VH_EV_UNCONTAINED, 0, what);
  expect_count(VH_EV_DAT_STRAY, 0, what);
  expect_count(VH_EV_RSP_STRAY, 0, what);
  expect_log(VH_EV_TRK_TIMEOUT, addr[31:0], 16'h0, 16'h0, what);
  expect_log_from(VH_EV_TRK_TIMEOUT, n, 16'h0, 16'h0, what);
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  expect_that(count[3:0] == 4'd1, $sformatf(
              "%s: log holds %0d records, expected 1", what, count[3:0]));
endtask

// A dirty owner answers the snoop of a ReadShared, ExclLoad, PrefetchRead or atomic with its
// data promised home, alone or as SD beside a sharer, and sends no beat or only beat 0 before
// the tracker timeout. The requester then drops its copy silently, and the next reader must
// still see every missing chunk poisoned and read nothing from memory.
task fwd_data_lost(bit [4:0] opc, bit [1:0] sent, bit sharer);
  line_t x = env.line_at(725, 24);
  lpsn_t missing = sent[0] ? 8'hf0 : 8'hff;
  bit atomic = is_atomic(opc);
  // Chunk 5 lies in beat 1, so the atomic's target is missing in both cases
  bit [47:0] addr = atomic ? addr_of(x) | 48'd40 : addr_of(x);
  string what = {opc_name(opc), " whose owner's data never came home"};
  vh_tb_txn t;
  longint issued;
  int reads;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 2);
  own_dirty(0, x);
  if (sharer) read_expect(2, x, VH_ST_SC, 0, "sharer beside a dirty owner");
  settle();
  clear_log();

  // Data home promised, then cut short
  if (!atomic) nd[0].no_fwd_next = 1;
  nd[0].snp_data_left = 1;
  nd[0].snp_data_mask = sent;
  env.chk.home_begin(x);
  issued = env.now;
  if (atomic) t = nd[1].atomic(opc, addr, 3'd3, 64'd5, 0);
  else t = nd[1].request(opc, addr, VH_SIZE_LINE);
  t.expect_poison = 1;
  env.wait_done(t);
  expect_that(nd[0].cut_count == 1 && nd[0].no_fwd_next == 0, $sformatf(
              "owner did not answer the %s snoop with its data home", opc_name(opc)));
  if (atomic) begin
    expect_that(t.got_dbid, {what, ": CompData before DBIDResp"});
    expect_grant(t, VH_ST_I, what);
    expect_that(t.err == VH_ERR_OK, $sformatf("%s: CompData err %0d, expected OK", what, t.err));
  end else begin
    bit [1:0] err = (opc == VH_REQ_EXCL_LOAD) ? VH_ERR_EXOK : VH_ERR_OK;
    expect_grant(t, VH_ST_SC, what);
    expect_src(t, env.home_id, what);
    expect_that(t.err == err, $sformatf("%s: CompData err %0d, expected %0d", what, t.err, err));
  end
  settle();
  expect_one_timeout(1, addr, what);

  // The line keeps the beat that came
  env.chk.home_end(x, nd[0].cut_data, nd[0].cut_psn | missing, issued);

  // Requester leaves, another core reads
  if (!atomic) nd[1].silent_drop(x);
  reads = rd_count(x);
  t = nd[3].read_shared(x);
  env.wait_done(t);
  expect_that((t.psn & missing) == missing, $sformatf(
              "read after the %s: psn %b, chunks %b must be poisoned", what, t.psn, missing));
  expect_src(t, env.home_id, {"read after the ", what});
  expect_grant(t, VH_ST_SC, {"read after the ", what});
  expect_that(rd_count(x) == reads, {"read after the ", what, " went to memory"});
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A dirty owner with its writeback pending answers SnpSharedFwd from the writeback buffer. It
// forwards the line to the requester and promises it home dirty, and only beat 0 comes. The
// requester keeps the forwarded copy, and the LLC takes beat 0 with chunks 4 to 7 poisoned.
task t_wbpend_fwd_data_lost();
  line_t x = env.line_at(726, 24);
  lpsn_t missing = 8'hf0;
  string what = "ReadShared forwarded by a core writing the line back";
  vh_tb_txn t;
  vh_tb_txn wb;
  ldata_t forwarded;
  longint issued;
  int answers;
  int reads;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 2);
  own_dirty(0, x);
  forwarded = nd[0].lines[x].data;
  settle();
  clear_log();

  // The snoop waits in core 0 until its WriteBackDirty has left
  nd[0].snp_delay_min = 40;
  nd[0].snp_delay_max = 40;
  nd[0].snp_data_left = 1;
  nd[0].snp_data_mask = 2'b01;
  answers = nd[0].wbpend_sent;
  env.chk.home_begin(x);
  issued = env.now;
  t = nd[1].read_shared(x);
  cross_writeback(0, x, wb);
  env.wait_done(t);
  env.wait_done(wb);
  nd[0].snp_delay_min = 0;
  nd[0].snp_delay_max = 4;
  expect_that(nd[0].wbpend_sent == answers + 1, "SnpSharedFwd did not cross the writeback");
  expect_that(nd[0].cut_count == 1, "core 0 sent no SnpData with its forward");
  expect_src(t, 0, what);
  expect_grant(t, VH_ST_SC, what);
  expect_that(t.psn == 0 && t.data == forwarded, $sformatf(
              "%s: psn %b, forwarded data %s", what, t.psn, t.data == forwarded ? "kept" : "changed"
              ));
  settle();
  expect_one_timeout(1, addr_of(x), what);

  env.chk.home_end(x, nd[0].cut_data, nd[0].cut_psn | missing, issued);

  // Requester leaves, another core reads
  nd[1].silent_drop(x);
  reads = rd_count(x);
  t = nd[3].read_shared(x);
  env.wait_done(t);
  expect_that((t.psn & missing) == missing, $sformatf(
              "read after the %s: psn %b, chunks %b must be poisoned", what, t.psn, missing));
  expect_src(t, env.home_id, {"read after the ", what});
  expect_grant(t, VH_ST_SC, {"read after the ", what});
  expect_that(rd_count(x) == reads, {"read after the ", what, " went to memory"});
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// An atomic whose operand never comes returns poisoned zero and writes nothing
task t_missing_atomic_operand();
  line_t z = env.line_at(730, 22);
  line_t y = env.line_at(731, 22);
  line_t w = env.line_at(732, 22);
  vh_tb_txn t;
  start();
  set_timeout(64, 2);
  own_dirty(3, z);
  writeback(3, z, WB_DIRTY);
  settle();
  t = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(z), 3'd3, 64'd5, 0);
  t.no_data = 1;
  t.expect_poison = 1;
  env.wait_done(t);

  // On a line from memory, from a core
  t = nd[5].atomic(VH_REQ_ATOM_SWAP, addr_of(y) | 48'd12, 3'd2, 64'd9, 0);
  t.no_data = 1;
  t.expect_poison = 1;
  env.wait_done(t);

  // On a line Modified in a core, whose data comes home first
  own_dirty(7, w);
  t = nd[36].atomic(VH_REQ_ATOM_UMAX, addr_of(w) | 48'd32, 3'd3, '1, 0);
  t.no_data = 1;
  t.expect_poison = 1;
  env.wait_done(t);
  settle();
  expect_count(VH_EV_TRK_TIMEOUT, 3, "atomic operands missing");

  // Both lines still hold their old values
  env.chk.home_begin(z);
  t = nd[35].atomic(VH_REQ_ATOM_ADD, addr_of(z), 3'd3, 64'd7, 0);
  t.home_write = 1;
  env.wait_done(t);
  read_expect(4, z, -1, -1, "read after an atomic without operand");
  read_expect(6, y, -1, -1, "read after an atomic without operand");
  read_expect(8, w, -1, -1, "read after an atomic without operand");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Stray DAT beats: a third beat, a beat for a write that has its line, and a beat for a
// closed tracker while a new transaction uses it
task t_extra_beats();
  line_t x = env.line_at(740, 23);
  line_t y = env.line_at(741, 23);
  line_t z = env.line_at(742, 23);
  vh_tb_txn t;
  vh_tb_txn slow;
  vh_tb_txn burst[$];
  bit [8:0] stale;
  int strays = 0;
  bit reused = 0;
  longint limit;
  start();

  // Third beat, with other data than the first
  own_dirty(1, x);
  nd[1].extra_beat_flip = 1;
  t = nd[1].evict_line(x, WB_DIRTY);
  t.extra_beat = 1;
  env.wait_done(t);
  strays++;
  settle();
  read_expect(2, x, VH_ST_SC, env.home_id, "read after a writeback with a third beat");

  // A second beat after an atomic's one, then another atomic to check the line
  env.chk.home_begin(x);
  nd[34].extra_beat_flip = 1;
  t = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(x) | 48'd8, 3'd3, 64'd3, 0);
  t.extra_beat = 1;
  t.home_write = 1;
  env.wait_done(t);
  strays++;
  settle();
  env.chk.home_begin(x);
  t = nd[35].atomic(VH_REQ_ATOM_ADD, addr_of(x) | 48'd8, 3'd3, 64'd4, 0);
  t.home_write = 1;
  env.wait_done(t);
  settle();

  // The write has both beats and waits behind a slow read of its line
  env.mem.rd_lat_min = 500;
  env.mem.rd_lat_max = 500;
  slow = nd[3].read_shared(y);
  env.cycles(30);
  t = start_home_write(33, y, 0, VH_SIZE_LINE);
  while (!t.got_dbid) @(posedge env.vif.clk);
  env.cycles(20);
  raw_wrdata(33, t.htid, 1, {8{32'ha5a5_5a5a}});
  strays++;
  env.wait_done(slow);
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  settle();

  // A read whose CompAck never comes is closed by the timeout
  set_timeout(64, 2);
  t = nd[5].read_shared(z);
  t.no_ack = 1;
  env.wait_done(t);
  stale = t.htid;
  env.cycles(400);
  expect_count(VH_EV_TRK_TIMEOUT, 1, "CompAck withheld");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  raw_wrdata(5, stale, 0, {8{32'h5a5a_a5a5}});
  strays++;
  env.cycles(50);

  // Every tracker busy with a partial write, one of them the closed tracker
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.mem.rd_lat_min = 400;
  env.mem.rd_lat_max = 400;
  for (int k = 0; k < 64; k++)
    burst.push_back(start_home_write(
                    32 + k % 8, env.line_at(750 + k % 16, 30 + k / 16), 8 * (k % 8), 3'd3));
  limit = env.now + 2000;
  while (!reused && env.now < limit) begin
    foreach (burst[k])
    if (!reused && burst[k].got_dbid && burst[k].htid[5:0] == stale[5:0]) begin
      raw_wrdata(5, stale, 0, {8{32'h5a5a_a5a5}});
      raw_wrdata(5, stale, 1, {8{32'h5a5a_a5a5}});
      strays += 2;
      reused = 1;
    end
    @(posedge env.vif.clk);
  end
  expect_that(reused, $sformatf("no write took tracker %0d again", stale[5:0]));
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  settle();
  expect_count(VH_EV_DAT_STRAY, strays, "stray DAT beats");
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.finish();
endtask

// B error on a victim write with a read held behind it; the LLC copy counts as a holder
task t_axi_berr_held_read();
  int next = 0;
  line_t v;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(812, 30+k)] = 1;
  env.mem.berr_budget = 1;
  fill_until_victim(812, 30, next);
  v = env.mem.berr_pending;
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
  t = nd[20].read_shared(v);
  t.allow_ud = 1;
  env.wait_done(t);
  expect_that(env.mem.berr_seen >= 1, "read of the victim line finished before its B response");
  expect_grant(t, VH_ST_UD, "read held behind a failed write");
  expect_that(t.psn == 8'hff, $sformatf("read held behind a failed write has poison %b", t.psn));

  // The checker compares the core's UD copy with the LLC tags every cycle meanwhile
  env.cycles(2000);
  writeback(20, v, WB_DIRTY);
  settle();
  t = nd[21].read_shared(v);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("read after the writeback has poison %b", t.psn));
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  expect_count(VH_EV_UNCONTAINED, 1, "victim write with a B error");
  env.mem.berr.delete();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  env.finish();
endtask

// Back-invalidation never answered, then every entry needed at once
task t_bi_lost_response();
  int tick = 64;
  int limit = 2;
  // Generous until the specification gives the bound for freeing the entry
  int bound = (limit + 1) * tick + 1000;
  int base = 880;
  line_t held[$];
  vh_tb_txn t;
  vh_tb_txn ts[$];
  snp_t lost;
  int mark[9];
  bit used[8];
  int entries = 0;
  int snoops;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  for (int s = 0; s < 9; s++) begin
    held.delete();
    fill_sf_set(s, base + s, 20, 0, held);
  end

  // Core 0 ignores the back-invalidation of one of its lines
  nd[0].lose_bi_next = 1;
  t = nd[9].read_shared(env.line_at(base, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  lost = nd[0].lost_bi;
  env.wait_done(t);
  while (env.now < nd[0].lost_bi_at + bound) @(posedge env.vif.clk);
  // The data run of the silent owner logs no second timeout
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation not answered");

  // Eight back-invalidations at once, each held by a slow answer, need every entry
  for (int s = 1; s < 9; s++) begin
    nd[s].snp_delay_min = 600;
    nd[s].snp_delay_max = 600;
    mark[s] = nd[s].bi_seen.size();
    ts.push_back(nd[10+s].read_shared(env.line_at(base + s, 60)));
  end
  env.cycles(300);
  for (int s = 1; s < 9; s++)
    for (int i = mark[s]; i < nd[s].bi_seen.size(); i++) begin
      int e = int'(nd[s].bi_seen[i].htid[2:0]);
      if (!used[e]) entries++;
      used[e] = 1;
    end
  expect_that(entries == 8 && used[lost.htid[2:0]], $sformatf(
              "%0d back-invalidation entries in use %0d cycles after entry %0d timed out%s",
              entries,
              env.now - nd[0].lost_bi_at,
              lost.htid[2:0],
              used[lost.htid[2:0]] ? "" : ", that entry not among them"
              ));
  for (int s = 1; s < 9; s++) begin
    nd[s].snp_delay_min = 0;
    nd[s].snp_delay_max = 4;
  end
  env.wait_all(ts);
  settle();

  // The core that never answered is listed again as owner, so a ReadUnique snoops it
  snoops = snoops_of(0);
  t = nd[20].read_unique(lost.line);
  env.wait_done(t);
  expect_that(
      snoops_of(0) > snoops, $sformatf(
      "read of line %h did not snoop core 0, which never answered its back-invalidation", lost.line
      ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// RSP flits with opcodes that are neither SnpResp nor CompAck
task t_rsp_unknown_opcode();
  bit [3:0] opcs[4] = '{4'd0, 4'd9, 4'd12, 4'd15};
  bit [31:0] v;
  bit [8:0] first_htid;
  line_t x = env.line_at(860, 24);
  start();
  clear_log();
  for (int r = 0; r < 3; r++)
    foreach (opcs[i]) begin
      bit [8:0] htid = 9'(env.rng.range(0, 63));
      if (r == 0 && i == 0) first_htid = htid;
      raw_rsp_txn(2 + i, opcs[i], htid, 8'(r * 16 + i));
      env.cycles(2);
    end
  env.cycles(50);
  expect_count(VH_EV_UNKNOWN_OPC, 12, "RSP flits with unknown opcodes");
  expect_count(VH_EV_RSP_STRAY, 0, "RSP flits with unknown opcodes");
  expect_count(VH_EV_ACK_STRAY, 0, "RSP flits with unknown opcodes");
  env.reg_read(VH_REG_RAS_FIRST_INFO, v);
  expect_that(v == (32'h8000_0000 | (32'd2 << 8) | VH_EV_UNKNOWN_OPC), $sformatf(
              "first event is %h, expected UNKNOWN_OPC from node 2", v));
  // Inbound channels other than REQ log htid[7:0] where REQ logs txnid
  expect_reg(VH_REG_RAS_FIRST_SYN, {16'h0, 2'd2, 1'b0, 5'd0, first_htid[7:0]}, "RAS_FIRST_SYN");

  // The RSP credits all came back: snoops and CompAcks still flow
  own_dirty(0, x);
  read_expect(1, x, VH_ST_SC, 0, "read after the unknown RSP opcodes");
  writeback(0, x, WB_DIRTY);
  env.finish();
endtask

// A flit in the cycle of the first credit pulse on SNP, RSP and DAT, one channel per reset
task t_no_credit_snp_rsp_dat();
  int chans[3] = '{CH_SNP, CH_RSP, CH_DAT};
  line_t x = env.line_at(870, 25);
  bit [31:0] v;
  foreach (chans[i]) begin
    int c = chans[i];
    int n = 3 + i;
    fbits_t bits;
    case (c)
      CH_SNP: begin
        snp_t s = '{default: 0};
        s.opc  = VH_SNP_UNIQUE;
        s.src  = 7'(n);
        s.tgt  = env.home_id;
        s.htid = 9'd5;
        s.line = x;
        bits   = fbits_t'(snp_pack(s));
      end
      CH_RSP: begin
        rsp_t r = '{default: 0};
        r.opc  = VH_RSP_SNP_RESP;
        r.src  = 7'(n);
        r.tgt  = env.home_id;
        r.htid = 9'd5;
        bits   = fbits_t'(rsp_pack(r));
      end
      default: begin
        dat_t w = '{default: 0};
        w.opc  = VH_DAT_WR_DATA;
        w.src  = 7'(n);
        w.tgt  = env.home_id;
        w.htid = 9'd5;
        w.be   = '1;
        bits   = dat_pack(w);
      end
    endcase
    env.reset_slice(8);
    env.mesh.nocrd_bits[c] = bits;
    env.mesh.nocrd_on_pulse[c] = 1;
    env.mesh.nocrd_armed[c] = 1;
    env.wait_init();
    env.cycles(20);
    expect_that(!env.mesh.nocrd_armed[c], $sformatf("flit without credit on channel %0d not sent", c
                ));
    env.mesh.nocrd_on_pulse[c] = 0;
    expect_count(VH_EV_NO_CREDIT, 1, $sformatf("flit without credit on channel %0d", c));
    expect_count(VH_EV_SNP_IN, 0, "flit without credit");
    expect_count(VH_EV_RSP_STRAY, 0, "flit without credit");
    expect_count(VH_EV_DAT_STRAY, 0, "flit without credit");
    env.reg_read(VH_REG_RAS_FIRST_INFO, v);
    expect_that(v == (32'h8000_0000 | (32'(n) << 8) | VH_EV_NO_CREDIT), $sformatf(
                "first event is %h, expected NO_CREDIT from node %0d", v, n));
    env.reg_read(VH_REG_RAS_FIRST_SYN, v);
    expect_that(v[15:14] == 2'(c), $sformatf(
                "NO_CREDIT record names channel %0d, expected %0d", v[15:14], c));

    // Traffic on every channel, then every credit must be home
    own_dirty(0, x);
    read_expect(1, x, VH_ST_SC, 0, "read after a flit without credit");
    writeback(0, x, WB_DIRTY);
    nd[1].silent_drop(x);
    settle();
    for (int k = 0; k < 4; k++)
    expect_that(env.mesh.crd[k] == VH_ING_DEPTH, $sformatf(
                "inbound channel %0d holds %0d credits after a flit without credit on %0d",
                k,
                env.mesh.crd[k],
                c
                ));
  end
  env.finish();
endtask

// Both copies of an SF tag word uncorrectable
task t_sf_tag_double_error();
  int set = 760;
  line_t x = env.line_at(set, 5);
  bd_word_t fresh[VH_WAY_N];
  int way = -1;
  int snoops;
  vh_tb_txn t;
  start();
  for (int w = 0; w < VH_WAY_N; w++) fresh[w] = env.arrays.sf_field(0, set, w);
  own_clean(0, x);
  settle();
  for (int w = 0; w < VH_WAY_N; w++)
    if (way < 0 && env.arrays.sf_field(0, set, w) != fresh[w]) way = w;
  expect_that(way >= 0, "backdoor: the fill changed no SF tag way in its set");
  for (int copy = 0; copy < 2; copy++) begin
    env.arrays.sf_flip(copy, set, way, 0);
    env.arrays.sf_flip(copy, set, way, 1);
  end

  // The clean copy goes silently, since the SF will lose it without a snoop, and the
  // reference monitor is told so
  nd[0].silent_drop(x);
  env.arrays.bd.ref_forget(x);
  clear_log();
  snoops = snoops_of(0);
  t = nd[1].read_shared(x);
  env.wait_done(t);
  settle();
  expect_that(snoops_of(0) == snoops, "core 0 was snooped for a way lost to an error");
  env.arrays.bd.ref_uncontained(1);
  expect_count(VH_EV_SF_UE_TAG, 1, "both SF tag copies bad");
  expect_count(VH_EV_UNCONTAINED, 1, "both SF tag copies bad");
  expect_log(VH_EV_SF_UE_TAG, 32'(set) << 11, 16'(way), 16'h000f, "both SF tag copies bad");
  env.finish();
endtask

// Writebacks of every line of a full SF set while one of them is back-invalidated
task t_wb_cross_back_invalidation();
  int crossed = 0;
  start();
  for (int k = 0; k < 6; k++) begin
    int set = 770 + k;
    line_t held[$];
    vh_tb_txn t;
    vh_tb_txn ts[$];
    int wbpend0 = nd[0].wbpend_sent;
    fill_sf_set(0, set, 20, k % 2 == 0, held);
    t = nd[1].read_shared(env.line_at(set, 60));
    env.cycles(k * 2);
    foreach (held[w]) ts.push_back(nd[0].evict_line(held[w], WB_DIRTY));
    env.wait_done(t);
    env.wait_all(ts);
    settle();
    if (nd[0].wbpend_sent > wbpend0) crossed++;
    foreach (held[w]) read_expect(2, held[w], -1, -1, "read after the crossing writebacks");
  end
  $display("writebacks crossed a back-invalidation in %0d of 6 rounds", crossed);
  expect_that(crossed > 0,
              "no writeback crossed its back-invalidation, so the case was not reached");
  expect_count(VH_EV_WB_UNLISTED, 0, "writebacks crossing back-invalidations");
  env.finish();
endtask

// A single-bit upset of the poison bit of an LLC data chunk is corrected on read
task t_poison_bit_upset();
  line_t x = env.line_at(780, 26);
  line_t y = env.line_at(781, 26);
  int way;
  int set;
  vh_tb_txn t;
  start();
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  way = env.arrays.llt_way(x);
  set = env.arrays.set_of(x);
  expect_that(way >= 0, "backdoor: written-back line not found in the LLC tags");
  env.arrays.lld_flip(set, way, 0, 2, LLD_POISON_BIT);
  clear_log();
  read_expect(1, x, VH_ST_SC, env.home_id, "read of a chunk whose poison bit flipped");
  expect_count(VH_EV_LLD_CE, 1, "poison bit flipped");
  expect_log(VH_EV_LLD_CE, 32'(set) << 11, {4'(way), 1'b0, 1'b0, 2'd2, 8'h0}, 16'hf700,
             "poison bit flipped");
  read_expect(2, x, VH_ST_SC, env.home_id, "second read after the correction");
  expect_count(VH_EV_LLD_CE, 1, "second read after the correction");

  // A poisoned chunk upset to look clean stays poisoned
  env.mem.rerr[y] = 1;
  void'(env.chk.get(y));
  t = nd[3].read_shared(y);
  env.wait_done(t);
  env.mem.rerr.delete(y);
  writeback(3, y, WB_CLEAN);
  settle();
  way = env.arrays.llt_way(y);
  expect_that(way >= 0, "backdoor: written-back poisoned line not found in the LLC tags");
  env.arrays.lld_flip(env.arrays.set_of(y), way, 1, 1, LLD_POISON_BIT);
  t = nd[4].read_shared(y);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("poisoned line read as %b after a poison-bit upset", t.psn
              ));
  expect_count(VH_EV_LLD_CE, 2, "poison bit of a poisoned chunk flipped");
  env.finish();
endtask

// Scrubber over SF tags, LLC tags and LLC data with errors put in through the backdoor
task t_scrub_errors();
  line_t a = env.line_at(8, 27);  // clean LLC line, correctable data error
  line_t b = env.line_at(9, 27);  // dirty LLC line, correctable data error
  line_t c = env.line_at(10, 27);  // clean LLC line, uncorrectable data error
  line_t e = env.line_at(11, 27);  // dirty LLC line, uncorrectable data error
  line_t f = env.line_at(12, 27);  // LLC tag, correctable
  line_t g = env.line_at(13, 27);  // clean LLC line, uncorrectable tag
  line_t s = env.line_at(14, 27);  // held by a core, one SF tag copy correctable
  line_t m = env.line_at(15, 27);  // LLC tag, correctable, marks the walk reaching set 15
  line_t h = env.line_at(16, 27);  // dirty LLC line written while the scrubber passes
  bd_word_t fresh[VH_WAY_N];
  bd_word_t s_field;
  bit [VH_CHUNK_CW-1:0] a_chunk;
  bit [VH_CHUNK_CW-1:0] b_chunk;
  bit [LLT_FIELD_W-1:0] f_field;
  int way[line_t];
  int sf_way = -1;
  int lld_ce;
  int reads;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  longint limit;
  start();

  // One line in the SF set, found by what its fill changed
  for (int w = 0; w < VH_WAY_N; w++) fresh[w] = env.arrays.sf_field(0, 14, w);
  own_clean(5, s);
  settle();
  for (int w = 0; w < VH_WAY_N; w++)
    if (sf_way < 0 && env.arrays.sf_field(0, 14, w) != fresh[w]) sf_way = w;
  expect_that(sf_way >= 0, "backdoor: the fill changed no SF tag way in its set");

  // LLC lines, clean and dirty
  own_clean(0, a);
  writeback(0, a, WB_CLEAN);
  own_dirty(1, b);
  writeback(1, b, WB_DIRTY);
  own_clean(2, c);
  writeback(2, c, WB_CLEAN);
  own_dirty(3, e);
  writeback(3, e, WB_DIRTY);
  own_clean(4, f);
  writeback(4, f, WB_CLEAN);
  own_clean(6, g);
  writeback(6, g, WB_CLEAN);
  own_clean(7, m);
  writeback(7, m, WB_CLEAN);
  own_dirty(8, h);
  writeback(8, h, WB_DIRTY);
  settle();
  way[a] = env.arrays.llt_way(a);
  way[b] = env.arrays.llt_way(b);
  way[c] = env.arrays.llt_way(c);
  way[e] = env.arrays.llt_way(e);
  way[f] = env.arrays.llt_way(f);
  way[g] = env.arrays.llt_way(g);
  way[m] = env.arrays.llt_way(m);
  way[h] = env.arrays.llt_way(h);
  foreach (way[l])
    expect_that(way[l] >= 0, $sformatf("backdoor: written-back line %h not in the LLC tags", l));

  // Errors
  s_field = env.arrays.sf_field(0, 14, sf_way);
  env.arrays.sf_flip(0, 14, sf_way, 2);
  a_chunk = env.arrays.lld_chunk(8, way[a], 0, 0);
  env.arrays.lld_flip(8, way[a], 0, 0, 5);
  b_chunk = env.arrays.lld_chunk(9, way[b], 1, 3);
  env.arrays.lld_flip(9, way[b], 1, 3, 40);
  env.arrays.lld_flip(10, way[c], 0, 1, 1);
  env.arrays.lld_flip(10, way[c], 0, 1, 2);
  env.arrays.lld_flip(11, way[e], 1, 2, 3);
  env.arrays.lld_flip(11, way[e], 1, 2, 4);
  f_field = env.arrays.llt_field(12, way[f]);
  env.arrays.llt_flip(12, way[f], 3);
  env.arrays.llt_flip(13, way[g], 0);
  env.arrays.llt_flip(13, way[g], 1);
  env.arrays.llt_flip(15, way[m], 4);
  env.arrays.lld_flip(16, way[h], 0, 0, 7);

  // One set every 65 cycles from set 0
  clear_log();
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'(1) << VH_EV_SF_CE);
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0040_0001);

  // Writes to h keep going while the walk passes set 16
  limit = env.now + 3000;
  do begin
    bit [31:0] v;
    env.reg_read(env.err_cnt_addr(VH_EV_LLT_CE), v);
    if (v >= 2) break;
  end while (env.now < limit);
  expect_that(env.now < limit, "scrubber did not reach set 15 within 3,000 cycles");
  limit = env.now + 300;
  while (env.now < limit) begin
    t = start_home_write(32 + env.rng.range(0, 7), h, 40, 3'd3);
    env.wait_done(t);
    while (env.chk.get(h).open) @(posedge env.vif.clk);
  end
  env.cycles(300);
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0040_0000);

  // SF and LLC tags
  expect_that(env.arrays.sf_field(0, 14, sf_way) == s_field,
              "SF tag copy with a correctable error was not written back corrected");
  expect_count(VH_EV_SF_CE, 1, "SF tag correctable error");
  expect_that(env.arrays.llt_field(12, way[f]) == f_field,
              "LLC tag with a correctable error was not written back corrected");
  expect_count(VH_EV_LLT_CE, 2, "LLC tag correctable errors");
  // The slice cannot tell from a bad tag whether its line was dirty
  env.arrays.bd.ref_uncontained(0);
  expect_count(VH_EV_LLT_UE, 1, "LLC tag uncorrectable error");
  expect_that(env.arrays.llt_way(g) < 0, "LLC way with an uncorrectable tag still valid");
  expect_that(env.vif.irq, "irq low with SF_CE enabled and set");
  expect_log(VH_EV_LLT_CE, 32'(12) << 11, 16'(way[f]), 16'h000f, "LLC tag correctable error");
  reads = rd_count(g);
  read_expect(9, g, -1, -1, "read after an uncorrectable LLC tag");
  expect_that(rd_count(g) == reads + 1, "line with an uncorrectable LLC tag not read from memory");

  // LLC data: corrected in place, clean line dropped, dirty chunk poisoned
  expect_that(env.arrays.lld_chunk(8, way[a], 0, 0) == a_chunk,
              "LLC data chunk of a clean line was not written back corrected");
  expect_that(env.arrays.lld_chunk(9, way[b], 1, 3) == b_chunk,
              "LLC data chunk of a dirty line was not written back corrected");
  expect_that(env.arrays.llt_way(c) < 0, "clean LLC line with uncorrectable data still valid");
  expect_that(env.arrays.llt_way(e) >= 0 && env.arrays.llc_dirty(e),
              "dirty LLC line with uncorrectable data not kept dirty");
  expect_that(env.arrays.lld_chunk(11, way[e], 1, 2) [LLD_POISON_BIT],
              "uncorrectable chunk of a dirty line not rewritten poisoned");
  read_count(VH_EV_LLD_CE, lld_ce);
  expect_that(
      lld_ce >= 3 && lld_ce <= 4, $sformatf(
      "ERR_CNT[LLD_CE] is %0d, expected 3 or 4 (two lines, and one written meanwhile)", lld_ce));
  expect_count(VH_EV_LLD_UE, 2, "LLC data uncorrectable errors");
  expect_log(VH_EV_LLD_CE, 32'(8) << 11, {4'(way[a]), 1'b0, 1'b0, 2'd0, 8'h0}, 16'hf700,
             "LLC data correctable error");
  expect_log(VH_EV_LLD_CE, 32'(9) << 11, {4'(way[b]), 1'b0, 1'b1, 2'd3, 8'h0}, 16'hf700,
             "LLC data correctable error");
  expect_log(VH_EV_LLD_UE, 32'(10) << 11, {4'(way[c]), 1'b0, 1'b0, 2'd1, 8'h0}, 16'hf700,
             "LLC data uncorrectable error");

  // What later reads see
  read_expect(10, a, VH_ST_SC, env.home_id, "read after a corrected data error");
  read_expect(11, b, VH_ST_SC, env.home_id, "read after a corrected data error");
  reads = rd_count(c);
  read_expect(12, c, -1, -1, "read after an uncorrectable error on a clean line");
  expect_that(rd_count(c) == reads + 1, "clean line with uncorrectable data not read from memory");
  d = env.chk.current(e);
  p = env.chk.current_psn(e) | 8'h40;
  env.chk.home_end(e, d, p, env.now);
  t = nd[13].read_shared(e);
  env.wait_done(t);
  expect_that(t.psn == p, $sformatf(
              "dirty line after an uncorrectable chunk read with poison %b", t.psn));
  t = nd[32].clean_shared(e);
  env.wait_done(t);
  expect_that(env.mem.psn.exists(e) && env.mem.psn[e] == p, "poisoned chunk did not reach memory");
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0);
  env.finish();
endtask

// Tracker timeouts on snoops and fills, and a B-error restore pass that has to wait,
// included in vh_tb_tests

// The next snoop to core n gets no usable answer: its SnpResp carries an undefined state,
// so the ingress drops it, and any SnpData is held back
function void lose_next_snoop(int n);
  nd[n].bad_state_next = 3'd5;
  nd[n].snp_data_left  = 1;
  nd[n].snp_data_mask  = 2'b00;
  nd[n].no_fwd_next    = 1;
endfunction

task wait_snoop_lost(int n, line_t line);
  while (nd[n].bad_state_next != 0) @(posedge env.vif.clk);
endtask

// Tracker timeouts counted so far, and a wait for the next one
task timeouts_now(output int n);
  read_count(VH_EV_TRK_TIMEOUT, n);
endtask

task wait_timeout_after(int prior);
  int seen = prior;
  for (int i = 0; i < 200 && seen == prior; i++) begin
    env.cycles(20);
    read_count(VH_EV_TRK_TIMEOUT, seen);
  end
endtask

// Bytes 16 to 23 cover chunk 2 of the line, and bytes 40 to 43 no chunk
function lbe_t write_mask(int off, bit [2:0] size);
  lbe_t be = '0;
  for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  return be;
endfunction

// A partial I/O write whose snoop and snooped data both time out. Chunks the write covers
// keep its bytes, and every other chunk is poisoned when poison_rest is set, or comes from
// the line as it was otherwise.
task timed_out_write(int n, int core, line_t line, int off, bit [2:0] size, bit poison_rest);
  vh_tb_txn t;
  vh_tb_txn r;
  ldata_t d;
  ldata_t want;
  lpsn_t want_psn;
  lbe_t be = write_mask(off, size);
  int prior;
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  want = env.chk.current(line);
  want_psn = env.chk.current_psn(line);
  for (int i = 0; i < 64; i++) if (be[i]) want[i*8+:8] = d[i*8+:8];
  for (int c = 0; c < 8; c++)
    if (be[c*8+:8] == 8'hff) want_psn[c] = 1'b0;
    else if (poison_rest) want_psn[c] = 1'b1;

  timeouts_now(prior);
  lose_next_snoop(core);
  env.chk.home_begin(line);
  t = nd[n].write_nosnp(addr_of(line) | 48'(off), size, d, be);
  wait_snoop_lost(core, line);
  env.wait_done(t);
  wait_timeout_after(prior);
  settle();
  env.chk.home_end(line, want, want_psn, t.t_issue);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "snoop and its data closed together");

  r = nd[n+1].read_nosnp(addr_of(line), VH_SIZE_LINE);
  env.wait_done(r);
  expect_that(r.psn == want_psn, $sformatf(
              "line %h after a write whose snoop timed out has poison %b, expected %b",
              line,
              r.psn,
              want_psn
              ));
  for (int c = 0; c < 8; c++)
    expect_that(want_psn[c] || r.data[c*64+:64] == want[c*64+:64], $sformatf(
                "line %h chunk %0d reads %h after a write whose snoop timed out, expected %h",
                line,
                c,
                r.data[c*64+:64],
                want[c*64+:64]
                ));
  nd[core].bad_state_next = 3'd0;
  nd[core].snp_data_left = 0;
  nd[core].no_fwd_next = 0;
endtask

// The owner of a line answers neither a snoop nor with data. It may have held the only
// current copy, so what the request leaves at home or hands out is poisoned.
task t_snoop_timeout_owner();
  line_t x = env.line_at(940, 40);
  line_t y = env.line_at(941, 40);
  line_t z = env.line_at(942, 40);
  vh_tb_txn t;
  int prior;
  start();
  set_timeout(64, 2);

  // Dirty owner, partial I/O write: chunk 2 is written, the rest poisoned
  own_dirty(0, x);
  timed_out_write(32, 0, x, 16, 3'd3, 1);

  // Clean owner, partial I/O write covering no chunk: the whole line is poisoned
  own_clean(1, y);
  timed_out_write(34, 1, y, 40, 3'd2, 1);

  // Dirty owner, ReadShared that misses the LLC: poisoned data, and the LLC then holds the
  // line poisoned
  own_dirty(2, z);
  timeouts_now(prior);
  lose_next_snoop(2);
  env.chk.home_begin(z);
  t = nd[3].read_shared(z);
  t.expect_poison = 1;
  wait_snoop_lost(2, z);
  env.wait_done(t);
  wait_timeout_after(prior);
  settle();
  env.chk.home_end(z, '0, 8'hff, t.t_issue);
  expect_that(t.psn == 8'hff, $sformatf(
              "ReadShared whose owner never answered has poison %b, expected 11111111", t.psn));
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "forwarding snoop and its data closed together");
  readback_nosnp(33, z);
  nd[2].bad_state_next = 3'd0;
  nd[2].snp_data_left = 0;
  nd[2].no_fwd_next = 0;

  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A sharer that is not the owner answers neither the snoop nor with data. It holds no data
// that home lacks, so the write merges with the line as it was and nothing is poisoned.
task t_snoop_timeout_sharer();
  line_t x = env.line_at(945, 41);
  line_t y = env.line_at(946, 41);
  vh_tb_txn t;
  start();
  set_timeout(64, 2);

  // Two clean sharers, the line in memory only
  own_clean(0, x);
  read_expect(1, x, VH_ST_SC, 0, "second reader of a clean line");
  settle();
  timed_out_write(32, 0, x, 16, 3'd3, 0);

  // Two clean sharers with the line in the LLC
  own_dirty(2, y);
  writeback(2, y, WB_DIRTY);
  read_expect(4, y, VH_ST_SC, env.home_id, "first reader of a line in the LLC");
  read_expect(5, y, VH_ST_SC, env.home_id, "second reader of a line in the LLC");
  settle();
  timed_out_write(34, 5, y, 40, 3'd2, 0);

  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A B error on a victim write whose restore pass finds every LLC way of its set pinned, so
// the pass is replayed. A ReadShared of the line in that gap must not keep a clean unique
// grant while the LLC then takes the line dirty.
task t_axi_berr_restore_replay();
  int set = 950;
  int base = 30;
  int next = 0;
  line_t v;
  line_t held[$];
  vh_tb_txn pins[$];
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(set, base+k)] = 1;
  env.mem.berr_budget = 1;
  fill_until_victim(set, base, next);
  v = env.mem.berr_pending;
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);

  // A CleanShared of every dirty line left in the set pins its LLC way until memory answers
  // its write, much later than the failed one. The SF ways stay free for the read. The last
  // writeback of the fill may still be putting its line into the LLC at first.
  env.cycles(100);
  env.mem.wr_lat_min = 4000;
  env.mem.wr_lat_max = 4000;
  for (int k = 0; k < next; k++) begin
    line_t l = env.line_at(set, base + k);
    if (l != v && env.arrays.llt_way(l) >= 0) held.push_back(l);
  end
  expect_that(held.size() == VH_WAY_N, $sformatf(
              "%0d lines of set %0d in the LLC, expected %0d", held.size(), set, VH_WAY_N));
  foreach (held[k]) pins.push_back(nd[32+k%8].clean_shared(held[k]));
  env.cycles(200);
  expect_that(env.mem.berr_seen == 0, "B error came before the LLC set was pinned");

  // The restore pass is granted and replayed meanwhile, and the read arrives in that gap
  while (env.mem.berr_seen < 1) @(posedge env.vif.clk);
  env.cycles(100);
  t = nd[30].read_shared(v);
  t.allow_ud = 1;
  env.wait_done(t);
  env.wait_all(pins);
  settle();
  expect_that(t.psn == 8'hff, $sformatf(
              "read of a line restored after a B error has poison %b", t.psn));
  expect_that(!((t.resp == VH_ST_UC || t.resp == VH_ST_UD) && env.arrays.llc_dirty(v)), $sformatf(
              "read granted %s while the LLC holds line %h dirty", st_name(t.resp), v));

  // A local write by the reader would now be a second dirty copy
  if (t.resp == VH_ST_UC) nd[30].write_local(v);
  env.cycles(50);
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  env.mem.berr.delete();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  env.finish();
endtask

// The sharers of a line that a partial write and an atomic snoop answer only long after the
// tracker timeout. No core was the owner, so the memory copy stands and nothing is poisoned.
task t_snp_data_timeout_clean();
  line_t x = env.line_at(976, 40);
  line_t y = env.line_at(977, 40);
  vh_tb_txn w;
  vh_tb_txn a;
  longint limit;
  start();
  set_timeout(64, 2);
  own_clean(0, x);
  read_expect(1, x, VH_ST_SC, 0, "sharer setup");
  own_clean(2, y);
  read_expect(3, y, VH_ST_SC, 2, "sharer setup");
  settle();
  nd[1].snp_delay_min = 3000;
  nd[1].snp_delay_max = 3000;
  nd[3].snp_delay_min = 3000;
  nd[3].snp_delay_max = 3000;
  clear_log();

  // Bytes 23:16 of x; the read-back of the write expects no poison
  w = start_home_write(32, x, 16, 3'd3);
  while (nd[1].snpq.size() == 0) @(posedge env.vif.clk);
  env.cycles(2);
  limit = env.now + 3000;
  while (wr_count(x) == 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(wr_count(x) > 0, "partial write behind a silent sharer never reached memory");
  expect_that(env.mem.psn[x] == '0 && env.mem.data[x] == w.expect_data, $sformatf(
              "partial write behind a silent sharer reached memory with poison %b%s",
              env.mem.psn[x],
              env.mem.data[x] == w.expect_data ? "" : " and other data"
              ));

  // An atomic on y runs on the memory copy once the snoop job has ended
  env.chk.home_begin(y);
  a = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(y) | 48'd8, 3'd3, 64'd5, 64'd0);
  a.home_write = 1;
  while (nd[3].snpq.size() == 0) @(posedge env.vif.clk);
  env.cycles(2);
  env.wait_done(a);
  expect_that(a.psn == '0, $sformatf("atomic behind a silent sharer returned poison %b", a.psn));

  settle();
  expect_count(VH_EV_TRK_TIMEOUT, 2, "snoops answered after the tracker timeout");
  expect_count(VH_EV_RSP_STRAY, 2, "SnpResps after the tracker timeout");
  nd[1].snp_delay_min = 0;
  nd[1].snp_delay_max = 4;
  nd[3].snp_delay_min = 0;
  nd[3].snp_delay_max = 4;
  read_expect(4, x, -1, -1, "read after a partial write behind a silent sharer");
  read_expect(5, y, -1, -1, "read after an atomic behind a silent sharer");

  // A SnpResp at every offset around the timeout, which fires 29 to 32 cycles after the
  // last answer, from a sharer (even rounds) or from a clean owner in E (odd rounds).
  // Memory answers in 4 cycles, so only the snoop can be late. An owner whose SnpResp
  // came in time promised no data, so nothing is poisoned, and one whose SnpResp was a
  // stray may have held the only current copy, so the chunks the write does not cover are.
  env.mem.rd_lat_min = 4;
  env.mem.rd_lat_max = 4;
  env.mem.wr_lat_min = 4;
  env.mem.wr_lat_max = 4;
  for (int r = 0; r < 48; r++) begin
    line_t l = env.line_at(900 + r % 64, 41 + r / 64);
    int delay = 16 + r / 2;
    int snooped = (r % 2) ? 0 : 1;
    int strays0;
    int strays1;
    lpsn_t want;
    own_clean(0, l);
    if (r % 2 == 0) read_expect(1, l, VH_ST_SC, 0, "sharer setup");
    settle();
    read_count(VH_EV_RSP_STRAY, strays0);
    set_timeout(4, 8);
    nd[snooped].snp_delay_min = delay;
    nd[snooped].snp_delay_max = delay;
    env.chk.home_begin(l);
    w = nd[32].write_nosnp(addr_of(l) | 48'd16, 3'd3, {8{64'(r) + 64'h5a00}}, 64'hff << 16);
    while (!w.done) @(posedge env.vif.clk);
    while (wr_count(l) == 0) @(posedge env.vif.clk);
    settle();
    read_count(VH_EV_RSP_STRAY, strays1);
    want = (r % 2 && strays1 != strays0) ? 8'b1111_1011 : 8'h00;
    expect_that(env.mem.psn[l] == want && env.mem.data[l][191:128] == {64'(r) + 64'h5a00},
                $sformatf(
                "round %0d: partial write with a %s SnpResp %0d cycles late%s reached memory with poison %b, expected %b",
                r,
                (r % 2) ? "clean owner's" : "sharer's",
                delay,
                (strays1 != strays0) ? " (a stray)" : "",
                env.mem.psn[l],
                want
                ));
    begin
      ldata_t d = env.chk.current(l);
      d[191:128] = 64'(r) + 64'h5a00;
      env.chk.home_end(l, d, want, w.t_issue);
    end
    nd[snooped].snp_delay_min = 0;
    nd[snooped].snp_delay_max = 4;
    set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
    readback_nosnp(33, l);
  end
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// The owner of a line that a partial write snoops answers only after the tracker timeout.
// It may have held the only current copy, so every chunk the write does not cover is
// poisoned, and its late data is a stray.
task t_snp_data_timeout_owner();
  line_t x = env.line_at(978, 40);
  vh_tb_txn w;
  ldata_t d;
  ldata_t cur;
  lbe_t be = '0;
  lpsn_t want = 8'b1111_1011;
  longint limit;
  start();
  set_timeout(64, 2);
  own_dirty(0, x);
  settle();
  nd[0].snp_delay_min = 3000;
  nd[0].snp_delay_max = 3000;
  clear_log();

  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  for (int i = 16; i < 24; i++) be[i] = 1;
  cur = env.chk.current(x);
  for (int i = 16; i < 24; i++) cur[i*8+:8] = d[i*8+:8];
  env.chk.home_begin(x);
  w = nd[32].write_nosnp(addr_of(x) | 48'd16, 3'd3, d, be);
  while (nd[0].snpq.size() == 0) @(posedge env.vif.clk);
  env.cycles(2);
  limit = env.now + 3000;
  while (wr_count(x) == 0 && env.now < limit) @(posedge env.vif.clk);
  env.chk.home_end(x, cur, want, w.t_issue);
  expect_that(wr_count(x) > 0, "partial write behind a silent owner never reached memory");
  expect_that(env.mem.psn[x] == want && env.mem.data[x][191:128] == d[191:128], $sformatf(
              "partial write behind a silent owner reached memory with poison %b, expected %b",
              env.mem.psn[x],
              want
              ));

  settle();
  expect_count(VH_EV_TRK_TIMEOUT, 1, "owner answered after the tracker timeout");
  nd[0].snp_delay_min = 0;
  nd[0].snp_delay_max = 4;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  readback_nosnp(33, x);
  read_expect(4, x, -1, -1, "read after a partial write behind a silent owner");
  env.finish();
endtask

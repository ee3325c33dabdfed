// Scrubber against demand traffic, and messages from the wrong node, included in vh_tb_tests

// One LLC data error put in by the backdoor, and what the slice must do with it
typedef struct {
  line_t line;
  int set;
  int way;
  int beat;
  int chunk;
  bit two_bits;
  bit [VH_CHUNK_CW-1:0] bad;
  longint at;
} injection_t;

// Errors put in by the scrub race, kept here rather than passed by reference
injection_t injected[$];

// A partial I/O write whose memory fill comes after the tracker timeout
task t_fill_closed_by_timeout();
  line_t x = env.line_at(870, 29);
  line_t y = env.line_at(871, 29);
  line_t z = env.line_at(872, 29);
  vh_tb_txn t;
  int reads;
  start();
  set_timeout(16, 2);
  env.mem.rd_lat_min = 400;
  env.mem.rd_lat_max = 400;

  // Writes are answered at once, so that only the fills time out
  env.mem.wr_lat_min = 4;
  env.mem.wr_lat_max = 4;

  // Bytes 23:16 cover chunk 2, so only that chunk keeps data
  fill_timeout_write(32, x, 16, 3, 8'b1111_1011);
  // Bytes 43:40 cover no chunk, so the whole line is poisoned
  fill_timeout_write(33, y, 40, 2, 8'hff);
  // Bytes 63:32 cover chunks 4 to 7, which keep their data over the poisoned fill
  fill_timeout_write(34, z, 32, 5, 8'b0000_1111);
  expect_count(VH_EV_TRK_TIMEOUT, 3, "fills closed by the tracker timeout");
  expect_count_min(VH_EV_AXI_LATE, 1, "late fill beats");

  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  reads = rd_count(x);
  t = nd[34].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 8'b1111_1011, $sformatf(
              "read after a fill closed by the timeout has poison %b, expected 11111011", t.psn));
  read_expect(3, y, -1, -1, "read after a fill closed by the timeout");
  read_expect(4, z, -1, -1, "read after a fill closed by the timeout");
  env.finish();
endtask

task fill_timeout_write(int n, line_t line, int off, bit [2:0] size, lpsn_t want);
  vh_tb_txn t;
  ldata_t d;
  ldata_t cur;
  lbe_t be = '0;
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  cur = env.chk.current(line);
  for (int i = 0; i < 64; i++) if (be[i]) cur[i*8+:8] = d[i*8+:8];
  env.chk.home_begin(line);
  t = nd[n].write_nosnp(addr_of(line) | 48'(off), size, d, be);
  env.wait_done(t);
  while (env.mem.rd_out > 0 || !env.mem.idle()) @(posedge env.vif.clk);
  env.cycles(100);
  env.chk.home_end(line, cur, want, t.t_issue);
  expect_that(env.mem.psn.exists(line) && env.mem.psn[line] == want, $sformatf(
              "line %h reached memory with poison %b, expected %b",
              line,
              env.mem.psn.exists(
                  line
              ) ? env.mem.psn[line] : 8'h0,
              want
              ));
  // The chunks the write covered hold the written bytes
  for (int c = 0; c < 8; c++)
    expect_that(want[c] || !env.mem.data.exists(line
                ) || env.mem.data[line][c*64+:64] == cur[c*64+:64], $sformatf(
                "line %h chunk %0d reached memory without the written bytes", line, c));
endtask

// Several back-invalidations left unanswered, so that they time out on one tick
task t_bi_timeout_multi();
  int tick = 4096;
  int limit = 2;
  int lost = 4;
  int base = 890;
  line_t held[$];
  vh_tb_txn ts[$];
  int first_at;
  int last_at;
  int logged;
  start();
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  set_timeout(tick, 15);
  for (int s = 0; s < lost; s++) begin
    held.delete();
    fill_sf_set(s, base + s, 20, 0, held);
  end
  clear_log();

  // Misses in the full sets in consecutive cycles evict one line of each core
  for (int s = 0; s < lost; s++) nd[s].lose_bi_next = 1;
  for (int s = 0; s < lost; s++) ts.push_back(nd[10+s].read_shared(env.line_at(base + s, 60)));
  env.wait_all(ts);
  first_at = int'(nd[0].lost_bi_at);
  last_at  = first_at;
  for (int s = 0; s < lost; s++) begin
    expect_that(nd[s].lose_bi_next == 0, $sformatf("core %0d got no back-invalidation", s));
    if (int'(nd[s].lost_bi_at) < first_at) first_at = int'(nd[s].lost_bi_at);
    if (int'(nd[s].lost_bi_at) > last_at) last_at = int'(nd[s].lost_bi_at);
  end
  env.note($sformatf("back-invalidations sent within %0d cycles", last_at - first_at));
  while (env.now < longint'(last_at + (limit + 1) * tick + 1000)) @(posedge env.vif.clk);

  expect_count(VH_EV_BI_TIMEOUT, lost, "back-invalidations timed out together");
  log_entries(VH_EV_BI_TIMEOUT, logged);
  expect_that(logged >= 1, "no BI_TIMEOUT record in the log");
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// A CompAck from a core other than the requester is a stray, and the requester's own
// CompAck still closes the request
task t_compack_wrong_node();
  line_t x = env.line_at(900, 30);
  vh_tb_txn t;
  vh_tb_txn r;
  bit [31:0] info;
  start();
  clear_log();
  t = nd[2].read_shared(x);
  t.no_ack = 1;
  env.wait_done(t);
  raw_rsp_txn(7, VH_RSP_COMP_ACK, t.htid, 8'h0);
  env.cycles(50);
  expect_count(VH_EV_ACK_STRAY, 1, "CompAck from a core that did not request");
  env.reg_read(VH_REG_RAS_FIRST_INFO, info);
  expect_that(info[31] && info[4:0] == VH_EV_ACK_STRAY && info[14:8] == 7'd7, $sformatf(
              "first RAS event %h, expected ACK_STRAY from node 7", info));

  // The line stays with its requester until the real CompAck
  r = nd[5].read_unique(x);
  env.cycles(100);
  expect_that(!r.done, "ReadUnique completed while the first reader's CompAck was missing");
  t.no_ack = 0;
  nd[2].send_ack(t);
  env.wait_done(r);
  expect_count(VH_EV_ACK_STRAY, 1, "CompAck of the requester after a stray one");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "CompAck of the requester after a stray one");
  env.finish();
endtask

// Scrub passes at the fastest interval while cores and I/O agents work on the same sets,
// with LLC data errors put in on lines that are in use
task t_scrub_demand_race();
  int sets = 4;
  int len = 30000;
  // A pass on an idle slice ends within 8 x w + 16 cycles for w ways, and only the traffic
  // sets hold valid ways, so this bounds one walk with a margin of two cycles per pass
  int walk = (1 << env.set_w) * 18 + sets * 8 * VH_WAY_N;
  int ce_total;
  int ue_total;
  int singles = 0;
  int doubles = 0;
  int open_errors = 0;
  void'($value$plusargs("cycles=%d", len));
  injected.delete();
  start();
  env.gen.build(sets, 64, 16, 8, 8);
  foreach (nd[n]) begin
    nd[n].l2_sets = 4;
    nd[n].l2_ways = 2;
    nd[n].max_out = 4;
    nd[n].snp_delay_max = 8;
    env.gen.rate_pct[n] = 6;
  end
  env.mem.rd_lat_max = 60;
  env.mem.wr_lat_max = 60;
  clear_log();
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
  env.gen.enable = 1;

  // One error every 50 cycles on a valid way of a busy set
  for (longint end_at = env.now + len; env.now < end_at;) begin
    env.cycles(50);
    inject_lld_error(sets);
  end
  env.gen.enable = 0;
  settle();

  // Every error left must be found by the walk, so let it pass every set twice
  env.cycles(2 * walk);
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
  settle();

  foreach (injected[i]) begin
    if (injected[i].two_bits) doubles++;
    else singles++;
    if (env.arrays.lld_chunk(
            injected[i].set, injected[i].way, injected[i].beat, injected[i].chunk
        ) == injected[i].bad && env.arrays.llt_way(
            injected[i].line
        ) == injected[i].way) begin
      open_errors++;
      $display("error put in at cycle %0d on line %h way %0d beat %0d chunk %0d is still there",
               injected[i].at, injected[i].line, injected[i].way, injected[i].beat,
               injected[i].chunk);
    end
  end
  read_count(VH_EV_LLD_CE, ce_total);
  read_count(VH_EV_LLD_UE, ue_total);
  $display("scrub_demand_race: %0d single and %0d double errors put in, LLD_CE %0d, LLD_UE %0d",
           singles, doubles, ce_total, ue_total);
  expect_that(open_errors == 0, $sformatf(
              "%0d of %0d injected LLC data errors still in the array after two walks",
              open_errors,
              injected.size()
              ));
  expect_that(ce_total + ue_total > 0, "no injected LLC data error was counted");
  expect_count(VH_EV_UNCONTAINED, 0, "LLC data errors on lines in use");

  // Shared and I/O lines read back their latest value
  foreach (env.gen.shared[k]) readback_nosnp(32 + k % 8, env.gen.shared[k]);
  foreach (env.gen.iob[k]) readback_nosnp(32 + k % 8, env.gen.iob[k]);
  env.finish();
endtask

// A single-bit error on any valid way, or a double-bit error on a clean one. A clean line
// with bad data is dropped and read again from memory, which holds the same value, so the
// memory-value checker needs no new version. Dirty lines only get correctable errors,
// because a double error there may land just before a write replaces the chunk.
function void inject_lld_error(int sets);
  int set = env.rng.range(0, sets - 1);
  int way = env.rng.range(0, VH_WAY_N - 1);
  bit [LLT_FIELD_W-1:0] field = env.arrays.llt_field(set, way);
  injection_t e;
  int pos;
  if (!field[LLT_VALID_BIT]) return;
  e.beat  = env.rng.range(0, 1);
  e.chunk = env.rng.range(0, 3);
  // A chunk still holding an earlier error gets no second one, because SECDED cannot
  // tell three flipped bits from one
  foreach (injected[i])
  if (injected[i].set == set && injected[i].way == way && injected[i].beat == e.beat
        && injected[i].chunk == e.chunk
        && env.arrays.lld_chunk(
          set, way, e.beat, e.chunk
      ) == injected[i].bad)
    return;
  e.set = set;
  e.way = way;
  e.line = env.line_at(set, int'(field[26:0]));
  e.two_bits = !field[LLT_DIRTY_BIT] && env.rng.chance(30);
  e.at = env.now;
  pos = env.rng.range(0, VH_CHUNK_CW - 2);
  env.arrays.lld_flip(set, way, e.beat, e.chunk, pos);
  if (e.two_bits) env.arrays.lld_flip(set, way, e.beat, e.chunk, pos + 1);
  e.bad = env.arrays.lld_chunk(set, way, e.beat, e.chunk);
  injected.push_back(e);
endfunction

task readback_nosnp(int n, line_t line);
  vh_tb_txn t = nd[n].read_nosnp(addr_of(line), VH_SIZE_LINE);
  env.wait_done(t);
endtask

// Records of one class among those in the log
task log_entries(int cls, output int found);
  bit [31:0] count;
  found = 0;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] info;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), info);
    if (info[4:0] == 5'(cls)) found++;
  end
endtask

// SF way of a line, found by filling it into an empty set and seeing which field changed
task sf_way_of_fill(int n, line_t line, bit dirty, output int way);
  int set = env.arrays.set_of(line);
  bd_word_t fresh[VH_WAY_N];
  way = -1;
  for (int w = 0; w < VH_WAY_N; w++) fresh[w] = env.arrays.sf_field(0, set, w);
  if (dirty) own_dirty(n, line);
  else own_clean(n, line);
  settle();
  for (int w = 0; w < VH_WAY_N; w++)
    if (way < 0 && env.arrays.sf_field(0, set, w) != fresh[w]) way = w;
  expect_that(way >= 0, "backdoor: the fill changed no SF tag way in its set");
endtask

// Errors in the SF state words: one bit is corrected, two bits back-invalidate every core
task t_sf_state_errors();
  line_t x = env.line_at(910, 31);
  line_t y = env.line_at(911, 31);
  int way;
  int bi[VH_CORE_N];
  vh_tb_txn t;
  start();

  // Correctable: the owner is still found and forwards
  sf_way_of_fill(0, x, 0, way);
  env.arrays.sf_state_flip(env.arrays.set_of(x), way, 1);
  clear_log();
  read_expect(1, x, VH_ST_SC, 0, "read after a correctable SF state error");
  expect_count(VH_EV_SF_CE, 1, "SF state word with one bit flipped");
  expect_log(VH_EV_SF_CE, 32'(env.arrays.set_of(x)) << 11, 16'(way), 16'h000f,
             "SF state word with one bit flipped");

  // Uncorrectable: every core is back-invalidated, the owner's dirty data reaches the LLC
  sf_way_of_fill(2, y, 1, way);
  foreach (bi[n]) bi[n] = nd[n].bi_seen.size();
  env.arrays.sf_state_flip(env.arrays.set_of(y), way, 0);
  env.arrays.sf_state_flip(env.arrays.set_of(y), way, 1);
  t = nd[3].read_shared(y);
  env.wait_done(t);
  settle();
  expect_count(VH_EV_SF_UE_STATE, 1, "SF state word with two bits flipped");
  for (int n = 0; n < VH_CORE_N; n++) begin
    bit found = 0;
    for (int i = bi[n]; i < nd[n].bi_seen.size(); i++) if (nd[n].bi_seen[i].line == y) found = 1;
    expect_that(found, $sformatf("core %0d got no SnpCleanInvalid after an SF state error", n));
  end
  expect_that(nd[2].state(y) == VH_ST_I, "owner kept the line after an SF state error");
  read_expect(4, y, -1, -1, "second read after an SF state error");
  env.finish();
endtask

// Single-bit errors in the replacement state and the line buffers, whose word layout the
// tests do not know, so one bit is flipped in every word
task t_repl_buffer_ecc();
  line_t x = env.line_at(920, 32);
  line_t z = env.line_at(924, 32);
  vh_tb_txn t;
  vh_tb_txn first;
  int count;
  int buf_ce_before;
  start();

  // LLC RRIP and SF PLRU state, read by a hit and by an allocation in the set
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  env.arrays.flip_every_word(BD_RRIP, 0, 0);
  env.arrays.flip_every_word(BD_PLRU, 0, 0);
  read_expect(1, x, VH_ST_SC, env.home_id, "LLC hit after a replacement state error");
  own_clean(2, env.line_at(920, 33));
  settle();
  read_count(VH_EV_REPL_ECC, count);
  expect_that(count >= 1, "replacement state errors were not counted");

  // Line buffers: an I/O write gets its CompDBIDResp while a slow read holds the line,
  // so its data waits in a line buffer
  env.mem.rd_lat_min = 1500;
  env.mem.rd_lat_max = 1500;
  first = nd[0].read_shared(z);
  env.cycles(50);
  t = start_home_write(32, z, 0, VH_SIZE_LINE);
  env.wait_done(t);
  env.cycles(100);
  read_count(VH_EV_BUF_CE, buf_ce_before);
  env.arrays.flip_every_word(BD_BUF, 0, 0);
  env.arrays.flip_every_word(BD_BUF, 1, 0);
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.wait_done(first);
  while (env.chk.get(z).open) @(posedge env.vif.clk);
  settle();
  expect_count_min(VH_EV_BUF_CE, buf_ce_before + 1, "line buffer words with one bit flipped");
  env.finish();
endtask

// A writeback from a core that the SF does not list, with no back-invalidation race
task t_wb_unlisted();
  line_t x = env.line_at(940, 34);
  line_t y = env.line_at(941, 34);
  start();
  clear_log();
  nd[5].install(x, VH_ST_UC, env.chk.current(x), env.chk.current_psn(x));
  writeback(5, x, WB_CLEAN);
  nd[6].install(y, VH_ST_UC, env.chk.current(y), env.chk.current_psn(y));
  writeback(6, y, WB_EVICT);
  settle();
  expect_count(VH_EV_WB_UNLISTED, 2, "writebacks from unlisted cores");
  expect_log(VH_EV_WB_UNLISTED, 32'(addr_of(x)), 16'(VH_REQ_WB_CLEAN) << 6, 16'h07c0,
             "WriteBackClean from an unlisted core");
  read_expect(7, x, VH_ST_UC, env.home_id, "read after a dropped writeback");
  env.finish();
endtask

// Full I/O write with its value known at once, closed by the caller
function vh_tb_txn full_write(int n, line_t line);
  ldata_t d;
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  env.chk.home_begin(line);
  return nd[n].write_nosnp(addr_of(line), VH_SIZE_LINE, d, '1);
endfunction

// Enough slow memory writes to fill the 32-slot write queue, and every line reads back. The
// first wave is read back only after all of it is in, so that the reads do not take the
// trackers first. The second wave keeps the queue full for a long time with B responses
// returning one by one, while I/O writes and dirty LLC victims compete for the last slots.
task t_axi_write_limit();
  vh_tb_txn ts[$];
  vh_tb_txn wave[$];
  int writes = 256;
  int lat_min = 400;
  int lat_max = 1600;
  int per_agent = 8;
  int victims = 0;
  start();
  void'($value$plusargs("writes=%d", writes));
  void'($value$plusargs("wlat_min=%d", lat_min));
  void'($value$plusargs("wlat_max=%d", lat_max));
  void'($value$plusargs("per_agent=%d", per_agent));
  env.mem.wr_lat_min = 3000;
  env.mem.wr_lat_max = 3000;
  for (int k = 0; k < 40; k++) ts.push_back(full_write(32 + k % 8, env.line_at(950 + k, 35)));
  env.wait_all(ts);
  env.cycles(500);
  $display("axi_write_limit: %0d AXI writes outstanding at the peak of the first wave",
           env.mem.wr_out_peak);
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  settle();
  foreach (ts[k]) begin
    env.chk.home_end(ts[k].line, ts[k].wdata, '0, ts[k].t_issue);
    readback_nosnp(33, ts[k].line);
  end

  // Second wave: dirty lines parked in the LLC become victims later
  for (int k = 0; k < 64; k++) begin
    line_t l = env.line_at(700 + k % 4, 60 + k / 4);
    own_dirty(k % 8, l);
    writeback(k % 8, l, WB_DIRTY);
  end
  settle();
  env.mem.wr_lat_min = lat_min;
  env.mem.wr_lat_max = lat_max;
  fork
    for (int k = 0; k < writes; k++) begin
      wave.push_back(full_write(32 + k % 8, env.line_at(600 + k % 64, 40 + k / 64)));
      while (nd[32+k%8].outstanding() >= per_agent) @(posedge env.vif.clk);
    end
    for (int k = 0; k < 64; k++) begin
      line_t l = env.line_at(700 + k % 4, 80 + k / 4);
      own_dirty(8 + k % 8, l);
      writeback(8 + k % 8, l, WB_DIRTY);
      victims++;
    end
  join
  env.wait_all(wave);
  while (env.mem.wr_out > 0) @(posedge env.vif.clk);
  $display("axi_write_limit: %0d AXI writes outstanding at the peak, %0d dirty writebacks",
           env.mem.wr_out_peak, victims);
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  settle();
  foreach (wave[k]) begin
    env.chk.home_end(wave[k].line, wave[k].wdata, '0, wave[k].t_issue);
    readback_nosnp(33, wave[k].line);
  end
  expect_that(env.mem.wr_out_peak == VH_AXI_WR_N, $sformatf(
              "%0d AXI writes outstanding at the peak, the memory port allows %0d",
              env.mem.wr_out_peak,
              VH_AXI_WR_N
              ));
  env.finish();
endtask

// A failed victim write keeps its data in its write-queue slot until the line is put back
// into the LLC, so a bit flipped there while the B is outstanding is found by the restore
task t_write_queue_ecc();
  int set = 921;
  int next = 0;
  line_t v;
  vh_tb_txn t;
  start();
  clear_log();
  env.mem.wr_lat_min = 600;
  env.mem.wr_lat_max = 600;
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(set, 50+k)] = 1;
  env.mem.berr_budget = 1;
  fill_until_victim(set, 50, next);
  v = env.mem.berr_pending;
  expect_that(env.mem.berr_seen == 0, "the failed victim write got its B before the bit flip");
  env.arrays.flip_every_word(BD_WQ, 0, 0);
  while (env.mem.berr_seen < 1) @(posedge env.vif.clk);
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
  env.mem.berr.delete();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  settle();

  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  expect_count_min(VH_EV_WQ_ECC, 1, "failed victim write with one bit flipped in its slot");
  expect_log(VH_EV_WQ_ECC, 32'(addr_of(v)), 16'(env.mem.berr_slot) << 11, 16'hfc00,
             "failed victim write with one bit flipped in its slot");
  t = nd[21].read_shared(v);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("line restored after a B error has poison %b", t.psn));

  // The other lines of the set are intact
  for (int k = 0; k < next; k++) begin
    line_t l = env.line_at(set, 50 + k);
    if (l != v) readback_nosnp(33, l);
  end
  env.finish();
endtask

// A victim write whose AW and W wait on memory still has its data in the write queue, so a
// bit flipped there is found when the W beats are read out
task t_write_queue_ecc_held();
  int set = 960;
  int slot;
  line_t victim;
  ldata_t d;
  lpsn_t p;
  start();
  clear_log();
  env.mem.aw_hold = 1;
  env.mem.w_hold  = 1;
  for (int k = 0; k < 40 && !env.vif.axi_awvalid; k++) begin
    line_t l = env.line_at(set, 40 + k);
    own_dirty(k % 8, l);
    writeback(k % 8, l, WB_DIRTY);
  end
  expect_that(env.vif.axi_awvalid, "no dirty LLC victim after 40 lines in one set");
  victim = env.vif.axi_awaddr[47:6];
  slot   = int'(env.vif.axi_awid);
  env.cycles(50);
  env.arrays.flip_every_word(BD_WQ, 0, 0);
  env.mem.aw_hold = 0;
  env.mem.w_hold  = 0;
  while (wr_count(victim) == 0) @(posedge env.vif.clk);
  settle();

  expect_count_min(VH_EV_WQ_ECC, 1, "held victim write with one bit flipped in its slot");
  expect_log(VH_EV_WQ_ECC, 32'(addr_of(victim)), 16'(slot) << 11, 16'hfc00,
             "held victim write with one bit flipped in its slot");
  env.mem.peek(victim, d, p);
  expect_that(d == env.chk.current(victim) && p == '0, $sformatf(
              "memory holds other data or poison %b for the victim line %h", p, victim));
  readback_nosnp(33, victim);
  env.finish();
endtask

// Two bits flipped in one chunk of every line buffer word while an I/O write's data waits
// there. The specification gives no outcome for BUF_UE beyond the count, so the test asks
// only that no chunk of the write reaches memory wrong without its poison bit.
task t_line_buffer_ue();
  line_t z = env.line_at(925, 36);
  vh_tb_txn first;
  vh_tb_txn t;
  vh_tb_txn r;
  start();
  clear_log();
  env.mem.rd_lat_min = 1500;
  env.mem.rd_lat_max = 1500;
  first = nd[0].read_shared(z);
  env.cycles(50);
  t = full_write(32, z);
  env.wait_done(t);
  env.cycles(100);
  for (int half = 0; half < 2; half++) begin
    env.arrays.flip_every_word(BD_BUF, half, 0);
    env.arrays.flip_every_word(BD_BUF, half, 1);
  end
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.wait_done(first);
  while (wr_count(z) == 0) @(posedge env.vif.clk);
  settle();

  expect_count_min(VH_EV_BUF_UE, 1, "line buffer words with two bits flipped");
  r = nd[33].read_nosnp(addr_of(z), VH_SIZE_LINE);
  env.wait_done(r);
  for (int c = 0; c < 8; c++)
    expect_that(r.psn[c] || r.data[c*64+:64] == t.wdata[c*64+:64], $sformatf(
                "chunk %0d of an I/O write with a buffer error reads %h without poison, written %h",
                c,
                r.data[c*64+:64],
                t.wdata[c*64+:64]
                ));
  expect_that(r.psn != 0, "no chunk poisoned after an uncorrectable line buffer error");
  env.chk.home_end(z, r.data, r.psn, t.t_issue);
  env.finish();
endtask

// A SnpResp with an undefined state is dropped as a stray, and the snoop job then ends by the
// tracker timeout with the core still listed
task t_snpresp_bad_state();
  line_t x = env.line_at(926, 36);
  vh_tb_txn t;
  bit [31:0] count;
  int timeouts = 0;
  int snoops;
  bit found = 0;
  start();
  set_timeout(64, 4);
  own_clean(0, x);
  read_expect(2, x, VH_ST_SC, 0, "second reader of a clean line");
  settle();
  clear_log();

  // Core 0 answers the SnpUnique of an I/O write with state 5
  nd[0].bad_state_next = 3'd5;
  t = full_write(32, x);
  env.wait_done(t);
  while (nd[0].bad_state_next != 0) @(posedge env.vif.clk);
  env.arrays.bd.ref_snoop_dropped(x, 0);
  for (int i = 0; i < 100 && timeouts == 0; i++) begin
    env.cycles(20);
    read_count(VH_EV_TRK_TIMEOUT, timeouts);
  end
  settle();
  env.chk.home_end(x, t.wdata, '0, t.t_issue);
  expect_count(VH_EV_RSP_STRAY, 1, "SnpResp with state 5");
  expect_count(VH_EV_TRK_TIMEOUT, 1, "snoop job waiting on a dropped SnpResp");
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), w1);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == VH_EV_RSP_STRAY && w0[14:8] == 7'd0 && w1 == 0 && w3[12:10] == 3'd5 &&
        w3[8:0] == nd[0].bad_state_htid)
      found = 1;
  end
  expect_that(found, $sformatf(
              "no RSP_STRAY log entry from node 0 with resp 5 and htid %h", nd[0].bad_state_htid));
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0, "snoop job closed by timeout");

  // Core 0 is still listed, so the next ReadUnique snoops it
  snoops = snoops_of(0);
  t = nd[4].read_unique(x);
  env.wait_done(t);
  expect_that(snoops_of(0) > snoops, "ReadUnique did not snoop the core whose SnpResp was dropped");
  readback_nosnp(33, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

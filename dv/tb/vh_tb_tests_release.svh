// Back-invalidation races, timeouts beside snoops, restore, QoS, LLC errors and stray data
// from the wrong node, included in vh_tb_tests

// One DAT beat from any node, for data a test sends by hand
function void send_dat_beat(int n, bit [2:0] opc, bit [8:0] htid, bit beat, bit [255:0] data,
                            bit [31:0] be, bit [3:0] psn);
  dat_t w = '{default: 0};
  w.opc = opc;
  w.src = 7'(n);
  w.tgt = env.home_id;
  w.txnid = 8'hfd;
  w.htid = htid;
  w.pdirty = (opc == VH_DAT_SNP_DATA);
  w.beat = beat;
  w.be = be;
  w.psn = psn;
  w.data = data;
  env.mesh.send(CH_DAT, n, dat_pack(w));
endfunction

function void send_dat_line(int n, bit [2:0] opc, bit [8:0] htid, ldata_t d, lpsn_t p);
  for (int b = 0; b < 2; b++) send_dat_beat(n, opc, htid, b[0], d[b*256+:256], '1, p[b*4+:4]);
endfunction

// A DAT_STRAY record from the given node, opcode and HTID
task expect_stray_log(int n, bit [2:0] opc, bit [8:0] htid, string what);
  bit [31:0] count;
  bit found = 0;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == VH_EV_DAT_STRAY && w0[14:8] == 7'(n) && w3[15:13] == opc && w3[8:0] == htid)
      found = 1;
  end
  expect_that(
      found, $sformatf(
      "%s: no DAT_STRAY record from node %0d with opcode %0d and htid %h", what, n, opc, htid));
endtask

// Back-invalidation timeouts
// ---------------------------------------------------------------------------

// Every line of an SF set held SD by the higher core and SC by the lower one
task fill_sf_set_shared(int low, int high, int set, ref line_t held[$]);
  nd[low].l2_ways  = 1000;
  nd[high].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, 20 + w);
    held.push_back(l);
    own_dirty(high, l);
    read_expect(low, l, VH_ST_SC, high, "read of a line held dirty");
    expect_that(nd[high].state(l) == VH_ST_SD, $sformatf(
                "core %0d holds line %h in %s after forwarding it, expected SD",
                high,
                l,
                st_name(
                    nd[high].state(l)
                )
                ));
  end
  settle();
endtask

// Both holders of one line of a full SF set ignore its back-invalidation, which then
// times out and puts them back
task lose_bi_of_both(int low, int high, int set, int tick, int limit, output line_t x);
  vh_tb_txn t;
  nd[low].lose_bi_next = 1;
  nd[high].lose_bi_next = 1;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[low].lose_bi_next > 0 || nd[high].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[high].lost_bi.line;
  expect_that(nd[low].lost_bi.line == x, $sformatf(
              "cores %0d and %0d lost back-invalidations of different lines", low, high));
  env.wait_done(t);
  while (env.now < nd[high].lost_bi_at + (limit + 1) * tick + 1000) @(posedge env.vif.clk);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation answered by neither holder");
  expect_that(nd[high].state(x) == VH_ST_SD && nd[low].state(x) == VH_ST_SC, $sformatf(
              "line %h held %s and %s after the lost back-invalidation, expected SD and SC",
              x,
              st_name(
                  nd[high].state(x)
              ),
              st_name(
                  nd[low].state(x)
              )
              ));
endtask

// A core sends its dirty data for a back-invalidation, but its SnpResp carries an undefined
// state and is dropped. The data is the only copy of the line and must reach home.
task t_bi_data_uncounted_resp();
  int tick = 64;
  int limit = 2;
  int set = 970;
  line_t held[$];
  line_t x;
  ldata_t owner_data;
  vh_tb_txn t;
  bit [31:0] count;
  bit logged = 0;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set(1, set, 20, 1, held);
  clear_log();

  // The next snoop core 1 serves is the back-invalidation of one of its lines
  nd[1].bad_state_next = 3'd5;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[1].bad_state_next != 0) @(posedge env.vif.clk);
  x = nd[1].bi_seen[nd[1].bi_seen.size()-1].line;
  owner_data = env.chk.current(x);
  env.wait_done(t);
  while (!env.mesh.idle()) @(posedge env.vif.clk);
  env.cycles(20);
  env.arrays.bd.ref_snoop_dropped(x, 1);

  // The job ends by its timeout, then the data waits no longer
  env.cycles(2 * (limit + 1) * tick + 1000);
  settle();
  expect_count(VH_EV_RSP_STRAY, 1, "back-invalidation SnpResp with state 5");
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation whose SnpResp was dropped");
  expect_count(VH_EV_UNCONTAINED, 0, "back-invalidation data that arrived in full");
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == VH_EV_RSP_STRAY && w0[14:8] == 7'd1 && w3[12:10] == 3'd5
        && w3[8:0] == nd[1].bad_state_htid)
      logged = 1;
  end
  expect_that(logged, $sformatf(
              "no RSP_STRAY record from node 1 with resp 5 and htid %h", nd[1].bad_state_htid));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The data is home: read it, then push it to memory and look there
  t = nd[4].read_shared(x);
  env.wait_done(t);
  expect_that(t.data == owner_data && t.psn == '0, $sformatf(
              "line %h after its back-invalidation data came home without a SnpResp: psn %b, data %s",
              x,
              t.psn,
              t.data == owner_data ? "core 1's" : "not core 1's"
              ));
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  settle();
  expect_that(env.mem.data.exists(x) && env.mem.data[x] == owner_data && env.mem.psn[x] == '0,
              $sformatf("memory does not hold core 1's data for line %h after CleanShared", x));
  env.finish();
endtask

// Two silent holders, the higher one dirty. The reinstall must not name the clean core as
// owner, or a later ReadUnique is forwarded its clean copy and the dirty LLC copy is lost.
task t_bi_reinstall_dirty_high();
  int tick = 64;
  int limit = 2;
  int set = 972;
  line_t held[$];
  line_t x;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set_shared(1, 2, set, held);
  lose_bi_of_both(1, 2, set, tick, limit, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The dirty copy goes home, then a third core takes the line unique
  writeback(2, x, WB_DIRTY);
  settle();
  t = nd[5].read_unique(x);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, "ReadUnique after the dirty holder wrote the line back");
  expect_that(nd[1].state(x) == VH_ST_I, "clean holder kept its copy over a ReadUnique");

  // The line leaves core 5 and is read back from wherever it went
  writeback(5, x, WB_EVICT);
  settle();
  t = nd[6].read_shared(x);
  env.wait_done(t);
  env.finish();
endtask

// An SD copy beside a clean LLC copy, reached through the reinstall of two silent holders
// and a clean writeback by the lower one. The dirty core's data must survive every later
// access: an I/O read, an Upgrade by the dirty core and a read after it leaves.
task t_sd_beside_clean_llc();
  int tick = 64;
  int limit = 2;
  int set = 974;
  line_t held[$];
  line_t x;
  vh_tb_txn t;
  bit reached;
  string state;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set_shared(1, 2, set, held);
  lose_bi_of_both(1, 2, set, tick, limit, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  writeback(1, x, WB_CLEAN);
  settle();
  reached = env.arrays.llt_way(x) >= 0 && !env.arrays.llc_dirty(x) && nd[2].state(x) == VH_ST_SD;
  state = reached ? "is SD in core 2 beside a clean LLC copy" :
      "has no clean LLC copy beside core 2's SD copy";
  $display("sd_beside_clean_llc: line %h %s", x, state);

  readback_nosnp(33, x);
  t = nd[2].upgrade(x);
  env.wait_done(t);
  expect_that(nd[2].state(x) == VH_ST_UD, $sformatf(
              "core 2 holding line %h dirty was granted %s by its Upgrade", x, st_name(t.resp)));
  nd[2].write_local(x);
  writeback(2, x, WB_DIRTY);
  settle();
  t = nd[7].read_shared(x);
  env.wait_done(t);
  env.finish();
endtask

// Snoop and data timing out together
// ---------------------------------------------------------------------------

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
  env.arrays.bd.ref_snoop_dropped(x, 1);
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
  env.arrays.bd.ref_snoop_dropped(y, 3);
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
  env.arrays.bd.ref_snoop_dropped(x, 0);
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

// B-error restore
// ---------------------------------------------------------------------------

// No core may hold a line unique while the LLC holds it
task watch_unique_beside_llc(line_t line, int cycles);
  repeat (cycles) begin
    @(posedge env.vif.clk);
    if (env.arrays.llt_way(line) >= 0)
      for (int n = 0; n < VH_CORE_N; n++)
      if (is_unique(nd[n].state(line)))
        env.fail($sformatf(
                 "core %0d holds line %h %s while the LLC holds it%s",
                 n,
                 line,
                 st_name(
                     nd[n].state(line)
                 ),
                 env.arrays.llc_dirty(
                     line
                 ) ? " dirty" : ""
                 ));
  end
endtask

// Reads of a victim line whose write failed, sent at offsets after its B response while
// full I/O writes hold every other write-queue slot, so that the restore pass, which may
// need a slot for a victim of its own, is replayed until they finish. Other lines of the
// set are read and written back meanwhile. Each read may be held behind the write (UD) or
// find the restored LLC line (SC), never a clean unique grant.
task t_berr_restore_replay_uc();
  int set = 981;
  int next = 0;
  int rounds = 32;
  vh_tb_txn writes[$];
  int uc = 0;
  int held = 0;
  line_t v;
  vh_tb_txn t;
  vh_tb_txn others[$];
  start();
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;
  foreach (nd[n]) nd[n].l2_ways = 1000;
  for (int k = 0; k < 200; k++) env.mem.berr[env.line_at(set, 30+k)] = 1;
  for (int r = 0; r < rounds; r++) begin
    int offset = 2 + 6 * (r / 2);
    int reader = 20 + r % 4;
    bit unique_read = r % 2;
    longint due = -1;
    line_t wb[2];
    t = null;

    // Dirty lines of the set to write back around the B response
    for (int k = 0; k < 2; k++) begin
      wb[k] = env.line_at(set, 300 + 2 * r + k);
      own_dirty(28 + k, wb[k]);
    end
    env.mem.berr_budget = 1;
    while (env.mem.berr_budget != 0) begin
      line_t l = env.line_at(set, 30 + next);
      own_dirty(next % 8, l);
      writeback(next % 8, l, WB_DIRTY);
      next++;
      expect_that(next < 200, "no LLC victim after 200 dirty lines in one set");
    end
    v = env.mem.berr_pending;
    env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
    foreach (env.mem.bq[i])
    if (env.mem.bq[i].line == v && env.mem.bq[i].err) due = env.mem.bq[i].due;
    expect_that(due > env.now + 20, $sformatf(
                "round %0d: B response of the failed write due at %0d, now %0d", r, due, env.now));

    // The write queue full from well before the B response until well after it
    while (env.now < due - 150) @(posedge env.vif.clk);
    writes.delete();
    for (int k = 0; k < VH_AXI_WR_N - 1; k++)
    writes.push_back(full_write(32 + k % 8, env.line_at(500 + k, 60 + r)));

    // Hits on eight other lines of the set, one per cycle just ahead of the read, and two
    // writebacks
    others.delete();
    while (env.now < due + offset - 6) @(posedge env.vif.clk);
    for (int k = 0; k < 2; k++)
    if (nd[28+k].state(wb[k]) != VH_ST_I && !nd[28+k].busy(wb[k]))
      others.push_back(nd[28+k].evict_line(wb[k], WB_DIRTY));
    for (int k = 0; k < 8; k++) begin
      line_t o = env.line_at(set, 30 + next - 2 - k);
      int n = (k < 4) ? 24 + k : 12 + k;
      if (o != v && nd[n].state(o) == VH_ST_I && !nd[n].busy(o))
        others.push_back(nd[n].read_shared(o));
      if (env.now == due + offset) begin
        t = unique_read ? nd[reader].read_unique(v) : nd[reader].read_shared(v);
        t.allow_ud = 1;
      end
      @(posedge env.vif.clk);
    end
    while (env.now < due + offset) @(posedge env.vif.clk);
    if (t == null) begin
      t = unique_read ? nd[reader].read_unique(v) : nd[reader].read_shared(v);
      t.allow_ud = 1;
    end
    env.wait_done(t);
    if (t.resp == VH_ST_UC) uc++;
    if (t.resp == VH_ST_UD) held++;
    expect_that(t.psn == 8'hff, $sformatf(
                "round %0d: read of line %h behind a failed write has poison %b", r, v, t.psn));
    if (unique_read)
      expect_grant(t, VH_ST_UD, $sformatf("round %0d: ReadUnique of a line whose write failed", r));
    else
      expect_that(
          t.resp == VH_ST_UD || t.resp == VH_ST_SC, $sformatf(
          "round %0d: ReadShared of line %h whose write failed granted %s", r, v, st_name(t.resp)));
    watch_unique_beside_llc(v, 300);
    env.wait_all(writes);
    foreach (writes[k]) env.chk.home_end(writes[k].line, writes[k].wdata, '0, writes[k].t_issue);
    env.wait_all(others);
    foreach (others[k])
    if (others[k].opc == VH_REQ_RD_SHARED && nd[others[k].node].state(others[k].line) != VH_ST_I)
      writeback(others[k].node, others[k].line, WB_EVICT);
    writeback(reader, v, WB_EVICT);
    settle();
  end
  $display("berr_restore_replay_uc: %0d rounds, %0d reads held (UD), %0d granted UC", rounds, held,
           uc);
  expect_count(VH_EV_AXI_BERR, rounds, "victim writes with B errors");
  env.mem.berr.delete();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  env.finish();
endtask

// QoS aging
// ---------------------------------------------------------------------------

// QOS_AGING written 0 keeps 1, and every class is then served while class 3 alone would
// take every grant
task t_qos_aging_zero_load();
  bit [31:0] v;
  bit err;
  int depth[4] = '{6, 6, 6, 12};
  int issued = 0;
  int first[$];
  int bound = 20000;
  longint start_at;
  bit waiting;
  start();
  env.apb_write_resp(VH_REG_QOS_AGING, 32'h0, 4'hf, v, err);
  expect_that(!err, "write of 0 to QOS_AGING returned PSLVERR");
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.mem.rd_lat_min = 300;
  env.mem.rd_lat_max = 600;
  foreach (nd[n]) begin
    nd[n].qos = 2'(n % 4);
    nd[n].l2_ways = 1000;
  end
  load.delete();

  // The first six requests of every node below class 3 must finish while the load runs
  start_at = env.now;
  do begin
    for (int n = 0; n < VH_RQ_N; n++)
    while (nd[n].outstanding() < depth[n%4]) begin
      line_t l = env.line_at(issued % 1024, 200 + issued / 1024);
      vh_tb_txn t;
      if (n < VH_CORE_N) t = nd[n].read_shared(l);
      else t = nd[n].read_nosnp(addr_of(l), VH_SIZE_LINE);
      if (n % 4 != 3 && env.now == start_at) first.push_back(load.size());
      load.push_back(t);
      issued++;
    end
    @(posedge env.vif.clk);
    waiting = 0;
    foreach (first[i]) if (!load[first[i]].done) waiting = 1;
  end while (waiting && env.now - start_at < bound);

  foreach (first[i])
    expect_that(load[first[i]].done, $sformatf(
                "%s in class %0d not done %0d cycles after it was issued under class 3 load%s",
                load[first[i]].describe(),
                load[first[i]].qos,
                bound,
                load[first[i]].wait_grant ? ", still waiting for a grant" : ""
                ));
  report_classes("QOS_AGING 0");
  expect_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING after a write of 0");
  env.wait_all(load);
  foreach (nd[n])
    expect_that(
        nd[n].grant_count == nd[n].retry_count, $sformatf(
        "node %0d got %0d RetryAck and %0d PCrdGrant", n, nd[n].retry_count, nd[n].grant_count));
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  settle();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  env.finish();
endtask

// LLC data errors seen by demand reads
// ---------------------------------------------------------------------------

// A demand read of a dirty LLC line with an uncorrectable chunk gets it poisoned, and the
// chunk is rewritten poisoned with good check bits, so a second read counts nothing more
task t_llc_dirty_ue_demand();
  line_t x = env.line_at(984, 40);
  int way;
  int set;
  lpsn_t p;
  vh_tb_txn t;
  start();
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  way = env.arrays.llt_way(x);
  set = env.arrays.set_of(x);
  expect_that(way >= 0, "backdoor: written-back line not found in the LLC tags");
  env.arrays.lld_flip(set, way, 1, 1, 9);
  env.arrays.lld_flip(set, way, 1, 1, 10);
  clear_log();

  // Chunk 1 of beat 1 is chunk 5 of the line
  p = env.chk.current_psn(x) | 8'h20;
  env.chk.home_end(x, env.chk.current(x), p, env.now);
  t = nd[1].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == p, $sformatf("read of a dirty line with a bad chunk has poison %b", t.psn));
  settle();
  expect_count(VH_EV_LLD_UE, 1, "dirty LLC line with an uncorrectable chunk");
  expect_log(VH_EV_LLD_UE, 32'(set) << 11, {4'(way), 1'b0, 1'b1, 2'd1, 8'h0}, 16'hf700,
             "dirty LLC line with an uncorrectable chunk");
  expect_that(env.arrays.llt_way(x) == way && env.arrays.llc_dirty(x),
              "dirty LLC line with an uncorrectable chunk not kept dirty in its way");
  expect_that(env.arrays.lld_chunk(set, way, 1, 1) [LLD_POISON_BIT],
              "uncorrectable chunk not rewritten poisoned after a demand read");

  read_expect(2, x, VH_ST_SC, env.home_id, "second read of the rewritten line");
  expect_count(VH_EV_LLD_UE, 1, "second read of the rewritten line");
  expect_count(VH_EV_LLD_CE, 0, "second read of the rewritten line");
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  expect_that(env.mem.psn.exists(x) && env.mem.psn[x] == p, "poisoned chunk did not reach memory");
  env.finish();
endtask

// A clean LLC line with an uncorrectable chunk, found by the scrubber while a ReadUnique of
// it waits for a slow SnpResp and then reads the same chunk. The error is counted and
// logged once. Each round starts from reset, so the walk reaches the set at the same cycle
// after enable, and the read is sent at a different offset from that cycle.
task t_llc_clean_ue_once();
  int set = 2;
  int found_at = -1;
  int both = 0;
  line_t x = env.line_at(set, 40);
  for (int round = 0; round < 14; round++) begin
    int offset = (round == 0) ? 0 : -30 + 4 * (round - 1);
    int way;
    int ue;
    int logged;
    bit [31:0] hits0;
    bit [31:0] hits1;
    bit [31:0] v;
    longint enabled_at;
    longint ue_at = -1;
    longint deadline;
    bit reached;
    string note;
    vh_tb_txn t;
    start();
    own_clean(0, x);
    writeback(0, x, WB_CLEAN);
    read_expect(1, x, VH_ST_SC, env.home_id, "sharer setup from the LLC");
    settle();
    way = env.arrays.llt_way(x);
    expect_that(way >= 0, "backdoor: written-back line not found in the LLC tags");
    env.arrays.lld_flip(set, way, 0, 2, 3);
    env.arrays.lld_flip(set, way, 0, 2, 4);
    nd[1].snp_delay_min = 300;
    nd[1].snp_delay_max = 300;
    clear_log();
    env.reg_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_LLC_HIT), hits0);
    env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
    enabled_at = env.now;

    // Round 0 finds the cycle at which the scrubber counts the error
    t = null;
    deadline = env.now + 2000;
    while (env.now < deadline && (round == 0 ? ue_at < 0 : (t == null || !t.done))) begin
      if (round > 0 && t == null && env.now >= enabled_at + found_at + offset)
        t = nd[5].read_unique(x);
      if (ue_at < 0) begin
        env.reg_read(env.err_cnt_addr(VH_EV_LLD_UE), v);
        if (v != 0) ue_at = env.now;
      end else @(posedge env.vif.clk);
    end
    expect_that(ue_at >= 0, $sformatf("round %0d: uncorrectable chunk never counted", round));
    if (round == 0) begin
      found_at = int'(ue_at - enabled_at);
      $display("llc_clean_ue_once: the scrubber counts the error %0d cycles after enable",
               found_at);
    end else expect_that(t != null && t.done, $sformatf("round %0d: ReadUnique not done", round));
    env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
    settle();
    env.reg_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_LLC_HIT), hits1);
    read_count(VH_EV_LLD_UE, ue);
    log_entries(VH_EV_LLD_UE, logged);

    // Counted before the read passed the directory, and the read still hit the line
    // The read's own data access waits for the slow SnpResp, so a count at the scrubber's
    // cycle is the scrubber's, and a hit at the directory means the read reached it too
    reached = round > 0 && hits1 != hits0 && ue_at <= enabled_at + found_at + 8;
    if (reached) both++;
    note = reached ? ", both saw the chunk" : "";
    expect_that(ue == 1 && logged == 1, $sformatf(
                "round %0d (read %0d cycles from the scrubber's count%s): LLD_UE counted %0d, logged %0d",
                round,
                offset,
                note,
                ue,
                logged
                ));
    nd[1].snp_delay_min = 0;
    nd[1].snp_delay_max = 4;
  end
  $display("llc_clean_ue_once: %0d rounds had the scrubber count the chunk before the read hit it",
           both);
  expect_that(both > 0, "no round had the scrubber and the read both reach the bad chunk");
  env.finish();
endtask

// Data from a node other than the one the transaction expects
// ---------------------------------------------------------------------------

// WrData of a writeback from another core, then the writer's own
task t_stray_wrong_node_wb();
  line_t x = env.line_at(986, 40);
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  start();
  own_dirty(1, x);
  d = nd[1].lines[x].data;
  p = nd[1].lines[x].psn;
  clear_log();
  t = nd[1].evict_line(x, WB_DIRTY);
  t.no_data = 1;
  env.wait_done(t);
  send_dat_line(2, VH_DAT_WR_DATA, t.htid, ~d, '0);
  env.cycles(30);
  send_dat_line(1, VH_DAT_WR_DATA, t.htid, d, p);
  settle();
  read_expect(3, x, VH_ST_SC, env.home_id, "read after a writeback with stray data");
  expect_count(VH_EV_DAT_STRAY, 2, "writeback data from another core");
  expect_stray_log(2, VH_DAT_WR_DATA, t.htid, "writeback data from another core");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "writeback data from another core");
  env.finish();
endtask

// WrData of an I/O write from another I/O agent, then the writer's own
task t_stray_wrong_node_io();
  line_t y = env.line_at(987, 40);
  vh_tb_txn t;
  start();
  clear_log();
  t = start_home_write(32, y, 0, VH_SIZE_LINE);
  t.no_data = 1;
  while (!t.got_dbid) @(posedge env.vif.clk);
  send_dat_line(33, VH_DAT_WR_DATA, t.htid, ~t.wdata, '0);
  env.cycles(30);
  send_dat_line(32, VH_DAT_WR_DATA, t.htid, t.wdata, '0);
  settle();
  read_expect(3, y, -1, -1, "read after an I/O write with stray data");
  expect_count(VH_EV_DAT_STRAY, 2, "I/O write data from another agent");
  expect_stray_log(33, VH_DAT_WR_DATA, t.htid, "I/O write data from another agent");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "I/O write data from another agent");
  env.finish();
endtask

// An atomic's operand from another agent, then the requester's own
task t_stray_wrong_node_amo();
  line_t z = env.line_at(988, 40);
  ldata_t operand = '0;
  ldata_t wrong = '0;
  lbe_t be = '0;
  vh_tb_txn a;
  start();
  own_dirty(4, z);
  writeback(4, z, WB_DIRTY);
  settle();
  clear_log();
  operand[63:0] = 64'd7;
  wrong[63:0]   = 64'h0100_0000_0000_0000;
  for (int i = 0; i < 8; i++) be[i] = 1;
  env.chk.home_begin(z);
  a = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(z) | 48'd16, 3'd3, operand[63:0], 64'd0);
  a.no_data = 1;
  a.home_write = 1;
  while (!a.got_dbid) @(posedge env.vif.clk);
  send_dat_beat(35, VH_DAT_WR_DATA, a.htid, 1'b0, wrong[255:0], be[31:0], 4'h0);
  env.cycles(30);
  send_dat_beat(34, VH_DAT_WR_DATA, a.htid, 1'b0, operand[255:0], be[31:0], 4'h0);
  env.wait_done(a);
  settle();
  read_expect(5, z, -1, -1, "read after an atomic with a stray operand");
  expect_count(VH_EV_DAT_STRAY, 1, "atomic operand from another agent");
  expect_stray_log(35, VH_DAT_WR_DATA, a.htid, "atomic operand from another agent");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "atomic operand from another agent");
  env.finish();
endtask

// SnpData from a core that was not snooped, ahead of the owner's: for a ReadNoSnp, whose
// data is returned, and for a partial I/O write, whose line is written
task t_stray_wrong_node_snp();
  line_t x = env.line_at(989, 40);
  line_t y = env.line_at(990, 40);
  ldata_t junk;
  vh_tb_txn r;
  vh_tb_txn w;
  snp_t s;
  bit [8:0] htids[2];
  start();
  for (int i = 0; i < 16; i++) junk[i*32+:32] = 32'(env.rng.next());
  own_dirty(0, x);
  own_dirty(0, y);
  settle();
  nd[0].snp_delay_min = 150;
  nd[0].snp_delay_max = 150;
  clear_log();

  r = nd[32].read_nosnp(addr_of(x), VH_SIZE_LINE);
  while (nd[0].snpq.size() == 0) @(posedge env.vif.clk);
  s = nd[0].snpq[0];
  htids[0] = s.htid;
  send_dat_line(3, VH_DAT_SNP_DATA, s.htid, junk, '0);
  env.wait_done(r);
  expect_that(r.data == nd[0].lines[x].data, "ReadNoSnp returned data other than the owner's");

  w = start_home_write(33, y, 8, 3'd3);
  while (nd[0].snpq.size() == 0) @(posedge env.vif.clk);
  s = nd[0].snpq[0];
  htids[1] = s.htid;
  send_dat_line(4, VH_DAT_SNP_DATA, s.htid, junk, '0);
  settle();
  nd[0].snp_delay_min = 0;
  nd[0].snp_delay_max = 4;

  read_expect(5, x, -1, -1, "read after a ReadNoSnp with stray snoop data");
  read_expect(6, y, -1, -1, "read after a partial write with stray snoop data");
  expect_count(VH_EV_DAT_STRAY, 4, "SnpData from cores that were not snooped");
  expect_stray_log(3, VH_DAT_SNP_DATA, htids[0], "SnpData from a core that was not snooped");
  expect_stray_log(4, VH_DAT_SNP_DATA, htids[1], "SnpData from a core that was not snooped");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "SnpData from cores that were not snooped");
  env.finish();
endtask

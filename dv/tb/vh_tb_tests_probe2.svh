// Failed writes beside clean owners, timeouts of held reads, ECC on LLC hits and exclusive
// monitors, included in vh_tb_tests

// Snoops to core n wait until the test serves or drops them
function void hold_snoops(int n);
  nd[n].snp_delay_min = 1_000_000;
  nd[n].snp_delay_max = 1_000_000;
endfunction

function void free_snoops(int n);
  nd[n].snp_delay_min = 0;
  nd[n].snp_delay_max = 4;
  foreach (nd[n].snp_due[i]) nd[n].snp_due[i] = env.now;
endfunction

task wait_snoop_held(int n, output snp_t s);
  longint limit = env.now + 2000;
  while (nd[n].snpq.size() == 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[n].snpq.size() > 0, $sformatf("no snoop reached core %0d", n));
  if (nd[n].snpq.size() > 0) s = nd[n].snpq[0];
endtask

task wait_state(int n, line_t line, bit [2:0] st, string what);
  longint limit = env.now + 1000;
  while (nd[n].state(line) != st && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[n].state(line) == st, $sformatf(
              "%s: core %0d holds line %h in %s, expected %s",
              what,
              n,
              line,
              st_name(
                  nd[n].state(line)
              ),
              st_name(
                  st
              )
              ));
endtask

// A core in UC or UD beside a valid LLC copy of its line breaks the LLC rule
function void expect_no_llc_beside(int n, line_t line, string what);
  bit [2:0] st = nd[n].state(line);
  expect_that(!((st == VH_ST_UC || st == VH_ST_UD) && env.arrays.llt_way(line) >= 0), $sformatf(
              "%s: core %0d holds line %h %s while the LLC holds it%s",
              what,
              n,
              line,
              st_name(
                  st
              ),
              env.arrays.llc_dirty(
                  line
              ) ? " dirty" : ""
              ));
endfunction

// CleanShared write failure against the owner's writeback
// ---------------------------------------------------------------------------

// Core 0 holds the line M, an I/O CleanShared takes the data home and leaves core 0 in UC,
// and the memory write fails. Core 0 writes its clean copy back before the B error (odd
// seed WriteBackClean, even seed Evict), right away or a few cycles before the B response.
// The recall snoop finds the writeback pending, so core 0 stays a sharer and the failed line
// goes back into the LLC. Later reads must see poison or core 0's data.
task clean_shared_write_round(line_t x, int kind, bit late);
  ldata_t d;
  longint due;
  int errors = env.mem.berr_seen;
  vh_tb_txn t;
  vh_tb_txn w;
  string what;
  if (kind == WB_CLEAN) what = "WriteBackClean";
  else what = "Evict";
  if (late) what = {what, " just before the B error"};
  else what = {what, " right after the snoop"};
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();

  env.mem.berr[x] = 1;
  env.mem.berr_budget = 1;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  wait_state(0, x, VH_ST_UC, what);
  if (late) begin
    while (b_due(x) < 0 && env.now < t.t_issue + 1000) @(posedge env.vif.clk);
    due = b_due(x);
    expect_that(due > env.now + 10, $sformatf("%s: B error due at %0d, now %0d", what, due, env.now
                ));
    while (env.now < due - 5) @(posedge env.vif.clk);
  end
  expect_that(env.mem.berr_seen == errors, $sformatf("%s: B error came before the writeback", what
              ));
  w = nd[0].evict_line(x, kind);
  env.wait_done(t);
  env.wait_done(w);
  expect_that(
      t.err == VH_ERR_DERR, $sformatf(
      "%s: CleanShared whose memory write failed completes with err %0d, expected DERR", what, t.err
      ));
  settle();
  env.cycles(200);

  read_poison_or(21, x, d, 0, {what, ", ReadShared"});
  settle();
  read_poison_or(33, x, d, 1, {what, ", ReadNoSnp"});
  settle();
  env.mem.berr.delete();
endtask

task t_berr_clean_shared_write();
  int seed = 1;
  int kind;
  void'($value$plusargs("seed=%d", seed));
  kind = (seed % 2) ? WB_CLEAN : WB_EVICT;
  start();
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;
  clean_shared_write_round(env.line_at(712, 44), kind, 0);
  clean_shared_write_round(env.line_at(713, 44), kind, 1);
  expect_count(VH_EV_AXI_BERR, 2, "CleanShared writes with a B error");
  restore_memory_latency();
  env.finish();
endtask

// CleanShared recall not answered
// ---------------------------------------------------------------------------

// As above, but core 0 keeps its clean copy through the SnpUnique that takes the line back
// after the B error: it never answers (odd seed) or answers UC (even seed). The Comp carries
// DERR, core 0 stays listed as a sharer only, and the restore puts the failed line into the
// LLC dirty with every chunk poisoned. Reads from other cores are then served from the LLC
// without snooping core 0, and a ReadUnique snoops it as a sharer.
task t_clean_shared_silent_recall();
  silent_recall(0);
endtask

// The same, but core 0 writes its copy back clean, which leaves the LLC line as it was, and
// more dirty lines of the set then push the failed line out to memory. Every read must still
// see it poisoned.
task t_clean_shared_recall_evicted();
  silent_recall(1);
endtask

task silent_recall(bit push_out);
  line_t x = env.line_at(714, 44);
  int seed = 1;
  int recalls;
  bit silent;
  ldata_t d;
  snp_t s;
  vh_tb_txn t;
  vh_tb_txn r;
  int timeouts;
  void'($value$plusargs("seed=%d", seed));
  silent = seed % 2;
  start();
  env.chk.llc_holder = 1;
  // Memory answers well inside the tracker timeout of 385 to 512 cycles
  set_timeout(128, 4);
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();

  env.mem.wr_lat_min = 150;
  env.mem.wr_lat_max = 150;
  env.mem.berr[x] = 1;
  env.mem.berr_budget = 1;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  wait_state(0, x, VH_ST_UC, "SnpCleanShared");
  hold_snoops(0);
  wait_snoop_held(0, s);
  expect_that(s.opc == VH_SNP_UNIQUE && s.line == x, $sformatf(
              "recall after the B error: core 0 got snoop %0d for line %h, expected SnpUnique",
              s.opc,
              s.line
              ));
  expect_that(env.mem.berr_seen == 1, "recall snoop sent before the B error");

  // Core 0 answers UC and keeps the line, or never answers
  if (!silent) begin
    void'(nd[0].snpq.pop_front());
    void'(nd[0].snp_due.pop_front());
    nd[0].keep_next = 1;
    nd[0].serve_snoop(s);
  end
  env.wait_done(t);
  if (silent) begin
    nd[0].snpq.delete();
    nd[0].snp_due.delete();
    // Listed as a sharer only once the timeout ends the recall
    nd[0].set_line_state(x, VH_ST_SC);
  end
  free_snoops(0);
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write failed completes with err %0d, expected DERR", t.err));
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  expect_that(timeouts == (silent ? 1 : 0), $sformatf(
              "%0d tracker timeouts, expected %0d", timeouts, silent ? 1 : 0));
  expect_that(
      nd[0].state(x) == VH_ST_SC, $sformatf(
      "core 0 holds line %h %s after keeping it through the recall", x, st_name(nd[0].state(x))));
  wait_restored(
      x, silent ? "restore after the unanswered recall" : "restore after the recall answered UC");

  // Served from the LLC, core 0 being a sharer only
  recalls = nd[0].snp_seen[VH_SNP_UNIQUE];
  read_poisoned(21, x, 0, "ReadShared after the recall", r);
  expect_grant(r, VH_ST_SC, "ReadShared of the restored line");
  expect_src(r, int'(env.home_id), "ReadShared of the restored line");
  settle();
  read_poisoned(33, x, 1, "ReadNoSnp after the recall", r);
  settle();

  if (!push_out) begin
    // A ReadUnique invalidates core 0 as a sharer and takes the dirty LLC line as UD
    r = nd[1].read_unique(x);
    env.wait_done(r);
    expect_grant(r, VH_ST_UD, "ReadUnique of the restored line");
    expect_that(r.psn == 8'hff, $sformatf("ReadUnique of the restored line has poison %b", r.psn));
    expect_that(nd[0].snp_seen[VH_SNP_UNIQUE] == recalls + 1, $sformatf(
                "core 0 saw %0d SnpUnique for the ReadUnique, expected 1",
                nd[0].snp_seen[VH_SNP_UNIQUE] - recalls
                ));
    expect_that(nd[0].state(x) == VH_ST_I, $sformatf(
                "core 0 holds line %h %s after the ReadUnique", x, st_name(nd[0].state(x))));
    nd[1].write_local(x);
    writeback(1, x, WB_DIRTY);
    settle();
    r = nd[34].read_nosnp(addr_of(x), VH_SIZE_LINE);
    env.wait_done(r);
    expect_that(r.psn == env.chk.current_psn(x), $sformatf(
                "ReadNoSnp after the new owner's writeback has poison %b, expected %b",
                r.psn,
                env.chk.current_psn(
                    x
                )
                ));
  end else begin
    // Core 0 drops its copy, and the dirty poisoned line leaves the LLC for memory
    writeback(0, x, WB_CLEAN);
    settle();
    expect_that(nd[0].snp_seen[VH_SNP_UNIQUE] == recalls, $sformatf(
                "core 0 was snooped %0d times by reads served from the LLC",
                nd[0].snp_seen[VH_SNP_UNIQUE] - recalls
                ));
    read_poisoned(22, x, 0, "ReadShared after the sharer's clean writeback", r);
    settle();
    nd[21].silent_drop(x);
    nd[22].silent_drop(x);
    for (int k = 0; k < 3 * VH_WAY_N && env.arrays.llt_way(x) >= 0; k++) begin
      line_t l = env.line_at(714, 60 + k);
      own_dirty(1 + k % 8, l);
      writeback(1 + k % 8, l, WB_DIRTY);
      settle();
    end
    expect_that(env.arrays.llt_way(x) < 0, $sformatf("line %h still in the full LLC set", x));
    read_poisoned(23, x, 0, "ReadShared after the line left the LLC", r);
    settle();
    read_poisoned(34, x, 1, "ReadNoSnp after the line left the LLC", r);
  end
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// CleanShared of a dirty LLC line whose write fails
// ---------------------------------------------------------------------------

// With no owner the CleanShared writes the dirty LLC line to memory and marks it clean. When
// that write fails, memory is older than the line, so the line must go back into the LLC
// dirty and poisoned, and a later eviction of it must write it again. With an even seed a
// ReadShared follows right behind the CleanShared and waits on the line.
task t_berr_clean_shared_llc();
  line_t x = env.line_at(716, 44);
  int seed = 1;
  ldata_t d;
  vh_tb_txn t;
  vh_tb_txn r;
  vh_tb_txn fill[$];
  void'($value$plusargs("seed=%d", seed));
  start();
  env.chk.llc_holder = 1;
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  d = env.chk.current(x);
  expect_that(env.arrays.llc_dirty(x), $sformatf("line %h not dirty in the LLC", x));

  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;
  env.mem.berr[x] = 1;
  env.mem.berr_budget = 1;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  if (seed % 2 == 0) begin
    env.cycles(2);
    env.chk.home_begin(x);
    r = nd[20].read_shared(x);
    r.allow_ud = 1;
  end
  env.wait_done(t);
  expect_that(env.mem.berr_seen == 1, "CleanShared completed before the B error of its write");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared of a dirty LLC line whose write failed completes with err %0d", t.err));
  if (r != null) begin
    bit bad = 0;
    env.wait_done(r);
    for (int c = 0; c < 8; c++) if (!r.psn[c] && r.data[c*64+:64] != d[c*64+:64]) bad = 1;
    expect_that(!bad, $sformatf(
                "ReadShared behind the failed CleanShared: psn %b and other data unpoisoned", r.psn
                ));
    env.chk.home_end(x, d, r.psn, r.t_issue);
    if (nd[20].state(x) != VH_ST_I) nd[20].silent_drop(x);
  end
  settle();
  env.cycles(200);
  env.mem.berr.delete();
  restore_memory_latency();
  expect_that(env.arrays.llt_way(x) < 0 || env.arrays.llc_dirty(x), $sformatf(
              "line %h left clean in the LLC after its memory write failed", x));

  read_poison_or(33, x, d, 1, "ReadNoSnp after the failed CleanShared");
  settle();

  // More dirty lines of the set push the line out of the LLC
  for (int k = 0; k < 3 * VH_WAY_N && env.arrays.llt_way(x) >= 0; k++) begin
    line_t l = env.line_at(716, 60 + k);
    own_dirty(k % 8, l);
    writeback(k % 8, l, WB_DIRTY);
    settle();
  end
  expect_that(env.arrays.llt_way(x) < 0, $sformatf("line %h still in the full LLC set", x));
  read_poison_or(22, x, d, 0, "ReadShared after the line left the LLC");
  settle();
  read_poison_or(34, x, d, 1, "ReadNoSnp after the line left the LLC");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  env.finish();
endtask

// Held read closed by the tracker timeout
// ---------------------------------------------------------------------------

// A victim write fails with a 300-cycle B response, and a read of the line is sent from 0 to
// 60 cycles before the B response, with a tracker timeout of 17 to 32 cycles. The read is
// held behind the write, so the timeout falls before the B error, between it and the data,
// or not at all. Every other round also keeps the DAT credits busy, so that the beats wait
// in the slice. The requester must get each beat once with one resp value, every chunk
// poisoned, and a grant that leaves no clean unique copy beside the failed write. A UC copy
// is dropped silently, and the next read must still see poison.
task t_cmp_timeout_dirty_stream();
  int seed = 1;
  int rounds = 21;
  int uc = 0;
  int timeouts;
  void'($value$plusargs("seed=%d", seed));
  start();
  env.watchdog = env.watchdog + 400000;
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;
  for (int round = 0; round < rounds; round++) begin
    int set = 900 + round;
    int early = 3 * round + seed - 1;
    int reader = 20 + round % 8;
    bit busy_dat = round % 2;
    bit exclusive = (round / 2) % 2;
    line_t v;
    longint due;
    vh_tb_txn t;
    vh_tb_txn r;
    vh_tb_txn filler[$];
    string what;

    filler.delete();
    fill_llc_set(set, 30);
    for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(set, 30+k)] = 1;
    failed_victim(set, 30 + VH_WAY_N, v);
    due = b_due(v);
    if (exclusive) what = "ReadUnique";
    else what = "ReadShared";
    what = $sformatf("round %0d (%s %0d cycles before the B error", round, what, early);
    if (busy_dat) what = {what, ", DAT credits busy)"};
    else what = {what, ")"};
    set_timeout(16, 2);
    expect_that(due > env.now + early + 20, $sformatf(
                "%s: B error due at %0d, now %0d", what, due, env.now));

    if (busy_dat) begin
      while (env.now < due - early - 12) @(posedge env.vif.clk);
      env.mesh.hold_until[OUT_DAT] = env.now + early + 80;
      for (int k = 0; k <= VH_WAY_N && filler.size() < 8; k++) begin
        line_t l = env.line_at(set, 30 + k);
        if (l == v || env.arrays.llt_way(l) < 0) continue;
        r = nd[32+filler.size()].read_nosnp(addr_of(l), VH_SIZE_LINE);
        r.timeout_ok = 1;
        filler.push_back(r);
      end
    end
    while (env.now < due - early) @(posedge env.vif.clk);
    t = exclusive ? nd[reader].read_unique(v) : nd[reader].read_shared(v);
    t.timeout_ok = 1;
    t.allow_ud = 1;
    env.wait_done(t);
    env.wait_all(filler);
    $display("cmp_timeout_dirty_stream: %s granted %s psn %b, %s", what, st_name(t.resp), t.psn,
             t.data == '0 ? "zero data" : "written data");
    expect_that(t.psn == 8'hff, $sformatf("%s: read of the failed line has poison %b", what, t.psn
                ));
    set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
    while (env.mem.berr_seen < round + 1) @(posedge env.vif.clk);
    env.cycles(100);
    expect_no_llc_beside(reader, v, what);

    // A clean unique copy is dropped silently, a dirty one written back
    if (nd[reader].state(v) == VH_ST_UC) begin
      uc++;
      nd[reader].silent_drop(v);
    end else if (nd[reader].state(v) != VH_ST_I && !nd[reader].busy(v))
      writeback(reader, v, WB_DIRTY);
    settle();
    r = nd[28+round%4].read_shared(v);
    r.allow_ud = 1;
    env.wait_done(r);
    expect_that(r.psn == 8'hff, $sformatf(
                "%s: later read of the failed line has poison %b", what, r.psn));

    // Checked last, so that a run with +noref shows what a UC grant leads to
    expect_that(
        t.resp == VH_ST_UD || (!exclusive && t.resp == VH_ST_SC), $sformatf(
        "%s: read granted %s while the failed write was in the write queue", what, st_name(t.resp)
        ));
    env.mem.berr.delete();
    settle();
  end
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  $display("cmp_timeout_dirty_stream: %0d rounds, %0d tracker timeouts, %0d UC grants", rounds,
           timeouts, uc);
  expect_that(timeouts > 0, "no read of the sweep timed out");
  restore_memory_latency();
  env.finish();
endtask

// LLC hit with correctable errors
// ---------------------------------------------------------------------------

// The LLC-hit latency target holds with a single-bit error in the tag word of the hit way
// and in one chunk of the line. Each error is corrected, written back and counted, and the
// data reaches the requester unchanged.
task t_lat_llc_hit_ecc();
  longint worst = 0;
  int lines = 8;
  int llt_ce;
  start();
  clear_log();
  for (int k = 0; k < lines; k++) begin
    line_t x = env.line_at(1000 + k, 13);
    int set = 1000 + k;
    int way;
    int beat = k % 2;
    int chunk = (k / 2) % 4;
    bit [LLT_FIELD_W-1:0] tag_good;
    bit [VH_CHUNK_CW-1:0] chunk_good;
    vh_tb_txn t;
    longint lat;
    int prior;
    own_dirty(0, x);
    writeback(0, x, WB_DIRTY);
    settle();
    way = env.arrays.llt_way(x);
    expect_that(way >= 0, $sformatf("line %h not in the LLC", x));
    if (way < 0) continue;
    tag_good   = env.arrays.llt_field(set, way);
    chunk_good = env.arrays.lld_chunk(set, way, beat, chunk);
    env.arrays.llt_flip(set, way, (3 * k) % 27);
    env.arrays.lld_flip(set, way, beat, chunk, (7 * k + 5) % 64);
    env.cycles(50);
    prior = rd_count(x);
    t = nd[1+k].read_shared(x);
    env.wait_done(t);
    expect_grant(t, VH_ST_SC, "LLC-hit read with correctable errors");
    expect_src(t, env.home_id, "LLC-hit read with correctable errors");
    expect_that(rd_count(x) == prior, "LLC-hit read with correctable errors went to memory");
    expect_that(t.psn == 0, $sformatf("LLC-hit read with correctable errors has poison %b", t.psn));
    lat = t.t_first_data - env.req_time[(1+k)*256+int'(t.txnid)];
    env.note($sformatf("LLC-hit latency with correctable errors %0d", lat));
    if (lat > worst) worst = lat;
    env.cycles(50);
    expect_that(env.arrays.llt_field(set, way) == tag_good, $sformatf(
                "LLC tag of set %0d way %0d not written back corrected", set, way));
    expect_that(env.arrays.lld_chunk(set, way, beat, chunk) == chunk_good, $sformatf(
                "LLC data of set %0d way %0d beat %0d chunk %0d not written back corrected",
                set,
                way,
                beat,
                chunk
                ));
  end
  $display("FIGURE llc_hit_latency_ecc %0d cycles target <= 14", worst);
  expect_that(worst <= 14, $sformatf(
              "LLC-hit latency with correctable errors %0d cycles over the target of 14", worst));
  expect_count(VH_EV_LLD_CE, lines, "LLC data correctable errors, one bad beat per line");
  read_count(VH_EV_LLT_CE, llt_ce);
  expect_that(llt_ce == lines, $sformatf(
              "ERR_CNT[LLT_CE] is %0d for %0d tag words with one error each", llt_ce, lines));
  expect_count(VH_EV_LLD_UE, 0, "LLC data with single-bit errors");
  expect_count(VH_EV_LLT_UE, 0, "LLC tags with single-bit errors");
  expect_count(VH_EV_UNCONTAINED, 0, "single-bit errors");
  env.finish();
endtask

// Exclusive monitors
// ---------------------------------------------------------------------------

// Cores 0 to 15 each load one line of a full SF set exclusively, with a second core sharing
// it under an even seed. A miss in the set back-invalidates one of them, whose core is slow to
// answer, and every core sends its ExclStore while the back-invalidation runs. A
// back-invalidation does not clear a monitor, so every ExclStore succeeds, the victim's as
// a ReadUnique with CompData EXOK once the back-invalidation has finished.
task t_bi_victim_while_excl();
  int set = 730;
  int seed = 1;
  int victim = -1;
  int seen[16];
  bit shared;
  line_t held[16];
  vh_tb_txn t;
  vh_tb_txn miss;
  vh_tb_txn st[16];
  longint limit;
  void'($value$plusargs("seed=%d", seed));
  shared = (seed % 2 == 0);
  start();
  for (int i = 0; i < 16; i++) begin
    held[i] = env.line_at(set, 20 + i);
    t = nd[i].request(VH_REQ_EXCL_LOAD, addr_of(held[i]), VH_SIZE_LINE);
    env.wait_done(t);
    expect_that(t.err == VH_ERR_EXOK, $sformatf("ExclLoad of core %0d got err %0d", i, t.err));
    if (shared) read_expect(16 + i, held[i], VH_ST_SC, i, "sharer of an exclusive line");
  end
  settle();

  for (int i = 0; i < 16; i++) begin
    nd[i].snp_delay_min = 150;
    nd[i].snp_delay_max = 200;
    seen[i] = nd[i].bi_seen.size();
  end
  miss  = nd[31].read_shared(env.line_at(set, 60));
  limit = env.now + 2000;
  while (victim < 0 && env.now < limit) begin
    @(posedge env.vif.clk);
    for (int i = 0; i < 16; i++) if (nd[i].bi_seen.size() > seen[i]) victim = i;
  end
  expect_that(victim >= 0, "no back-invalidation after a miss in a full SF set");
  if (victim < 0) victim = 0;
  for (int i = 0; i < 16; i++)
    st[i] = nd[i].request(VH_REQ_EXCL_STORE, addr_of(held[i]), VH_SIZE_LINE);
  env.wait_done(miss);
  for (int i = 0; i < 16; i++) begin
    env.wait_done(st[i]);
    expect_that(st[i].err == VH_ERR_EXOK, $sformatf(
                "ExclStore of core %0d%s got err %0d, expected EXOK",
                i,
                i == victim ? " (back-invalidated)" : "",
                st[i].err
                ));
    if (st[i].err == VH_ERR_EXOK) nd[i].write_local(held[i]);
  end
  expect_that(!st[victim].got_comp, $sformatf(
              "ExclStore of back-invalidated core %0d got Comp, expected CompData", victim));
  for (int i = 0; i < 16; i++) free_snoops(i);
  settle();
  for (int i = 0; i < 16; i++)
    read_expect(16 + (i + 1) % 16, held[i], 3'd7, -1, "read after the exclusive store");
  env.finish();
endtask

task excl_load(int n, line_t line, bit [2:0] st, string what);
  vh_tb_txn t = nd[n].request(VH_REQ_EXCL_LOAD, addr_of(line), VH_SIZE_LINE);
  env.wait_done(t);
  expect_grant(t, st, what);
endtask

task excl_store_expect(int n, line_t line, bit [1:0] err, string what);
  vh_tb_txn t = nd[n].request(VH_REQ_EXCL_STORE, addr_of(line), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.err == err, $sformatf(
              "%s: ExclStore of core %0d got err %0d, expected %0d", what, n, t.err, err));
  if (err == VH_ERR_EXFAIL && t.err == err)
    expect_that(t.got_comp && t.resp == (nd[n].state(line) == VH_ST_I ? VH_ST_I : VH_ST_SC),
                $sformatf("%s: failed ExclStore resp %s", what, st_name(t.resp)));
  if (t.err == VH_ERR_EXOK) nd[n].write_local(line);
endtask

// Each request that the ordering rules name clears the monitor of another core, and a read
// granted SC does not
task t_excl_monitor_clears();
  vh_tb_txn t;
  line_t x[8];
  start();
  for (int i = 0; i < 8; i++) x[i] = env.line_at(740 + i, 45);

  // A read granted UC after the owner dropped its copy
  excl_load(1, x[0], VH_ST_UC, "ExclLoad of an unshared line");
  nd[1].silent_drop(x[0]);
  excl_load(2, x[0], VH_ST_UC, "ExclLoad whose owner dropped the line");
  excl_store_expect(1, x[0], VH_ERR_EXFAIL, "monitor after another core's UC grant");
  excl_store_expect(2, x[0], VH_ERR_EXOK, "monitor set again by a UC grant");

  // MakeInvalid
  excl_load(3, x[1], VH_ST_UC, "ExclLoad of an unshared line");
  read_expect(4, x[1], VH_ST_SC, 3, "sharer");
  t = nd[33].request(VH_REQ_MAKE_INVALID, addr_of(x[1]), VH_SIZE_LINE);
  env.wait_done(t);
  excl_store_expect(3, x[1], VH_ERR_EXFAIL, "monitor after a MakeInvalid");

  // Atomic
  excl_load(5, x[2], VH_ST_UC, "ExclLoad of an unshared line");
  env.chk.home_begin(x[2]);
  t = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(x[2]), 3'd3, 64'd5, 64'd0);
  t.home_write = 1;
  env.wait_done(t);
  excl_store_expect(5, x[2], VH_ERR_EXFAIL, "monitor after an atomic");

  // Upgrade of another sharer
  excl_load(6, x[3], VH_ST_UC, "ExclLoad of an unshared line");
  read_expect(7, x[3], VH_ST_SC, 6, "sharer");
  t = nd[7].upgrade(x[3]);
  env.wait_done(t);
  excl_store_expect(6, x[3], VH_ERR_EXFAIL, "monitor after another core's Upgrade");

  // A read granted SC leaves the monitor set
  excl_load(8, x[4], VH_ST_UC, "ExclLoad of an unshared line");
  read_expect(9, x[4], VH_ST_SC, 8, "sharer");
  excl_store_expect(8, x[4], VH_ERR_EXOK, "monitor after a shared read");

  // A successful ExclStore clears the other monitor
  excl_load(10, x[5], VH_ST_UC, "ExclLoad of an unshared line");
  excl_load(11, x[5], VH_ST_SC, "ExclLoad forwarded by the owner");
  excl_store_expect(11, x[5], VH_ERR_EXOK, "monitor set through a forwarded ExclLoad");
  excl_store_expect(10, x[5], VH_ERR_EXFAIL, "monitor after another core's ExclStore");

  // A second ExclLoad moves the monitor, and the listed core fails with SC
  excl_load(14, x[6], VH_ST_UC, "ExclLoad of an unshared line");
  read_expect(15, x[6], VH_ST_SC, 14, "sharer");
  excl_load(14, x[0], VH_ST_SC, "ExclLoad of a second line");
  excl_store_expect(14, x[6], VH_ERR_EXFAIL, "monitor moved to another line");
  nd[14].silent_drop(x[6]);
  nd[15].silent_drop(x[6]);

  // A PrefetchRead granted UC
  excl_load(12, x[7], VH_ST_UC, "ExclLoad of an unshared line");
  nd[12].silent_drop(x[7]);
  t = nd[13].prefetch(x[7]);
  env.wait_done(t);
  expect_that(!t.declined, "PrefetchRead declined on an idle slice");
  expect_grant(t, VH_ST_UC, "PrefetchRead whose owner dropped the line");
  excl_store_expect(12, x[7], VH_ERR_EXFAIL, "monitor after a PrefetchRead granted UC");
  env.finish();
endtask

// A core that loaded a line exclusively and then evicted it is no longer listed, but its
// monitor stays set. Its ExclStore is handled as a ReadUnique in which the owner is never
// asked to forward, so the owner gets SnpUnique and the slice sends CompData with EXOK,
// first with the owner as the one other holder and then beside a sharer.
task t_excl_store_unlisted();
  start();
  for (int k = 0; k < 2; k++) begin
    line_t x = env.line_at(750 + k, 46);
    int owner = 3 + k;
    int fwd;
    vh_tb_txn t;
    string what = k ? "ExclStore beside an owner and a sharer" : "ExclStore beside an owner";
    own_dirty(owner, x);
    excl_load(1, x, VH_ST_SC, "ExclLoad forwarded by the owner");
    expect_that(nd[owner].state(x) == VH_ST_SD, $sformatf(
                "%s: owner holds %s", what, st_name(nd[owner].state(x))));
    if (k) read_expect(6, x, VH_ST_SC, -1, "sharer beside the owner");
    writeback(1, x, WB_EVICT);
    fwd = nd[owner].snp_seen[VH_SNP_UNIQUE_FWD];
    t   = nd[1].request(VH_REQ_EXCL_STORE, addr_of(x), VH_SIZE_LINE);
    env.wait_done(t);
    expect_that(t.err == VH_ERR_EXOK, $sformatf("%s: err %0d, expected EXOK", what, t.err));
    expect_that(!t.got_comp, $sformatf("%s: Comp, expected CompData", what));
    expect_src(t, env.home_id, what);
    expect_grant(t, VH_ST_UD, what);
    expect_that(nd[owner].snp_seen[VH_SNP_UNIQUE_FWD] == fwd, $sformatf(
                "%s: owner was asked to forward", what));
    expect_that(nd[owner].state(x) == VH_ST_I && nd[6].state(x) == VH_ST_I, $sformatf(
                "%s: another core kept its copy", what));
    if (t.err == VH_ERR_EXOK) nd[1].write_local(x);
    read_expect(7, x, VH_ST_SC, 1, {what, ", read after it"});
  end
  env.finish();
endtask

// Writeback crossing an Upgrade
// ---------------------------------------------------------------------------

// Core 0 holds a line SD beside core 1 in SC (and core 2 on odd rounds). Core 0 writes it
// back while core 1 upgrades, from 3 cycles before to 4 after. Whichever is accepted first,
// core 1 must be granted UD, and the stale writeback must not fill the LLC beside its copy.
task t_wb_cross_upgrade();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  start();
  env.chk.llc_holder = 1;
  for (int k = 0; k < 8; k++) begin
    line_t x = env.line_at(760 + k, 47 + seed);
    int offset = k - 3;
    vh_tb_txn u;
    vh_tb_txn w;
    own_dirty(0, x);
    read_expect(1, x, VH_ST_SC, 0, "sharer of a dirty line");
    if (k % 2) read_expect(2, x, VH_ST_SC, 0, "second sharer of a dirty line");
    settle();
    if (offset < 0) begin
      u = nd[1].upgrade(x);
      env.cycles(-offset);
      w = nd[0].evict_line(x, WB_DIRTY);
    end else begin
      w = nd[0].evict_line(x, WB_DIRTY);
      env.cycles(offset);
      u = nd[1].upgrade(x);
    end
    env.wait_done(u);
    env.wait_done(w);
    expect_grant(u, VH_ST_UD, $sformatf(
                 "Upgrade %0d cycles after the writeback of an SD copy", offset));
    settle();
    env.cycles(50);
    expect_no_llc_beside(1, x, $sformatf("writeback crossing an Upgrade at offset %0d", offset));
    if (is_unique(nd[1].state(x))) nd[1].write_local(x);
    read_expect(3, x, VH_ST_SC, 1, "read after the Upgrade");
  end
  env.finish();
endtask

// I/O write crossing an Upgrade
// ---------------------------------------------------------------------------

// Cores 1 and 2 share a line, and core 1 sends an Upgrade (or an ExclStore after its
// ExclLoad) while an I/O agent writes the whole line, from 3 cycles before to 2 after.
// If the write is accepted first, core 1 is no longer listed and gets CompData holding the
// written data (an ExclStore fails, its monitor cleared). Otherwise core 1 is granted the line
// and then loses it to the write. Every read afterwards must see the written data.
task t_io_write_vs_upgrade();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  start();
  for (int k = 0; k < 12; k++) begin
    line_t x = env.line_at(770 + k, 47 + seed);
    int offset = k % 6 - 3;
    bit excl = k >= 6;
    ldata_t d;
    vh_tb_txn u;
    vh_tb_txn w;
    string what;
    what =
        $sformatf("%s %0d cycles after a full I/O write", excl ? "ExclStore" : "Upgrade", offset);
    for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
    if (excl) excl_load(1, x, VH_ST_UC, "ExclLoad of an unshared line");
    else own_clean(1, x);
    read_expect(2, x, VH_ST_SC, 1, "sharer");
    settle();

    if (offset < 0) begin
      u = nd[1].request(excl ? VH_REQ_EXCL_STORE : VH_REQ_UPGRADE, addr_of(x), VH_SIZE_LINE);
      env.cycles(-offset);
    end
    env.chk.home_begin(x);
    w = nd[32+k%8].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
    w.home_write = 1;
    w.expect_data = d;
    w.expect_psn = '0;
    if (offset >= 0) begin
      env.cycles(offset);
      u = nd[1].request(excl ? VH_REQ_EXCL_STORE : VH_REQ_UPGRADE, addr_of(x), VH_SIZE_LINE);
    end
    env.wait_done(u);
    env.wait_done(w);
    settle();
    $display("io_write_vs_upgrade: %s got %s err %0d resp %s", what,
             u.got_comp ? "Comp" : "CompData", u.err, st_name(u.resp));
    expect_that(nd[1].state(x) == VH_ST_I || !u.got_comp || u.err == VH_ERR_EXFAIL, $sformatf(
                "%s: core 1 still holds the line %s after the write", what, st_name(nd[1].state(x))
                ));
    if (excl && u.err == VH_ERR_EXFAIL)
      expect_that(u.got_comp && nd[1].state(x) == VH_ST_I, $sformatf(
                  "%s: failed ExclStore leaves core 1 in %s", what, st_name(nd[1].state(x))));
    expect_that(nd[2].state(x) == VH_ST_I, $sformatf("%s: core 2 kept its copy", what));
    if (is_unique(nd[1].state(x))) nd[1].write_local(x);
    read_expect(3, x, 3'd7, -1, {what, ", read after both"});
  end
  env.finish();
endtask

// CleanShared recalls: owners that never answer, keep the line or drop it, and writes
// of their data that fail, included in vh_tb_tests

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

// Core 0 holds line x dirty, an I/O agent sends CleanShared, and core 0 keeps the line UC
// after sending its data home. Memory answers the write of that data with a B error after
// the given latency. The test waits until core 0 holds the line UC.
task clean_shared_berr(line_t x, int latency, output vh_tb_txn t, output ldata_t d);
  longint limit;
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();
  clear_log();

  env.mem.wr_lat_min = latency;
  env.mem.wr_lat_max = latency;
  env.mem.berr[x] = 1;
  env.mem.berr_budget = 1;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  limit = env.now + 1000;
  while (nd[0].state(x) != VH_ST_UC && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[0].state(x) == VH_ST_UC, $sformatf(
              "owner of line %h holds it %s after its SnpCleanShared, expected UC",
              x,
              st_name(
                  nd[0].state(x)
              )
              ));
endtask

// The B error of the owner's data comes long after the tracker timeout has closed the wait
// for it, so the slice recalls core 0 before the Comp, which carries DERR. On odd seeds core
// 0 answers the recall with its clean copy untouched, and the restore later puts the failed
// line back poisoned. On even seeds core 0 writes the line before the recall, so the recall
// brings the newer line home dirty and the restore yields to it. Reads after the B error must
// see the line poisoned or as core 0 last held it, never the copy memory held before.
task t_clean_shared_late_berr();
  line_t x = env.line_at(702, 40);
  int seed = 1;
  int recalls;
  bit write_first;
  ldata_t d;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  write_first = (seed % 2) == 0;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 2);
  recalls = nd[0].snp_seen[VH_SNP_UNIQUE];
  clean_shared_berr(x, 2500, t, d);
  if (write_first) begin
    nd[0].write_local(x);
    d = nd[0].lines[x].data;
  end

  env.wait_done(t);
  expect_that(env.mem.berr_seen == 0, "CleanShared completed after the B error of its write");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write wait timed out completes with err %0d, expected DERR", t.err
              ));
  expect_that(nd[0].snp_seen[VH_SNP_UNIQUE] == recalls + 1, $sformatf(
              "core 0 saw %0d SnpUnique during the CleanShared, expected 1",
              nd[0].snp_seen[VH_SNP_UNIQUE] - recalls
              ));
  expect_that(nd[0].state(x) == VH_ST_I, $sformatf(
              "core 0 holds line %h %s after the recall", x, st_name(nd[0].state(x))));
  expect_count(VH_EV_TRK_TIMEOUT, 1, "CleanShared whose write wait timed out");
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0,
             "CleanShared whose write wait timed out");

  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(300);
  settle();
  read_poison_or(21, x, d, 0, "ReadShared after the late B error");
  settle();
  read_poison_or(33, x, d, 1, "ReadNoSnp after the late B error");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a late B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// The write of the owner's data fails before the timeout, and core 0, left in UC, answers
// the recall keeping the line UC (odd seeds) or never answers it (even seeds). Either way it
// stays listed as a sharer only, and the restore puts the failed line back poisoned. Core 0
// then drops any clean copy silently, and reads must see the line poisoned or as core 0
// held it.
task t_clean_shared_recall_uc();
  line_t x = env.line_at(706, 40);
  int seed = 1;
  bit silent;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  silent = (seed % 2) == 0;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 8);
  clean_shared_berr(x, 200, t, d);
  p = nd[0].lines[x].psn;

  // Armed for the next snoop, which is the recall
  if (silent) lose_next_snoop(0);
  else nd[0].bad_state_next = VH_ST_UC;
  while (nd[0].bad_state_next != 0) @(posedge env.vif.clk);
  nd[0].no_fwd_next   = 0;
  nd[0].snp_data_left = 0;
  if (!silent) nd[0].install(x, VH_ST_UC, d, p);

  env.wait_done(t);
  expect_that(env.mem.berr_seen == 1, "CleanShared completed before the B error of its write");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write failed completes with err %0d, expected DERR", t.err));
  expect_count(VH_EV_TRK_TIMEOUT, silent ? 1 : 0, "recall of the CleanShared's owner");
  if (silent) expect_count(VH_EV_RSP_STRAY, 1, "SnpResp with state 5");
  env.cycles(300);
  if (nd[0].state(x) == VH_ST_UC) nd[0].silent_drop(x);
  settle();

  read_poison_or(21, x, d, 0, "ReadShared after the recalled owner dropped the line");
  settle();
  read_poison_or(33, x, d, 1, "ReadNoSnp after the recalled owner dropped the line");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// The dirty owner of a line never answers the SnpCleanShared of an I/O agent, and the
// tracker timeout closes the request. The owner may clean its copy on the late snoop and drop
// it, so the line is written to memory with every chunk poisoned and the Comp carries DERR.
// The SF entry stays as it was, so the owner still serves the next read.
task t_clean_shared_owner_timeout();
  line_t x = env.line_at(666, 40);
  vh_tb_txn t;
  ldata_t d;
  int writes;
  start();
  set_timeout(64, 2);
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();
  clear_log();
  writes = wr_count(x);

  lose_next_snoop(0);
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  wait_snoop_lost(0, x);

  // The snoop never reached the core, so its copy stays dirty
  nd[0].set_line_state(x, VH_ST_UD);
  nd[0].no_fwd_next = 0;
  env.wait_done(t);
  settle();
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose owner never answered completes with err %0d, expected DERR", t.err
              ));
  expect_that(wr_count(x) == writes + 1, $sformatf(
              "CleanShared whose owner never answered wrote line %h to memory %0d times",
              x,
              wr_count(
                  x
              ) - writes
              ));
  expect_that(env.mem.data.exists(x) && env.mem.psn[x] == '1, $sformatf(
              "memory holds line %h without every chunk poisoned after the silent owner", x));
  expect_that(t.resp == VH_ST_I, $sformatf("CleanShared Comp carries resp %s", st_name(t.resp)));
  expect_count(VH_EV_TRK_TIMEOUT, 1, "CleanShared whose owner never answered");
  expect_count(VH_EV_RSP_STRAY, 1, "SnpResp with state 5");
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0,
             "CleanShared whose owner never answered");

  // The owner is still listed and forwards, and a CleanShared it answers writes its data
  read_expect(3, x, VH_ST_SC, 0, "read after the CleanShared timed out");
  expect_that(
      nd[0].state(x) == VH_ST_SD, $sformatf(
      "owner of line %h went to %s after forwarding, expected SD", x, st_name(nd[0].state(x))));
  t = nd[33].clean_shared(x);
  env.wait_done(t);
  settle();
  expect_that(t.err == VH_ERR_OK, $sformatf("answered CleanShared got err %0d", t.err));
  expect_that(env.mem.data.exists(x) && env.mem.data[x] == d && env.mem.psn[x] == '0, $sformatf(
              "memory does not hold the owner's data for line %h after the second CleanShared", x));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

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

// A CleanShared snoops the dirty owner of a line, which sends its data home and keeps the
// line UC, and the memory write of that data fails. The owner still holds the line as a
// clean copy and drops it silently, before the B error (even seed) or after the Comp (odd
// seed). Later reads must see the line poisoned or as the owner held it.
task t_berr_clean_shared_drop();
  line_t x = env.line_at(698, 40);
  int order = 1;
  ldata_t d;
  longint limit;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", order));
  order = order % 2;
  start();
  env.chk.llc_holder = 1;
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();

  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;
  env.mem.berr[x] = 1;
  env.mem.berr_budget = 1;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  limit = env.now + 1000;
  while (nd[0].state(x) != VH_ST_UC && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[0].state(x) == VH_ST_UC, $sformatf(
              "owner of line %h holds it %s after its SnpCleanShared, expected UC",
              x,
              st_name(
                  nd[0].state(x)
              )
              ));
  if (order == 0) nd[0].silent_drop(x);
  env.wait_done(t);
  expect_that(env.mem.berr_seen == 1, "CleanShared completed before the B error of its write");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose memory write failed completes with err %0d, expected DERR", t.err
              ));
  env.cycles(300);
  if (order == 1 && nd[0].state(x) == VH_ST_UC) nd[0].silent_drop(x);
  settle();

  read_poison_or(21, x, d, 0, "ReadShared after the owner's silent drop");
  settle();
  read_poison_or(33, x, d, 1, "ReadNoSnp after the owner's silent drop");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  restore_memory_latency();
  env.finish();
endtask

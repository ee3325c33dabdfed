// Failed writes beside clean unique grants and replayed restores, included in vh_tb_tests

// A read of a line whose write failed may return poison or the newest data, chunk by
// chunk. We tell the checker which of the two came back once the read has been judged.
task read_poison_or(int n, line_t line, ldata_t newest, bit nosnp, string what);
  vh_tb_txn t;
  bit bad = 0;
  env.chk.home_begin(line);
  t = nosnp ? nd[n].read_nosnp(addr_of(line), VH_SIZE_LINE) : nd[n].read_shared(line);
  t.allow_ud = 1;
  env.wait_done(t);
  for (int c = 0; c < 8; c++) if (!t.psn[c] && t.data[c*64+:64] != newest[c*64+:64]) bad = 1;
  expect_that(!bad, $sformatf(
              "%s of line %h: psn %b and data other than the newest in an unpoisoned chunk",
              what,
              line,
              t.psn
              ));
  if (!bad) env.chk.home_end(line, newest, t.psn, t.t_issue);
  else env.chk.home_abort(line);
endtask

// Clean unique copy beside a failed write
// ---------------------------------------------------------------------------

// The only sharer of a line whose victim write fails is granted UC by an Upgrade and drops
// its clean copy silently. The seed picks the order: 0 grant and drop long before the B
// error, 1 grant before it and drop after it, 2 Upgrade sent a few cycles before the B
// error is due, 3 Upgrade sent once the B error is in. Either the failed write is still in
// the write queue or the LLC holds the line dirty again, so the grant is UD. Later reads must
// see the line poisoned or as the core held it, never the older memory copy.
task t_berr_uc_silent_drop();
  int set = 690;
  int reader = 20;
  int order = 1;
  line_t v;
  longint due;
  ldata_t d;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", order));
  order = order % 4;
  start();
  env.chk.llc_holder = 1;
  sc_victim_berr(set, reader, 1500, v, due);
  d = nd[reader].lines[v].data;
  expect_that(d == env.chk.current(v), $sformatf(
              "core %0d holds line %h other than its last version", reader, v));

  if (order == 2) while (env.now < due - 6) @(posedge env.vif.clk);
  if (order == 3) while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  t = nd[reader].upgrade(v);
  env.wait_done(t);
  expect_that(is_unique(nd[reader].state(v)), $sformatf(
              "Upgrade of line %h by its only sharer granted %s", v, st_name(t.resp)));
  $display("berr_uc_silent_drop: order %0d, Upgrade granted %s %0d cycles %s the B response",
           order, st_name(t.resp), env.mem.berr_seen ? env.now - due : due - env.now,
           env.mem.berr_seen ? "after" : "before");

  expect_grant(t, VH_ST_UD, "Upgrade of a line whose write is in the write queue");

  // A UD grant leaves the core as dirty owner, which then keeps the line
  if (order == 1) while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  if (order == 1) env.cycles(300);
  if (nd[reader].state(v) == VH_ST_UC) nd[reader].silent_drop(v);
  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(300);
  settle();

  read_poison_or(21, v, d, 0, "ReadShared after the silent drop");
  settle();
  read_poison_or(33, v, d, 1, "ReadNoSnp after the silent drop");
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  restore_memory_latency();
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

// Two replayed restores
// ---------------------------------------------------------------------------

// Sixteen dirty lines written back into one LLC set, so that its ways are all taken
task fill_llc_set(int set, int tag);
  for (int k = 0; k < VH_WAY_N; k++) begin
    line_t l = env.line_at(set, tag + k);
    own_dirty(k % 8, l);
    writeback(k % 8, l, WB_DIRTY);
  end
  settle();
endtask

// One more dirty line written back into a full set, whose victim write takes a B error.
// The checker is told at once that the victim line will read back poisoned.
task failed_victim(int set, int tag, output line_t v);
  longint limit;
  env.mem.berr_budget = 1;
  own_dirty(tag % 8, env.line_at(set, tag));
  writeback(tag % 8, env.line_at(set, tag), WB_DIRTY);
  limit = env.now + 2000;
  while (env.mem.berr_budget != 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(env.mem.berr_budget == 0, $sformatf("no victim write from full set %0d", set));
  v = env.mem.berr_pending;
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
endtask

function longint b_due(line_t line);
  foreach (env.mem.bq[i])
  if (env.mem.bq[i].line == line && env.mem.bq[i].err) return env.mem.bq[i].due;
  return -1;
endfunction

// I/O CleanShareds of every dirty line of the set, each of which keeps its LLC way until
// memory answers its write
task pin_llc_set(int set, int tag, int count, ref vh_tb_txn pins[$]);
  int pinned = 0;
  env.cycles(100);
  env.mem.wr_lat_min = 4000;
  env.mem.wr_lat_max = 4000;
  for (int k = 0; k < count; k++) begin
    line_t l = env.line_at(set, tag + k);
    if (env.arrays.llt_way(l) >= 0 && env.arrays.llc_dirty(l)) begin
      pins.push_back(nd[32+pinned%8].clean_shared(l));
      pinned++;
    end
  end
  expect_that(pinned == VH_WAY_N, $sformatf(
              "%0d dirty lines of set %0d in the LLC, expected %0d", pinned, set, VH_WAY_N));
endtask

task read_restored(int n, line_t v, string what);
  vh_tb_txn t = nd[n].read_shared(v);
  t.allow_ud = 1;
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("%s: read of line %h has poison %b", what, v, t.psn));
  expect_that(!((t.resp == VH_ST_UC || t.resp == VH_ST_UD) && env.arrays.llc_dirty(v)), $sformatf(
              "%s: read granted %s while the LLC holds line %h dirty", what, st_name(t.resp), v));
  if (t.resp == VH_ST_UC) nd[n].write_local(v);
endtask

// Two victim writes fail, and the restore pass of the first finds its LLC set pinned full
// and is replayed. Reads of both lines sent after both B errors, while the first restore
// still waits, must see poison. First both lines come from one set, so both restores are
// replayed, then the second comes from a set left free, so its restore runs at once.
task t_berr_two_restores();
  int base = 30;
  line_t a;
  line_t b;
  vh_tb_txn pins[$];
  start();
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;

  // Both failed lines from set 692
  fill_llc_set(692, base);
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(692, base+k)] = 1;
  failed_victim(692, base + VH_WAY_N, a);
  failed_victim(692, base + VH_WAY_N + 1, b);
  pin_llc_set(692, base, VH_WAY_N + 2, pins);
  env.cycles(200);
  expect_that(env.mem.berr_seen == 0, "B errors came before the LLC set was pinned");
  while (env.mem.berr_seen < 2) @(posedge env.vif.clk);
  env.cycles(100);
  read_restored(24, a, "first of two replayed restores in one set");
  read_restored(25, b, "second of two replayed restores in one set");
  env.wait_all(pins);
  pins.delete();
  env.mem.berr.delete();
  settle();

  // The first failed line from set 694, pinned, the second from set 696, left free
  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;
  fill_llc_set(694, base);
  fill_llc_set(696, base);
  for (int k = 0; k < 40; k++) begin
    env.mem.berr[env.line_at(694, base+k)] = 1;
    env.mem.berr[env.line_at(696, base+k)] = 1;
  end
  failed_victim(694, base + VH_WAY_N, a);
  failed_victim(696, base + VH_WAY_N, b);
  foreach (env.mem.bq[i])
    if (env.mem.bq[i].line == b && env.mem.bq[i].due < b_due(a) + 200)
      env.mem.bq[i].due = b_due(a) + 200;
  pin_llc_set(694, base, VH_WAY_N + 1, pins);
  env.cycles(200);
  expect_that(env.mem.berr_seen == 2, "B errors came before the LLC set was pinned");
  while (env.mem.berr_seen < 4) @(posedge env.vif.clk);
  env.cycles(300);
  read_restored(26, a, "replayed restore beside a restore that ran");
  read_restored(27, b, "restore that ran beside a replayed one");
  env.wait_all(pins);
  settle();

  expect_count(VH_EV_AXI_BERR, 4, "victim writes with B errors");
  env.mem.berr.delete();
  restore_memory_latency();
  env.finish();
endtask

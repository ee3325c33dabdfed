// B-error restores against newer writes, silent drops, replays and reads that time out,
// included in vh_tb_tests

// Failed-line setups

// Sixteen dirty lines of one LLC set, each also read SC by one core, then an I/O atomic on
// a seventeenth line of the set allocates and pushes one of them out. Every line of the set
// fails its memory write once, and memory answers the write after the given latency.
task sc_victim_berr(int set, int reader, int latency, output line_t v, output longint due);
  vh_tb_txn reads[$];
  vh_tb_txn a;
  line_t l;
  longint limit;
  due = -1;
  env.mem.wr_lat_min = latency;
  env.mem.wr_lat_max = latency;
  for (int k = 0; k <= VH_WAY_N; k++) env.mem.berr[env.line_at(set, 30+k)] = 1;
  env.mem.berr_budget = 1;

  for (int k = 0; k < VH_WAY_N; k++) begin
    l = env.line_at(set, 30 + k);
    own_dirty(k % 8, l);
    writeback(k % 8, l, WB_DIRTY);
  end
  settle();
  expect_that(env.mem.berr_budget == 1, $sformatf(
              "memory write from set %0d before it was full", set));

  nd[reader].l2_ways = 1000;
  for (int k = 0; k < VH_WAY_N; k++)
    reads.push_back(nd[reader].read_shared(env.line_at(set, 30 + k)));
  env.wait_all(reads);
  foreach (reads[k]) expect_grant(reads[k], VH_ST_SC, "read of a dirty LLC line");

  // The atomic writes its line, so it allocates
  l = env.line_at(set, 30 + VH_WAY_N);
  env.chk.home_begin(l);
  a = nd[32].atomic(VH_REQ_ATOM_ADD, addr_of(l), 3'd3, 64'd1, 64'd0);
  a.home_write = 1;
  env.wait_done(a);
  limit = env.now + 2000;
  while (env.mem.berr_budget != 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(env.mem.berr_budget == 0, $sformatf(
              "no victim write from set %0d after an atomic allocated there", set));
  v = env.mem.berr_pending;
  foreach (env.mem.bq[i]) if (env.mem.bq[i].line == v && env.mem.bq[i].err) due = env.mem.bq[i].due;
  expect_that(due > env.now + 300, $sformatf(
              "B response of the failed write of line %h due at %0d, now %0d", v, due, env.now));
  expect_that(
      nd[reader].state(v) == VH_ST_SC, $sformatf(
      "core %0d holds victim line %h in %s, expected SC", reader, v, st_name(nd[reader].state(v))));
endtask

task restore_memory_latency();
  env.mem.berr.delete();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
endtask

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

// Newer writes before the B response

// The failed line's sharer upgrades, writes and writes the line back into the LLC before
// the B response. Its writeback is a newer write of the line, so it must survive the restore.
task t_berr_newer_writeback();
  int set = 660;
  int reader = 20;
  line_t v;
  longint due;
  ldata_t d;
  int way;
  lpsn_t llc_psn = '0;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  sc_victim_berr(set, reader, 1500, v, due);

  t = nd[reader].upgrade(v);
  env.wait_done(t);
  expect_that(is_unique(nd[reader].state(v)), $sformatf(
              "Upgrade of line %h by its only sharer granted %s", v, st_name(t.resp)));
  nd[reader].write_local(v);
  d = nd[reader].lines[v].data;
  writeback(reader, v, WB_DIRTY);
  env.cycles(50);
  expect_that(env.mem.berr_seen == 0, $sformatf(
              "B response of line %h came before its writeback was in the LLC", v));
  expect_that(env.arrays.llt_way(v) >= 0 && env.arrays.llc_dirty(v), $sformatf(
              "line %h not dirty in the LLC after its writeback", v));

  // B response, then time for any restore pass
  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(200);
  settle();
  expect_that(env.arrays.llt_way(v) >= 0 && env.arrays.llc_dirty(v), $sformatf(
              "line %h not dirty in the LLC after the B response", v));
  way = env.arrays.llt_way(v);
  for (int c = 0; c < 8; c++)
    if (env.arrays.lld_chunk(set, way, c / 4, c % 4) [LLD_POISON_BIT]) llc_psn[c] = 1'b1;
  expect_that(llc_psn == '0, $sformatf(
              "LLC copy of line %h has poison %b after the B response, so the failed line replaced the newer writeback",
              v,
              llc_psn
              ));
  t = nd[21].read_shared(v);
  env.wait_done(t);
  expect_that(t.data == d && t.psn == '0, $sformatf(
              "line %h read after the B response: psn %b, %s data, expected the writeback's",
              v,
              t.psn,
              t.data == d ? "the writeback's" : "other"
              ));

  t = nd[33].clean_shared(v);
  env.wait_done(t);
  settle();
  expect_that(env.mem.data.exists(v) && env.mem.data[v] == d && env.mem.psn[v] == '0, $sformatf(
              "memory does not hold the writeback's data for line %h after CleanShared", v));
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  expect_count(VH_EV_UNCONTAINED, 1, "victim write with a B error");
  restore_memory_latency();
  env.finish();
endtask

// The failed line's sharer upgrades and writes the line, and still holds it UD at the B
// response. The restore must leave the LLC alone, so the core stays the only dirty copy.
task t_berr_newer_upgrade();
  int set = 668;
  int reader = 20;
  line_t v;
  longint due;
  ldata_t d;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  sc_victim_berr(set, reader, 1500, v, due);

  t = nd[reader].upgrade(v);
  env.wait_done(t);
  expect_that(is_unique(nd[reader].state(v)), $sformatf(
              "Upgrade of line %h by its only sharer granted %s", v, st_name(t.resp)));
  nd[reader].write_local(v);
  d = nd[reader].lines[v].data;
  expect_that(env.mem.berr_seen == 0, $sformatf(
              "B response of line %h came before the upgraded core wrote it", v));

  // B response, then time for any restore pass
  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(200);
  settle();
  expect_that(env.arrays.llt_way(v) < 0 || !env.arrays.llc_dirty(v), $sformatf(
              "line %h dirty in the LLC beside core %0d, which holds it %s",
              v,
              reader,
              st_name(
                  nd[reader].state(v)
              )
              ));
  expect_that(nd[reader].state(v) == VH_ST_UD, $sformatf(
              "core %0d holds line %h %s after the B response, expected UD",
              reader,
              v,
              st_name(
                  nd[reader].state(v)
              )
              ));

  t = nd[21].read_shared(v);
  t.allow_ud = 1;
  env.wait_done(t);
  expect_that(t.data == d && t.psn == '0, $sformatf(
              "line %h read after the B response: psn %b, %s data, expected the upgraded core's",
              v,
              t.psn,
              t.data == d ? "the core's" : "other"
              ));
  watch_unique_beside_llc(v, 300);
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  expect_count(VH_EV_UNCONTAINED, 1, "victim write with a B error");
  restore_memory_latency();
  env.finish();
endtask

// The failed line's sharer upgrades before the B response and never writes the line. It
// must be granted UD, because the restore then yields to it, and a clean copy could be
// dropped silently. Its writeback after the B response must carry the line unpoisoned.
task t_berr_upgrade_owner_dirty();
  int set = 670;
  int reader = 20;
  line_t v;
  longint due;
  ldata_t d;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  sc_victim_berr(set, reader, 1500, v, due);
  d = nd[reader].lines[v].data;

  t = nd[reader].upgrade(v);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, "Upgrade of a line whose victim write waits for its B response");
  expect_that(env.mem.berr_seen == 0, $sformatf(
              "B response of line %h came before the Upgrade was granted", v));

  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(200);
  settle();
  expect_that(env.arrays.llt_way(v) < 0, $sformatf(
              "line %h back in the LLC beside core %0d, which holds it %s",
              v,
              reader,
              st_name(
                  nd[reader].state(v)
              )
              ));

  writeback(reader, v, WB_DIRTY);
  settle();
  expect_that(env.arrays.llt_way(v) >= 0 && env.arrays.llc_dirty(v), $sformatf(
              "line %h not dirty in the LLC after core %0d gave it up", v, reader));
  t = nd[21].read_shared(v);
  env.wait_done(t);
  expect_that(t.data == d && t.psn == '0, $sformatf(
              "line %h read after the writeback: psn %b, %s data, expected the upgraded core's",
              v,
              t.psn,
              t.data == d ? "the core's" : "other"
              ));
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  expect_count(VH_EV_UNCONTAINED, 1, "victim write with a B error");
  restore_memory_latency();
  env.finish();
endtask

// A full I/O write of the failed line, accepted before the B response. Its memory write
// waits for the response, and then it replaces the failed line.
task t_berr_newer_io_write();
  int set = 662;
  int next = 0;
  line_t v;
  vh_tb_txn w;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(set, 30+k)] = 1;
  env.mem.berr_budget = 1;
  fill_until_victim(set, 30, next);
  v = env.mem.berr_pending;

  w = start_home_write(32, v, 0, VH_SIZE_LINE);
  env.wait_done(w);
  env.cycles(50);
  expect_that(env.mem.berr_seen == 0, $sformatf(
              "B response of line %h came before the I/O write was sent", v));
  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(200);
  settle();

  t = nd[21].read_shared(v);
  env.wait_done(t);
  expect_that(t.data == w.expect_data && t.psn == '0, $sformatf(
              "line %h read after the B response: psn %b, %s data, expected the I/O write's",
              v,
              t.psn,
              t.data == w.expect_data ? "the I/O write's" : "other"
              ));
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  restore_memory_latency();
  env.finish();
endtask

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

// Restore passes

// A ReadShared of the failed line snoops its sharer, which has dropped its copy and
// answers only after the B response. No read is held at the response, so the LLC takes
// the line back, and the read must then be served from it without a unique grant.
task t_berr_restore_fwd_miss();
  int set = 664;
  int reader = 20;
  line_t v;
  longint due;
  vh_tb_txn t;
  longint limit;
  bit restored;
  start();
  env.chk.llc_holder = 1;
  sc_victim_berr(set, reader, 1500, v, due);

  nd[reader].silent_drop(v);
  nd[reader].snp_delay_min = int'(due - env.now) + 400;
  nd[reader].snp_delay_max = nd[reader].snp_delay_min;
  t = nd[21].read_shared(v);
  t.allow_ud = 1;
  limit = env.now + 1000;
  while (nd[reader].snpq.size() == 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[reader].snpq.size() == 1 && nd[reader].snpq[0].opc == VH_SNP_SHARED_FWD, $sformatf(
              "no SnpSharedFwd to core %0d for line %h before the B response", reader, v));
  expect_that(env.mem.berr_seen == 0, "B response came before the forwarding snoop");

  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
  env.cycles(300);
  restored = env.arrays.llt_way(v) >= 0 && env.arrays.llc_dirty(v);
  $display("berr_restore_fwd_miss: line %h %s in the LLC before the snoop answer", v,
           restored ? "is back dirty" : "is not");
  expect_that(!t.done, "read of the failed line finished before its snoop was answered");

  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("read of the restored line %h has poison %b", v, t.psn));
  expect_that(!(t.resp == VH_ST_UC && env.arrays.llt_way(v) >= 0), $sformatf(
              "read of line %h granted UC while the LLC holds it%s",
              v,
              env.arrays.llc_dirty(
                  v
              ) ? " dirty" : ""
              ));
  expect_that(t.resp == VH_ST_SC || (t.resp == VH_ST_UD && env.arrays.llt_way(v) < 0), $sformatf(
              "read of line %h after the restore granted %s with the line %sin the LLC",
              v,
              st_name(
                  t.resp
              ),
              env.arrays.llt_way(
                  v
              ) >= 0 ? "" : "not "
              ));
  watch_unique_beside_llc(v, 300);
  nd[reader].snp_delay_min = 0;
  nd[reader].snp_delay_max = 4;

  // A local write by the reader would now be a second dirty copy
  if (t.resp == VH_ST_UC) nd[21].write_local(v);
  settle();
  read_expect(22, v, -1, -1, "second read of the restored line");
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  restore_memory_latency();
  env.finish();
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

// B-error restore against newer writes and forwarding snoops, a CleanShared whose owner
// never answers, and half a back-invalidation line without a SnpResp, included in vh_tb_tests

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

// B-error restore against newer writes
// ---------------------------------------------------------------------------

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

// Forwarding snoop around the restore
// ---------------------------------------------------------------------------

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

// CleanShared timeout
// ---------------------------------------------------------------------------

// The dirty owner of a line never answers the SnpCleanShared of an I/O agent, and the
// tracker timeout closes the request. Memory may now be older than the owner's data, so
// nothing is written and the Comp carries DERR. The SF entry stays as it was, so the owner
// still serves the next read.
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
  expect_that(wr_count(x) == writes, $sformatf(
              "CleanShared whose owner never answered wrote line %h to memory %0d times",
              x,
              wr_count(
                  x
              ) - writes
              ));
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

// Half a back-invalidation line without a SnpResp
// ---------------------------------------------------------------------------

// A dirty core answers a back-invalidation with only the first SnpData beat and a SnpResp
// in state 6, which the ingress drops. No SnpResp promised data, so the timeout closes the
// line buffer, and the line goes into the LLC dirty with chunks 4 to 7 poisoned. That
// poison is logged UNCONTAINED once, after the entry's BI_TIMEOUT record.
task t_bi_half_data_uncounted_resp();
  int tick = 64;
  int limit = 2;
  int set = 668;
  line_t held[$];
  line_t x;
  snp_t s;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  bit [31:0] count;
  int timeout_at;
  int uncontained_at;
  int uncontained_node;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set(1, set, 20, 1, held);
  clear_log();

  nd[1].bad_state_next = 3'd6;
  nd[1].snp_data_left = 1;
  nd[1].snp_data_mask = 2'b01;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[1].bad_state_next != 0) @(posedge env.vif.clk);
  s = nd[1].bi_seen[nd[1].bi_seen.size()-1];
  x = s.line;
  expect_that(s.htid == nd[1].bad_state_htid && nd[1].cut_count == 1 && nd[1].cut_line == x,
              $sformatf("core 1 did not cut its back-invalidation data of line %h", x));
  d = nd[1].cut_data;
  p = nd[1].cut_psn | 8'hf0;
  env.wait_done(t);
  while (!env.mesh.idle()) @(posedge env.vif.clk);
  env.cycles(20);

  env.cycles(2 * (limit + 1) * tick + 1000);
  settle();
  env.chk.home_end(x, d, p, env.now);
  expect_count(VH_EV_RSP_STRAY, 1, "back-invalidation SnpResp with state 6");
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation whose SnpResp was dropped");
  expect_count(VH_EV_DAT_STRAY, 0, "first SnpData beat, sent before the close");
  expect_log(VH_EV_BI_TIMEOUT, 32'(addr_of(x)), {13'h0, s.htid[2:0]}, 16'h0007,
             "back-invalidation whose SnpResp was dropped");
  expect_that(env.arrays.llt_way(x) >= 0 && env.arrays.llc_dirty(x), $sformatf(
              "line %h not dirty in the LLC after half its back-invalidation data came home", x));
  expect_count(VH_EV_UNCONTAINED, 1, "poison filled into half a back-invalidation line");
  expect_log(VH_EV_UNCONTAINED, 32'(addr_of(x)), {13'h0, s.htid[2:0]}, 16'h0007,
             "poison filled into half a back-invalidation line");

  // Its UNCONTAINED record follows the BI_TIMEOUT record and names no node
  timeout_at = -1;
  uncontained_at = -1;
  uncontained_node = -1;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] info;
    bit [31:0] addr;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), info);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), addr);
    if (addr != 32'(addr_of(x))) continue;
    if (info[4:0] == VH_EV_BI_TIMEOUT && timeout_at < 0) timeout_at = i;
    if (info[4:0] == VH_EV_UNCONTAINED && uncontained_at < 0) begin
      uncontained_at   = i;
      uncontained_node = int'(info[14:8]);
    end
  end
  expect_that(timeout_at >= 0 && uncontained_at > timeout_at, $sformatf(
              "line %h logged BI_TIMEOUT at entry %0d and UNCONTAINED at entry %0d",
              x,
              timeout_at,
              uncontained_at
              ));
  expect_that(uncontained_node <= 0, $sformatf(
              "UNCONTAINED record of line %h names node %0d", x, uncontained_node));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The first half is core 1's, the second half poisoned, in the LLC and then in memory
  t = nd[4].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == p && t.data[255:0] == d[255:0], $sformatf(
              "line %h after half its back-invalidation data: psn %b, expected %b%s",
              x,
              t.psn,
              p,
              t.data[255:0] == d[255:0] ? "" : ", first half not core 1's"
              ));
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  settle();
  expect_that(env.mem.psn.exists(x) && env.mem.psn[x] == p && env.mem.data[x][255:0] == d[255:0],
              $sformatf("memory does not hold line %h as it came home after CleanShared", x));
  env.finish();
endtask

// Late, duplicate and stray answers to tracker snoops, included in vh_tb_tests

// Slow reads that hold every tracker but one
vh_tb_txn slow[$];

task occupy_trackers(int tag, int latency = 2500);
  slow.delete();
  env.mem.rd_lat_min = latency;
  env.mem.rd_lat_max = latency;
  for (int k = 0; k < VH_TRK_N - 1; k++)
    slow.push_back(nd[8+k%24].read_shared(env.line_at(500 + k, tag)));
  env.cycles(200);
  foreach (slow[k])
    expect_that(slow[k].retries == 0 && !slow[k].wait_grant, $sformatf(
                "%s retried with %0d trackers wanted and one held for a late SnpResp",
                slow[k].describe(),
                VH_TRK_N - 1
                ));
endtask

task release_trackers();
  env.wait_all(slow);
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  slow.delete();
endtask

// The probe may take the held tracker only once its late answers are in, and it must then
// get it long before any slow read frees another
function void expect_probe_in(vh_tb_txn probe, bit [8:0] old_htid, string what);
  expect_that(probe.done, $sformatf("%s: probe %s still waits", what, probe.describe()));
  foreach (slow[k])
  expect_that(!slow[k].done || slow[k].t_done > probe.t_done, $sformatf(
              "%s: probe finished only after a slow read freed a tracker", what));
  expect_that(probe.htid[5:0] == old_htid[5:0] && probe.htid[7:6] != old_htid[7:6], $sformatf(
              "%s: probe got HTID %h, expected tracker %0d with a newer generation than %h",
              what,
              probe.htid,
              old_htid[5:0],
              old_htid
              ));
endfunction

task wait_probe(vh_tb_txn probe, int cycles);
  longint limit = env.now + cycles;
  while (!probe.done && env.now < limit) @(posedge env.vif.clk);
endtask

// A log record of the class from the node whose info matches under the mask
task expect_log_from(int cls, int node, bit [15:0] info, bit [15:0] mask, string what);
  bit [31:0] count;
  bit found = 0;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == 5'(cls) && w0[14:8] == 7'(node) && (w3[15:0] & mask) == (info & mask)) found = 1;
  end
  expect_that(found, $sformatf(
              "%s: no log record of class %0d from node %0d with info %h under mask %h",
              what,
              cls,
              node,
              info,
              mask
              ));
endtask

// SnpResp strays carry resp 0 for a defined state and the HTID, and bit 9 is left unchecked
task expect_rsp_stray_log(int node, bit [8:0] htid, string what);
  expect_log_from(VH_EV_RSP_STRAY, node, {6'd0, 1'b0, htid}, 16'hfdff, what);
endtask

// Cores 1 and 2 share a line with no owner, and core 3 reads it unique while core 2 holds back
// its SnpResp until the tracker timeout has closed the job. Returns the snoop's HTID.
task late_sharer(line_t x, output bit [8:0] htid);
  vh_tb_txn t;
  int prior;
  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[2].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  env.wait_done(t);
  expect_that(is_unique(t.resp), $sformatf(
              "ReadUnique beside a silent sharer granted %s", st_name(t.resp)));
  expect_that(nd[2].held_rsp.size() == 1, "the sharer was not snooped");
  htid = nd[2].held_snp[0].htid;
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "snoop job with a silent sharer");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

// Late SnpResp around the reuse of its tracker
// ---------------------------------------------------------------------------

// One round: every other tracker is busy, and the late SnpResp is sent offset cycles after
// a writeback that needs a tracker (before it when negative). The writeback must wait for
// the answer and then take the held tracker.
task late_reuse_round(int round, int offset);
  line_t x = env.line_at(960 + round, 50);
  line_t p = env.line_at(980 + round, 50);
  bit [8:0] htid;
  vh_tb_txn probe;
  vh_tb_txn t;
  int strays;
  int snoops;
  string what = $sformatf("late SnpResp %0d cycles after the probe", offset);
  own_dirty(7, p);
  late_sharer(x, htid);
  read_count(VH_EV_RSP_STRAY, strays);
  clear_log();

  occupy_trackers(40 + round);
  if (offset < 0) begin
    nd[2].release_rsp();
    env.cycles(-offset);
    probe = nd[7].evict_line(p, WB_DIRTY);
  end else begin
    probe = nd[7].evict_line(p, WB_DIRTY);
    env.cycles(offset);
    if (offset >= 20)
      expect_that(probe.retries > 0 && !probe.done, $sformatf(
                  "%s: probe was not retried although the only free tracker was held", what));
    nd[2].release_rsp();
  end
  wait_probe(probe, 1500);
  expect_probe_in(probe, htid, what);
  release_trackers();
  settle();
  expect_count(VH_EV_RSP_STRAY, strays + 1, {what, ": late SnpResp"});
  expect_rsp_stray_log(2, htid, what);

  // The late answer was a stray, so core 2 is still listed
  snoops = snoops_of(2);
  t = nd[4].read_unique(x);
  env.wait_done(t);
  expect_that(snoops_of(2) > snoops, $sformatf(
              "%s: core 2 was not snooped for line %h after its answer came late", what, x));
  $display("snp_late_reuse: offset %0d, HTID %h, probe HTID %h, %0d retries", offset, htid,
           probe.htid, probe.retries);
endtask

task t_snp_late_reuse();
  int offsets[8] = '{-200, -4, -1, 0, 1, 4, 30, 300};
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  foreach (offsets[r]) late_reuse_round(r, offsets[r] + env.rng.range(0, 1));
  env.finish();
endtask

// Several cores late on one line
// ---------------------------------------------------------------------------

// Six sharers get the SnpUnique of an I/O write, and three of them answer only after the
// timeout. The tracker comes back only after the last of the three.
task t_snp_late_multi();
  line_t x = env.line_at(970, 52);
  line_t p = env.line_at(990, 52);
  int late_cores[3] = '{2, 4, 6};
  int snoops[3];
  bit [8:0] htid;
  vh_tb_txn w;
  vh_tb_txn probe;
  vh_tb_txn t;
  int prior;
  int strays;
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  own_dirty(7, p);
  own_clean(1, x);
  for (int n = 2; n <= 6; n++) read_expect(n, x, VH_ST_SC, -1, "sharer setup");
  settle();
  read_count(VH_EV_RSP_STRAY, strays);
  clear_log();

  timeouts_now(prior);
  set_timeout(64, 4);
  foreach (late_cores[i]) nd[late_cores[i]].hold_rsp_next = 1;
  w = full_write(32, x);
  env.wait_done(w);
  wait_timeout_after(prior);
  settle();
  env.chk.home_end(x, w.wdata, '0, w.t_issue);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "I/O write with three silent sharers");
  foreach (late_cores[i])
    expect_that(nd[late_cores[i]].held_rsp.size() == 1, $sformatf(
                "core %0d was not snooped by the I/O write", late_cores[i]));
  htid = nd[2].held_snp[0].htid;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  // The held tracker is not free for PF_THRESH and still counts against class 0, which
  // has no share and so only the one pool tracker
  env.apb_write(VH_REG_PF_THRESH, 32'd64);
  t = nd[10].prefetch(env.line_at(975, 52));
  env.wait_done(t);
  expect_that(t.declined, "PrefetchRead accepted at PF_THRESH 64 with a tracker held");
  env.apb_write(VH_REG_PF_THRESH, 32'd8);
  env.apb_write(VH_REG_QOS_SHARE, 32'h1515_1500);
  t = nd[10].read_shared(env.line_at(976, 52));
  env.cycles(100);
  expect_that(t.retries > 0 && !t.done,
              "class 0 request accepted while the one pool tracker was held for late answers");
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.wait_done(t);

  occupy_trackers(60);
  probe = nd[7].evict_line(p, WB_DIRTY);
  foreach (late_cores[i]) begin
    env.cycles(200);
    expect_that(!probe.done && probe.retries > 0, $sformatf(
                "probe got a tracker while %0d late cores still owed a SnpResp", 3 - i));
    nd[late_cores[i]].release_rsp();
  end
  wait_probe(probe, 1500);
  expect_probe_in(probe, htid, "three late sharers");
  release_trackers();
  settle();
  expect_count(VH_EV_RSP_STRAY, strays + 3, "three late SnpResps");
  foreach (late_cores[i]) expect_rsp_stray_log(late_cores[i], htid, "three late sharers");
  env.apb_write(VH_REG_PF_THRESH, 32'd64);
  t = nd[10].prefetch(env.line_at(977, 52));
  env.wait_done(t);
  expect_that(!t.declined, "PrefetchRead declined at PF_THRESH 64 after the late answers");
  env.apb_write(VH_REG_PF_THRESH, 32'd8);

  // Each late core stays listed
  foreach (late_cores[i]) snoops[i] = snoops_of(late_cores[i]);
  t = nd[9].read_unique(x);
  env.wait_done(t);
  foreach (late_cores[i])
    expect_that(snoops_of(late_cores[i]) > snoops[i], $sformatf(
                "core %0d was not snooped after its late answer", late_cores[i]));
  env.finish();
endtask

// Duplicate and forged SnpResps
// ---------------------------------------------------------------------------

task t_snp_dup_forged();
  line_t x = env.line_at(972, 53);
  line_t y = env.line_at(973, 53);
  line_t p = env.line_at(992, 53);
  bit [8:0] htid;
  bit [8:0] done_htid;
  bit [8:0] other_gen;
  vh_tb_txn t;
  vh_tb_txn probe;
  int prior;
  int strays;
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  own_dirty(7, p);

  // A duplicate from core 2 must not stand in for the slow answer of core 1
  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  read_count(VH_EV_RSP_STRAY, strays);
  clear_log();
  nd[1].snp_delay_min = 150;
  nd[1].snp_delay_max = 150;
  nd[2].dup_snp_resp = 1;
  t = nd[3].read_unique(x);
  env.wait_done(t);
  nd[1].snp_delay_min = 0;
  nd[1].snp_delay_max = 4;
  settle();
  expect_that(t.t_first_data > nd[1].rsp_sent_at, $sformatf(
              "ReadUnique data at cycle %0d, before core 1 answered at cycle %0d",
              t.t_first_data,
              nd[1].rsp_sent_at
              ));
  expect_count(VH_EV_RSP_STRAY, strays + 1, "duplicate SnpResp");
  expect_rsp_stray_log(2, t.htid, "duplicate SnpResp");
  done_htid = t.htid;

  // A SnpResp from a core that was never snooped, with the HTID of a running job
  read_count(VH_EV_RSP_STRAY, strays);
  clear_log();
  own_clean(1, y);
  read_expect(2, y, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[2].hold_rsp_next = 1;
  t = nd[3].read_unique(y);
  while (nd[2].held_rsp.size() == 0) @(posedge env.vif.clk);
  htid = nd[2].held_snp[0].htid;
  nd[5].forge_rsp(htid, VH_ST_I);
  env.wait_done(t);
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1,
               "job waiting for core 2 after a forged answer of core 5");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  // Forged answers while core 2 still owes must not bring the tracker back
  occupy_trackers(70);
  probe = nd[7].evict_line(p, WB_DIRTY);
  env.cycles(100);
  nd[5].forge_rsp(htid, VH_ST_I);
  env.cycles(200);
  expect_that(!probe.done, "a SnpResp of core 5 released the tracker that core 2 owes");
  other_gen = {htid[8], htid[7:6] + 2'd1, htid[5:0]};
  nd[2].forge_rsp(other_gen, VH_ST_I);
  env.cycles(200);
  expect_that(!probe.done, "a SnpResp of core 2 with another generation released the tracker");
  nd[2].release_rsp();
  env.cycles(20);
  nd[2].forge_rsp(htid, VH_ST_I);
  wait_probe(probe, 1500);
  expect_probe_in(probe, htid, "forged answers");
  release_trackers();
  settle();
  expect_count(VH_EV_RSP_STRAY, strays + 5,
               "two forged, one other generation, one late, one duplicate");
  expect_rsp_stray_log(5, htid, "SnpResp from a core never snooped");
  expect_rsp_stray_log(2, other_gen, "SnpResp with a generation the core does not owe");
  expect_rsp_stray_log(2, htid, "late SnpResp");

  // HTIDs that name no job: a freed tracker and an idle back-invalidation entry
  read_count(VH_EV_RSP_STRAY, strays);
  clear_log();
  nd[6].forge_rsp(done_htid, VH_ST_I);
  nd[6].forge_rsp(9'h1c7, VH_ST_SC);
  settle();
  expect_count(VH_EV_RSP_STRAY, strays + 2, "SnpResps that name no job");
  expect_rsp_stray_log(6, done_htid, "SnpResp for a freed tracker");
  expect_rsp_stray_log(6, 9'h1c7, "SnpResp for an idle back-invalidation entry");
  readback_nosnp(33, x);
  readback_nosnp(33, y);
  env.finish();
endtask

// SnpData owed after the timeout
// ---------------------------------------------------------------------------

// Send one withheld SnpData beat of a node, by its beat field
function void send_held_beat(int n, bit beat);
  foreach (nd[n].held_dat[i]) begin
    dat_t d = dat_unpack(nd[n].held_dat[i]);
    if (d.beat == beat) env.mesh.send(CH_DAT, n, nd[n].held_dat[i]);
  end
endfunction

// The owner in SD answers the SnpUnique of a ReadUnique on time but holds its SnpData, so
// the timeout closes the data wait and core 0 owes both beats. Slow reads then take every
// other tracker, and a writeback must be retried until the debt is paid. Core 0 pays both beats at once (order 0), beat 1 and then
// beat 0 (order 1), or beat 0 twice and then beat 1 (order 2). Copies of the beats then
// come while the next writeback in the tracker waits for its data, and every beat must be
// dropped as a stray.
task wait_dbid(vh_tb_txn t, int cycles);
  longint limit = env.now + cycles;
  while (!t.got_dbid && env.now < limit) @(posedge env.vif.clk);
endtask

task data_after_reuse_round(int order);
  line_t x = env.line_at(930 + order, 54);
  line_t probes[2];
  bit [8:0] htid;
  vh_tb_txn t;
  vh_tb_txn probe;
  vh_tb_txn w;
  fbits_t owed[$];
  dat_t beat;
  longint last;
  int prior;
  int strays;
  int extra = (order == 2) ? 1 : 0;
  bit [31:0] fenced;
  string what = $sformatf("SnpData debt paid in order %0d", order);
  foreach (probes[j]) begin
    probes[j] = env.line_at(940 + 4 * order + j, 54);
    own_dirty(7, probes[j]);
  end
  own_dirty(0, x);
  read_expect(5, x, VH_ST_SC, 0, "sharer beside a dirty owner");
  settle();
  read_count(VH_EV_DAT_STRAY, strays);
  clear_log();

  // Timeout between 3,585 and 3,840 cycles after the snoop job ends
  timeouts_now(prior);
  set_timeout(256, 15);
  nd[0].hold_data_next = 1;
  env.chk.home_begin(x);
  t = nd[3].read_unique(x);
  t.expect_poison = 1;
  while (!(nd[0].held_dat.size() == 2 && nd[0].rsp_sent_at > t.t_issue && nd[5].rsp_sent_at >
           t.t_issue))
    @(posedge env.vif.clk);
  last = nd[0].rsp_sent_at > nd[5].rsp_sent_at ? nd[0].rsp_sent_at : nd[5].rsp_sent_at;
  beat = dat_unpack(nd[0].held_dat[0]);
  htid = beat.htid;
  owed = nd[0].held_dat;
  while (env.now < last + 3300) @(posedge env.vif.clk);
  expect_that(!t.done, {what, ": ReadUnique completed although its SnpData never came"});
  env.wait_done(t);
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, {what, ": data wait closed"});
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  occupy_trackers(80 + order, 1500);

  // Retried while core 0 owes
  probe = nd[7].evict_line(probes[0], WB_DIRTY);
  env.cycles(300);
  expect_that(probe.retries > 0 && !probe.done, {
              what, ": writeback got a tracker while core 0 owed both SnpData beats"});

  // Partial payment keeps the tracker out of use
  if (order == 0) begin
    nd[0].release_data();
  end else begin
    send_held_beat(0, order == 1);
    if (order == 2) begin
      env.cycles(10);
      send_held_beat(0, 0);
    end
    env.cycles(300);
    expect_that(!probe.done, $sformatf(
                "%s: writeback got a tracker while core 0 owed SnpData beat %0d", what, order != 1
                ));
    send_held_beat(0, order != 1);
    nd[0].held_dat.delete();
  end
  wait_probe(probe, 1500);
  expect_probe_in(probe, htid, what);

  // Stale copies beside the next writeback in the tracker
  w = nd[7].evict_line(probes[1], WB_DIRTY);
  wait_dbid(w, 1500);
  env.cycles(order);
  foreach (owed[i]) env.mesh.send(CH_DAT, 0, owed[i]);
  wait_probe(w, 1500);
  expect_that(w.done && w.htid[5:0] == htid[5:0], $sformatf(
              "%s: second writeback got HTID %h, expected tracker %0d", what, w.htid, htid[5:0]));
  release_trackers();
  settle();
  env.chk.home_end(x, '0, 8'hff, t.t_issue);
  expect_count(VH_EV_DAT_STRAY, strays + 4 + extra, {what, ": late and copied beats"});
  expect_log_from(VH_EV_DAT_STRAY, 0, {3'(VH_DAT_SNP_DATA), 1'b0, 3'd0, htid}, 16'hf1ff, {
                  what, ": beat 0"});
  expect_log_from(VH_EV_DAT_STRAY, 0, {3'(VH_DAT_SNP_DATA), 1'b1, 3'd0, htid}, 16'hf1ff, {
                  what, ": beat 1"});
  env.reg_read(VH_REG_FENCE_CORES, fenced);
  expect_that(fenced == 0, $sformatf("%s: FENCE_CORES %h after the debt was paid", what, fenced));
  foreach (probes[j]) readback_nosnp(33, probes[j]);
  readback_nosnp(33, x);
endtask

task t_snp_data_after_reuse();
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  for (int k = 0; k < 3; k++) data_after_reuse_round(k);
  env.finish();
endtask

// Late answers beside back-invalidations of the same set
// ---------------------------------------------------------------------------

// Cores 1 and 2 share every line of one SF set. Core 2 answers a ReadUnique late, and misses
// of the set then back-invalidate the shared lines while that answer, and later one of the
// back-invalidations, are still owed.
task t_snp_late_bi_set();
  int set = 850;
  line_t lines[$];
  bit [8:0] htid;
  vh_tb_txn t;
  vh_tb_txn ts[$];
  int strays;
  bit served = 0;
  start();
  nd[1].l2_ways = 1000;
  nd[2].l2_ways = 1000;
  nd[9].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) lines.push_back(env.line_at(set, 20 + w));
  foreach (lines[w]) own_clean(1, lines[w]);
  foreach (lines[w]) read_expect(2, lines[w], VH_ST_SC, 1, "second reader");
  settle();
  read_count(VH_EV_RSP_STRAY, strays);

  late_sharer_of(lines[0], htid);
  set_timeout(64, 4);
  for (int m = 0; m < 20; m++) begin
    line_t l = env.line_at(set, 60 + m);
    if (m == 0) nd[2].lose_bi_next = 1;
    if (m == 8) nd[2].release_rsp();
    if (m >= 12 && !served && nd[2].lose_bi_next == 0) begin
      nd[2].serve_snoop(nd[2].lost_bi);
      served = 1;
    end
    lines.push_back(l);
    t = nd[4].read_shared(l);
    env.wait_done(t);
    env.cycles(env.rng.range(0, 30));
  end
  if (nd[2].lose_bi_next != 0) begin
    nd[2].lose_bi_next = 0;
    env.fail("no back-invalidation reached core 2 in 20 misses of its set");
  end
  if (!served) nd[2].serve_snoop(nd[2].lost_bi);
  settle();
  env.cycles(2000);
  settle();
  expect_count_min(VH_EV_RSP_STRAY, strays + 1, "late SnpResp beside back-invalidations");

  // A ReadUnique of each line leaves no other copy
  foreach (lines[k]) begin
    t = nd[9].read_unique(lines[k]);
    env.wait_done(t);
    for (int n = 1; n <= 4; n++)
    expect_that(nd[n].state(lines[k]) == VH_ST_I, $sformatf(
                "core %0d still holds line %h after a ReadUnique of core 9", n, lines[k]));
    ts.push_back(nd[9].evict_line(lines[k], WB_EVICT));
    env.wait_all(ts);
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// As late_sharer, for a line that cores 1 and 2 already share
task late_sharer_of(line_t x, output bit [8:0] htid);
  vh_tb_txn t;
  int prior;
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[2].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  env.wait_done(t);
  expect_that(nd[2].held_rsp.size() == 1, "the sharer was not snooped");
  htid = nd[2].held_snp[0].htid;
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "snoop job with a silent sharer");
endtask

// Random traffic with late answerers
// ---------------------------------------------------------------------------

// Eight cores answer half of their snoops of SC lines up to 2,000 cycles late, against a
// tracker timeout of about 500 cycles that no prompt answer comes near. Shared data and I/O
// writes to cached lines are weighted up, so that SC copies get snooped often.
task t_snp_late_random();
  int sets = 32;
  int len = 20000;
  int late = 0;
  int strays;
  int timeouts;
  void'($value$plusargs("sets=%d", sets));
  void'($value$plusargs("cycles=%d", len));
  env.mesh.limit = '{4, 6, 8};
  env.mesh.ret_delay_max = 6;
  start();
  set_timeout(64, 8);
  env.gen.build(sets, 256, 32, 16, 16);
  foreach (nd[n]) begin
    nd[n].l2_sets = 16;
    nd[n].l2_ways = 4;
    nd[n].max_out = 4;
    nd[n].snp_delay_max = 12;
    nd[n].qos = 2'(env.rng.range(0, 3));
    env.gen.rate_pct[n] = 8;
  end
  env.gen.w_core = '{20, 15, 45, 8, 8, 4};
  env.gen.cached_pct = 30;
  for (int k = 0; k < 8; k++) begin
    int n = env.rng.range(0, VH_CORE_N - 1);
    nd[n].late_pct  = 50;
    nd[n].late_min  = 50;
    nd[n].late_max  = 2000;
    nd[n].late_busy = 1;
  end
  env.mem.rd_lat_max = 120;
  env.mem.wr_lat_max = 120;
  env.gen.enable = 1;
  env.cycles(len);
  env.drain();
  foreach (nd[n]) late += nd[n].late_count;
  read_count(VH_EV_RSP_STRAY, strays);
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  $display("snp_late_random: %0d late SnpResps, RSP_STRAY %0d, TRK_TIMEOUT %0d", late, strays,
           timeouts);
  expect_that(late > 0, "no snoop was answered late");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Late answer to a live tracker
// ---------------------------------------------------------------------------

// Core 2's SnpResp arrives after the timeout has ended the snoop job, while the tracker still
// waits, with the same HTID, for a CompAck that the reader never sends. The answer is a
// stray, and core 2 stays listed.
task t_snp_late_live();
  line_t x = env.line_at(974, 55);
  bit [8:0] htid;
  vh_tb_txn t;
  int prior;
  int strays;
  int snoops;
  start();
  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  read_count(VH_EV_RSP_STRAY, strays);
  clear_log();
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[2].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  t.no_ack = 1;
  env.wait_done(t);
  htid = nd[2].held_snp[0].htid;
  expect_that(t.htid == htid, $sformatf(
              "CompData carries HTID %h, the snoop carried %h", t.htid, htid));
  env.cycles(20);
  nd[2].release_rsp();
  wait_timeout_after(prior + 1);
  settle();
  env.cycles(1000);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 2, "snoop job and CompAck closed by two timeouts");
  expect_count(VH_EV_RSP_STRAY, strays + 1, "SnpResp after its job ended");
  expect_rsp_stray_log(2, htid, "SnpResp after its job ended");
  snoops = snoops_of(2);
  t = nd[4].read_unique(x);
  env.wait_done(t);
  expect_that(snoops_of(2) > snoops, "core 2 was not snooped after its answer came late");
  env.finish();
endtask

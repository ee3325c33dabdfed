// Failed-node fence and unconfirmed lines, included in vh_tb_tests

localparam bit [11:0] FENCE_LIMIT_REG = 12'h02c;
localparam bit [11:0] FENCE_CORES_REG = 12'h030;
localparam bit [11:0] FENCE_IO_REG = 12'h034;
localparam int EV_FENCED = 30;
localparam int EV_FENCED_OWNER = 31;
localparam int FENCE_TICK = 256;
localparam int FENCE_FLOOR = 64;

// Fence register of the node's kind. An I/O agent's bit is at its index among the agents,
// which is also its node number modulo 32.
task read_fence_of(int n, output bit [31:0] fenced);
  bit [31:0] io;
  env.reg_read(FENCE_CORES_REG, fenced);
  if (n >= VH_CORE_N) begin
    env.reg_read(FENCE_IO_REG, io);
    fenced = io;
  end
endtask

task set_fence_limit(int ticks);
  env.apb_write(FENCE_LIMIT_REG, 32'(ticks));
endtask

// Earliest cycle count after its clock starts at which a node can be fenced
function int fence_earliest(int ticks);
  return (ticks - 1) * FENCE_TICK + 1;
endfunction

// Polls the fence register until node n is fenced or the wait runs out
task wait_fenced(int n, int limit, output longint at);
  bit [31:0] fenced = 0;
  longint give_up = env.now + limit;
  at = -1;
  while (!fenced[n%VH_CORE_N] && env.now < give_up) begin
    env.cycles(16);
    read_fence_of(n, fenced);
  end
  if (fenced[n%VH_CORE_N]) at = env.now;
endtask

// The fence of node n shows in its register, the log and the interrupt. Where other events
// fill the log ahead of it, only the count is checked.
task expect_fenced(int n, string what, bit in_log = 1);
  bit [31:0] fenced;
  bit [31:0] status;
  read_fence_of(n, fenced);
  expect_that(fenced[n%VH_CORE_N], $sformatf("%s: node %0d not in the fence register", what, n));
  if (in_log) expect_log_from(VH_EV_UNCONTAINED, n, 16'h8000, 16'hffff, {what, ": fence record"});
  else expect_count_min(VH_EV_UNCONTAINED, 1, {what, ": fence"});
  env.reg_read(VH_REG_RAS_STATUS, status);
  expect_that(status[VH_EV_UNCONTAINED], {what, ": RAS_STATUS shows no uncontained event"});
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'(1) << VH_EV_UNCONTAINED);
  env.cycles(2);
  expect_that(env.vif.irq === 1'b1, {what, ": irq low with the uncontained event enabled"});
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0);
endtask

task expect_none_fenced(string what);
  bit [31:0] cores;
  bit [31:0] io;
  env.reg_read(FENCE_CORES_REG, cores);
  env.reg_read(FENCE_IO_REG, io);
  expect_that(cores == 0 && io == 0, $sformatf(
              "%s: FENCE_CORES reads %h and FENCE_IO %h", what, cores, io));
endtask

// Cores k and n share x. A ReadUnique of core r then finds core n holding back its SnpResp,
// and a short tracker timeout ends the job, so core n owes that answer from then on.
task owe_snoop_resp(int n, int k, int r, line_t x, output bit [8:0] htid);
  vh_tb_txn t;
  int prior;
  own_clean(k, x);
  read_expect(n, x, VH_ST_SC, k, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 2);
  nd[n].hold_rsp_next = 1;
  t = nd[r].read_unique(x);
  env.wait_done(t);
  htid = nd[n].held_snp[0].htid;
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "snoop job closed with a silent sharer");
endtask

// A request from a fenced node gets an error completion and leaves the line alone
task fenced_request(int n, line_t line, string what);
  vh_tb_txn t = nd[n].read_shared(line);
  t.expect_err = 1;
  wait_probe(t, 2000);
  expect_that(t.done && t.err == VH_ERR_DERR, $sformatf(
              "%s: ReadShared of fenced core %0d ended %0d with err %0d", what, n, t.done, t.err));
endtask

// Silent core on a full SF set
// ---------------------------------------------------------------------------

// Core 0 holds every line of one SF set and stops answering for good. Cores 8 to 31 read new
// lines of the set while the random traffic runs on the other cores, so every miss of the set
// back-invalidates core 0. The slice must fence core 0 and carry on.
task t_fence_silent_storm();
  int set = 520;
  int next_tag = 200;
  int dropped;
  int snooped;
  line_t held[$];
  vh_tb_txn storm[$];
  longint at;
  start();
  set_timeout(64, 8);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'h0);
  set_fence_limit(FENCE_FLOOR);
  fill_sf_set(0, set, 20, 0, held);
  clear_log();
  nd[0].silent = 1;

  env.gen.build(32, 256, 32, 16, 16);
  foreach (nd[n]) begin
    nd[n].max_out = 3;
    env.gen.rate_pct[n] = (n < 8) ? 0 : 5;
  end
  env.gen.enable = 1;
  for (int n = 8; n < VH_CORE_N; n++) nd[n].l2_ways = 1000;
  for (int round = 0; round < 6; round++)
    for (int n = 8; n < VH_CORE_N; n++) begin
      storm.push_back(nd[n].read_shared(env.line_at(set, next_tag)));
      next_tag++;
      env.cycles(env.rng.range(0, 6));
    end
  wait_fenced(0, 150000, at);
  expect_that(at >= 0, "core 0 never fenced while it owed back-invalidation answers");
  nd[0].leave_coherence();
  env.cycles(64);
  snooped = nd[0].silent_snp.size();
  env.wait_all(storm);
  env.drain();

  // Nothing more reaches core 0, and what it sends now is dropped
  expect_that(nd[0].silent_snp.size() == snooped, $sformatf(
              "%0d snoops reached core 0 after its fence", nd[0].silent_snp.size() - snooped));
  expect_fenced(0, "silent core on a full SF set", 0);
  read_count(EV_FENCED, dropped);
  nd[0].wake();
  settle();
  expect_count(EV_FENCED, dropped + snooped, "answers of a fenced core");
  fenced_request(0, env.line_at(set, 900), "silent core on a full SF set");
  env.check_trackers_free();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// Dirty owner fenced with jobs in flight
// ---------------------------------------------------------------------------

// Core 3 holds lines dirty and owes a SnpResp from an older job. It then goes silent while a
// forwarding snoop, a ReadUnique, an atomic and a back-invalidation of its lines wait for it.
// At the fence each of them counts core 3 as having promised its data and sent none, so each
// line is served and stored poisoned and logged.
task t_fence_dirty_owner_inflight();
  int set = 530;
  line_t x = env.line_at(531, 60);
  line_t y = env.line_at(532, 60);
  line_t z = env.line_at(533, 60);
  line_t owed_line = env.line_at(534, 60);
  line_t victim = env.line_at(set, 900);
  line_t held[$];
  line_t bi_line;
  bit [8:0] htid;
  vh_tb_txn fwd;
  vh_tb_txn taker;
  vh_tb_txn amo;
  vh_tb_txn miss;
  vh_tb_txn t;
  longint at;
  int uncontained;
  int owners;
  bit found;
  start();
  set_fence_limit(FENCE_FLOOR);
  own_dirty(3, x);
  own_dirty(3, y);
  own_dirty(3, z);
  fill_sf_set(3, set, 20, 1, held);
  owe_snoop_resp(3, 4, 5, owed_line, htid);
  read_count(VH_EV_UNCONTAINED, uncontained);
  read_count(EV_FENCED_OWNER, owners);
  clear_log();

  // Timeouts of about 19,000 cycles, so the fence comes first
  set_timeout(1280, 15);
  nd[3].silent = 1;
  nd[3].leave_coherence();
  foreach (held[k]) env.chk.home_begin(held[k]);
  env.chk.home_begin(x);
  env.chk.home_begin(y);
  env.chk.home_begin(z);
  fwd = nd[7].read_shared(x);
  fwd.expect_poison = 1;
  taker = nd[8].read_unique(y);
  taker.expect_poison = 1;
  amo = nd[33].atomic(VH_REQ_ATOM_ADD, addr_of(z), 3'd3, 64'd1, 64'd0);
  miss = nd[10].read_shared(victim);
  env.cycles(200);
  expect_that(!fwd.done && !taker.done && !amo.done,
              "a job on core 3's lines ended before the fence");

  wait_fenced(3, 200000, at);
  expect_that(at >= 0, "core 3 never fenced while it owed a SnpResp");
  load = '{fwd, taker, amo, miss};
  env.wait_all(load);
  expect_that(fwd.psn == 8'hff, $sformatf("forwarding snoop: poison %b", fwd.psn));
  expect_that(taker.psn == 8'hff && is_unique(taker.resp), $sformatf(
              "ReadUnique: poison %b, granted %s", taker.psn, st_name(taker.resp)));
  expect_that(amo.psn[0], $sformatf("atomic: poison %b", amo.psn));
  settle();
  env.chk.home_end(x, '0, 8'hff, fwd.t_issue);
  env.chk.home_end(y, '0, 8'hff, taker.t_issue);
  env.chk.home_end(z, '0, 8'hff, amo.t_issue);

  // The victim of the miss is one of core 3's lines, stored poisoned in the LLC once the
  // entry's data wait has run out
  found = 0;
  for (int i = 0; i < 3000 && !found; i++) begin
    env.cycles(20);
    foreach (held[k]) if (env.arrays.llc_dirty(held[k])) found = 1;
  end
  expect_that(found, "no line of core 3's set reached the LLC after its back-invalidation");
  bi_line = held[0];
  foreach (held[k])
    if (env.arrays.llc_dirty(held[k])) begin
      bi_line = held[k];
      env.chk.home_end(held[k], '0, 8'hff, miss.t_issue);
    end else env.chk.home_abort(held[k]);
  t = nd[33].read_nosnp(addr_of(bi_line), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("back-invalidated line of core 3: poison %b", t.psn));
  t = nd[33].read_nosnp(addr_of(z), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("atomic's line after the fence: poison %b", t.psn));

  expect_fenced(3, "dirty owner with jobs in flight");
  expect_count_min(VH_EV_UNCONTAINED, uncontained + 2, "fence and the back-invalidated line");
  expect_count(EV_FENCED_OWNER, owners + 4, "jobs with a fenced owner");
  expect_log(EV_FENCED_OWNER, addr_of(x), 16'h0, 16'h0100, "forwarding snoop to the fenced owner");
  expect_log(EV_FENCED_OWNER, addr_of(y), 16'h0, 16'h0100, "ReadUnique of the fenced owner's line");
  expect_log(EV_FENCED_OWNER, addr_of(z), 16'h0, 16'h0100, "atomic on the fenced owner's line");
  expect_log(EV_FENCED_OWNER, addr_of(bi_line), 16'h0100, 16'h0100,
             "back-invalidation of the fenced owner");
  expect_log(VH_EV_UNCONTAINED, addr_of(bi_line), 16'h0, 16'h0,
             "poisoned line of the back-invalidation");
  env.finish();
endtask

// Many timeouts from one silent core
// ---------------------------------------------------------------------------

// Core 5 shares 64 lines with core 6 and stops answering. ReadUniques of all 64 lines time out
// on core 5, so every tracker is owed an answer. The fence must give all 64 back.
task t_fence_timeouts_64();
  line_t lines[$];
  vh_tb_txn ts[$];
  vh_tb_txn after[$];
  longint at;
  int prior;
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  nd[5].l2_ways = 1000;
  nd[6].l2_ways = 1000;
  for (int k = 0; k < VH_TRK_N; k++) begin
    line_t l = env.line_at(300 + k, 70);
    lines.push_back(l);
    ts.push_back(nd[5].read_shared(l));
  end
  env.wait_all(ts);
  ts.delete();
  foreach (lines[k]) ts.push_back(nd[6].read_shared(lines[k]));
  env.wait_all(ts);
  ts.delete();
  settle();
  timeouts_now(prior);
  set_timeout(64, 4);
  set_fence_limit(FENCE_FLOOR);
  nd[5].silent = 1;
  nd[5].leave_coherence();
  foreach (lines[k]) ts.push_back(nd[8+k%24].read_unique(lines[k]));
  wait_fenced(5, 200000, at);
  expect_that(at >= 0, "core 5 never fenced after its snoops timed out");
  env.wait_all(ts);
  settle();
  expect_count(VH_EV_TRK_TIMEOUT, prior + VH_TRK_N, "ReadUniques closed on a silent sharer");

  // Every tracker is free again, and 64 new requests go in without a retry
  env.check_trackers_free();
  for (int k = 0; k < VH_TRK_N; k++)
    after.push_back(nd[8+k%24].read_shared(env.line_at(400 + k, 70)));
  env.wait_all(after);
  foreach (after[k])
    expect_that(after[k].retries == 0, $sformatf("%s retried after the fence", after[k].describe()
                ));
  expect_fenced(5, "64 timeouts from one silent core", 0);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Upgrade of an unconfirmed line
// ---------------------------------------------------------------------------

// Cores 3 and 9 share x, and core 9 drops its copy silently. Core 9's ReadUnique snoops core
// 3, which drops the line but answers only after the timeout, so core 3 stays listed and x is
// unconfirmed. Core 9 writes x, core 3 answers, and core 3's Upgrade of x must then be served
// as a ReadUnique with core 9's data. With retried set the Upgrade is retried while every
// tracker is busy and its grant is held back until the late answer is in. Otherwise it waits
// in the line's chain behind the ReadUnique and passes as soon as that frees.
task upgrade_unconfirmed(bit retried);
  line_t x = env.line_at(610 + retried, 75);
  string what = retried ? "retried Upgrade" : "Upgrade waiting in the chain";
  vh_tb_txn ru;
  vh_tb_txn up;
  int prior;
  own_clean(9, x);
  read_expect(3, x, VH_ST_SC, 9, "second reader of a clean line");
  nd[9].silent_drop(x);
  settle();
  timeouts_now(prior);

  // Timeout about 3,700 cycles, slow reads 1,500 in each of two rounds of AXI slots
  set_timeout(256, 15);
  if (retried) begin
    occupy_trackers(90, 1500);
    nd[3].hold_grants = 1;
  end
  nd[3].hold_rsp_next = 1;
  ru = nd[9].read_unique(x);
  while (ru.t_wire < 0) @(posedge env.vif.clk);
  env.cycles(8);
  up = nd[3].upgrade(x);
  if (retried) begin
    while (up.retries == 0 && !up.done) @(posedge env.vif.clk);
    expect_that(!up.done, {what, ": Upgrade served with every tracker busy"});
  end
  env.wait_done(ru);
  nd[9].write_local(x);
  wait_timeout_after(prior);
  nd[3].release_rsp();
  if (retried) begin
    while (nd[3].held_grants.size() == 0) @(posedge env.vif.clk);
    env.cycles(20);
    nd[3].hold_grants = 0;
    nd[3].send_req(nd[3].held_grants.pop_front());
  end
  env.wait_done(up);
  expect_that(up.beats == 2'b11, {what, ": Upgrade of an unconfirmed line served without data"});
  expect_that(up.resp == VH_ST_UD, $sformatf("%s: granted %s, expected UD", what, st_name(up.resp)
              ));
  expect_that(nd[9].state(x) == VH_ST_I, {what, ": core 9 still holds the line"});
  if (retried) release_trackers();
  settle();
  readback_nosnp(33, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

task t_ucl_upgrade_retried();
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  upgrade_unconfirmed(1);
  env.finish();
endtask

task t_ucl_upgrade_chained();
  start();
  upgrade_unconfirmed(0);
  env.finish();
endtask

// Upgrade from the owner of an unconfirmed line
// ---------------------------------------------------------------------------

// Core 3 owns x in SD beside sharer 5 and owes a SnpResp for another line. x itself is
// confirmed, so its Upgrade is served as usual and core 3 keeps its dirty bytes.
task owner_upgrade_confirmed();
  line_t x = env.line_at(620, 76);
  line_t y = env.line_at(621, 76);
  bit [8:0] htid;
  vh_tb_txn t;
  own_dirty(3, x);
  read_expect(5, x, VH_ST_SC, 3, "reader beside a dirty owner");
  owe_snoop_resp(3, 4, 6, y, htid);
  t = nd[3].upgrade(x);
  env.wait_done(t);
  expect_that(t.got_comp && t.beats == 0 && t.resp == VH_ST_UD, $sformatf(
              "Upgrade of a confirmed line by its owner: Comp %0d beats %b granted %s",
              t.got_comp,
              t.beats,
              st_name(
                  t.resp
              )
              ));
  nd[3].release_rsp();
  settle();
  readback_nosnp(33, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

// Cores 5 and 6 share x, and core 3's ReadUnique finds core 6 silent past the timeout, so x
// is unconfirmed with core 6 still listed. Core 3 writes x and core 8 reads it, which leaves
// core 3 as owner in SD. The Upgrade of core 3 must snoop core 3 itself with SnpUnique and
// use its dirty data, or poison the line when that data never comes.
task owner_upgrade_unconfirmed(bit with_data);
  line_t x = env.line_at(622 + with_data, 76);
  string what = with_data ? "owner Upgrade with its data" : "owner Upgrade without its data";
  vh_tb_txn t;
  int prior;
  own_clean(5, x);
  read_expect(6, x, VH_ST_SC, 5, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[6].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  env.wait_done(t);
  nd[3].write_local(x);
  wait_timeout_after(prior);
  nd[6].release_rsp();
  read_expect(8, x, VH_ST_SC, 3, "reader of the unconfirmed line");
  settle();
  expect_that(nd[3].state(x) == VH_ST_SD, {what, ": core 3 is not the owner in SD"});

  if (!with_data) begin
    nd[3].hold_data_next = 1;
    env.chk.home_begin(x);
  end
  t = nd[3].upgrade(x);
  if (!with_data) t.expect_poison = 1;
  env.wait_done(t);
  expect_that(nd[3].snp_seen[VH_SNP_UNIQUE[2:0]] > 0, {what, ": the owner was not snooped"});
  expect_that(t.beats == 2'b11 && t.resp == VH_ST_UD, $sformatf(
              "%s: CompData beats %b granted %s", what, t.beats, st_name(t.resp)));
  if (with_data)
    expect_that(t.psn == 0, $sformatf("%s: poison %b on the owner's own data", what, t.psn));
  else begin
    expect_that(t.psn == 8'hff, $sformatf("%s: poison %b", what, t.psn));
    settle();
    env.chk.home_end(x, '0, 8'hff, t.t_issue);
    nd[3].release_data();
  end
  expect_that(nd[5].state(x) == VH_ST_I && nd[8].state(x) == VH_ST_I, {
              what, ": a sharer kept the line"});
  settle();
  readback_nosnp(33, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

task t_ucl_owner_upgrade();
  int part = -1;
  void'($value$plusargs("part=%d", part));
  start();
  if (part < 0 || part == 0) owner_upgrade_confirmed();
  if (part < 0 || part == 1) owner_upgrade_unconfirmed(1);
  if (part < 0 || part == 2) owner_upgrade_unconfirmed(0);
  env.finish();
endtask

// Fence limit
// ---------------------------------------------------------------------------

// Cores 1 and 2 share x, and core 3's ReadUnique snoops both. Core 2 answers only after the
// tracker timeout, the given number of cycles after the test has seen that timeout counted.
// With hold set, the slice has a single SNP credit, which the snoop to core 1 takes, and the
// mesh then keeps it back for 20,000 cycles, so the snoop to core 2 waits in egress. The
// timeout is then made longer than that wait, so the job is still open when the snoop leaves.
task late_answer(line_t x, int cycles, bit hold, string what);
  vh_tb_txn t;
  longint left;
  int prior;
  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  if (hold) set_timeout(2048, 15);
  else set_timeout(64, 2);
  nd[2].hold_rsp_next = 1;
  if (hold) env.mesh.hold_until[OUT_SNP] = env.now + 20000;
  t = nd[3].read_unique(x);
  while (nd[2].held_rsp.size() == 0) @(posedge env.vif.clk);
  left = env.now;
  if (hold)
    expect_that(left - t.t_issue > 15000, $sformatf(
                "%s: the snoop to core 2 left %0d cycles after the request", what, left - t.t_issue
                ));
  env.wait_done(t);
  wait_timeout_after(prior);

  // The debt started at the timeout, at most 24 cycles before the count was read
  left = env.now;
  while (env.now < left + cycles) @(posedge env.vif.clk);
  nd[2].release_rsp();
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

// At the smallest limit, answers that come just inside it never fence their core, however
// long their snoops waited for egress credit
task t_fence_limit_floor();
  bit [31:0] limit;
  env.mesh.limit[OUT_SNP] = 0;
  start();
  env.mesh.limit[OUT_SNP] = 1;
  env.mesh.owed[OUT_SNP].push_back(env.now);
  set_fence_limit(0);
  env.reg_read(FENCE_LIMIT_REG, limit);
  expect_that(limit == FENCE_FLOOR, $sformatf(
              "FENCE_LIMIT written 0 reads %0d, expected %0d", limit, FENCE_FLOOR));
  late_answer(env.line_at(640, 77), fence_earliest(FENCE_FLOOR) - 80, 0, "answer inside the limit");
  late_answer(env.line_at(641, 77), fence_earliest(FENCE_FLOOR) - 80, 1,
              "answer inside the limit after a long egress wait");
  expect_none_fenced("answers inside the smallest limit");
  read_expect(2, env.line_at(642, 77), VH_ST_UC, -1, "read of a core answering inside the limit");
  env.finish();
endtask

// A lower limit written while an answer is owed applies only to clocks that start later
task t_fence_limit_lowered();
  line_t x = env.line_at(650, 78);
  bit [8:0] htid;
  vh_tb_txn t;
  longint left;
  longint at;
  int prior;
  start();
  set_fence_limit(4 * FENCE_FLOOR);
  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 2);
  nd[2].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  while (nd[2].held_rsp.size() == 0) @(posedge env.vif.clk);
  left = env.now;
  env.wait_done(t);
  wait_timeout_after(prior);
  set_fence_limit(FENCE_FLOOR);
  while (env.now < left + 2 * fence_earliest(FENCE_FLOOR)) @(posedge env.vif.clk);
  nd[2].release_rsp();
  settle();
  expect_none_fenced("answer past the lowered limit but inside the old one");

  // A clock that starts after the write runs to the new limit
  owe_snoop_resp(2, 1, 4, env.line_at(651, 78), htid);
  wait_fenced(2, 2 * fence_earliest(FENCE_FLOOR), at);
  expect_that(at >= 0, "core 2 not fenced past the lowered limit");
  nd[2].leave_coherence();
  nd[2].release_rsp();
  settle();
  expect_fenced(2, "debt after the limit was lowered");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Late data after reuse
// ---------------------------------------------------------------------------

// Core 0 owns x in SD, answers the SnpUnique of a ReadUnique on time, and holds its SnpData
// until the timeout has closed the wait. The tracker must stay out of use while the data is
// owed, so four later writebacks, each of which needs it, wait. The beats then arrive, the
// writebacks go through, and an atomic on a line owned by core 0 must not take them.
task late_snoop_data_round(bit fence);
  line_t x = env.line_at(660 + fence, 79);
  line_t z = env.line_at(662 + fence, 79);
  line_t probes[$];
  bit [8:0] htid;
  vh_tb_txn t;
  vh_tb_txn w[$];
  vh_tb_txn amo;
  dat_t beat;
  longint at;
  longint answered_at;
  int prior;
  int dropped;
  string what = fence ? "SnpData after the fence" : "SnpData after four frees";
  for (int j = 0; j < 4; j++) begin
    probes.push_back(env.line_at(664 + 4 * fence + j, 79));
    own_dirty(7, probes[j]);
  end
  own_dirty(0, z);
  own_dirty(0, x);
  read_expect(5, x, VH_ST_SC, 0, "sharer beside a dirty owner");
  settle();
  clear_log();
  timeouts_now(prior);
  set_fence_limit(FENCE_FLOOR);

  // Timeout between 3,585 and 3,840 cycles after the snoop job ends. The slow reads start
  // shortly before it, so the owed tracker is the only one that frees.
  set_timeout(256, 15);
  nd[0].hold_data_next = 1;
  env.chk.home_begin(x);
  t = nd[3].read_unique(x);
  t.expect_poison = 1;
  while (!(nd[0].held_dat.size() == 2 && nd[0].rsp_sent_at > t.t_issue && nd[5].rsp_sent_at >
           t.t_issue))
    @(posedge env.vif.clk);
  answered_at = nd[0].rsp_sent_at > nd[5].rsp_sent_at ? nd[0].rsp_sent_at : nd[5].rsp_sent_at;
  beat = dat_unpack(nd[0].held_dat[0]);
  htid = beat.htid;
  while (env.now < answered_at + 3300) @(posedge env.vif.clk);
  occupy_trackers(95 + fence, 1500);
  env.wait_done(t);
  wait_timeout_after(prior);

  // Four writebacks that each need a tracker
  foreach (probes[j]) w.push_back(nd[7].evict_line(probes[j], WB_DIRTY));
  env.cycles(400);
  foreach (w[j])
    expect_that(!w[j].done, $sformatf(
                "%s: writeback %0d took the tracker that core 0 owes data", what, j));
  if (fence) begin
    wait_fenced(0, 40000, at);
    expect_that(at >= 0, {what, ": core 0 not fenced"});
    nd[0].leave_coherence();
  end
  read_count(EV_FENCED, dropped);
  nd[0].release_data();
  env.wait_all(w);
  if (!fence) begin
    env.chk.home_begin(z);
    amo = nd[33].atomic(VH_REQ_ATOM_ADD, addr_of(z), 3'd3, 64'd1, 64'd0);
    amo.home_write = 1;
    env.wait_done(amo);
  end
  release_trackers();
  settle();
  env.chk.home_end(x, '0, 8'hff, t.t_issue);
  foreach (probes[j]) readback_nosnp(33, probes[j]);
  if (fence) begin
    expect_fenced(0, what);
    expect_count(EV_FENCED, dropped + 2, {what, ": beats of the fenced core"});
  end else readback_nosnp(33, z);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

// An I/O agent holds the WrData of a full WriteNoSnp past the timeout. The tracker stays out
// of use until the beats come, and the later writebacks then go through.
task late_write_data_round(bit fence);
  line_t x = env.line_at(680 + fence, 80);
  line_t probes[$];
  ldata_t d;
  vh_tb_txn t;
  vh_tb_txn w[$];
  longint at;
  int prior;
  int dropped;
  string what = fence ? "WrData after the fence" : "WrData after four frees";
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  for (int j = 0; j < 4; j++) begin
    probes.push_back(env.line_at(684 + 4 * fence + j, 80));
    own_dirty(7, probes[j]);
  end
  settle();
  clear_log();
  timeouts_now(prior);
  set_fence_limit(FENCE_FLOOR);
  set_timeout(256, 15);
  nd[34].hold_wrdata_next = 1;
  env.chk.home_begin(x);
  t = nd[34].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  while (nd[34].held_wrdata.size() < 2) @(posedge env.vif.clk);
  env.cycles(3300);
  occupy_trackers(97 + fence, 1500);
  wait_timeout_after(prior);
  foreach (probes[j]) w.push_back(nd[7].evict_line(probes[j], WB_DIRTY));
  env.cycles(400);
  foreach (w[j])
    expect_that(!w[j].done, $sformatf(
                "%s: writeback %0d took the tracker that node 34 owes data", what, j));
  if (fence) begin
    wait_fenced(34, 40000, at);
    expect_that(at >= 0, {what, ": node 34 not fenced"});
  end
  read_count(EV_FENCED, dropped);
  nd[34].release_wrdata();
  env.wait_all(w);
  release_trackers();
  settle();
  env.chk.home_end(x, '0, 8'hff, t.t_issue);
  foreach (probes[j]) readback_nosnp(33, probes[j]);
  readback_nosnp(33, x);
  if (fence) begin
    expect_fenced(34, what);
    expect_count(EV_FENCED, dropped + 2, {what, ": beats of the fenced agent"});
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

task t_fence_late_data_reuse();
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  late_snoop_data_round(0);
  late_write_data_round(0);
  env.finish();
endtask

task t_fence_late_data_fenced();
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  late_snoop_data_round(1);
  late_write_data_round(1);
  env.finish();
endtask

// Exclusive monitors against back-invalidations, other requests and unlisted owners,
// included in vh_tb_tests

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

// Owners that answer without data beside late sharers, included in vh_tb_tests

// Cores s and l read x, and core o takes it unique while l holds back its SnpResp past the
// timeout, so o is the owner in U with l still listed. l's late answer pays its debt. Core r
// then takes x unique, which snoops o and l. Owner o held the line clean and answers I with
// dhome clear at once, and l is late again. Core o owes nothing.
task clean_owner_beside_late_sharer(line_t x, int s, int l, int o, int r);
  vh_tb_txn t;
  int prior;
  own_clean(s, x);
  read_expect(l, x, VH_ST_SC, s, "second reader of a clean line");
  settle();

  timeouts_now(prior);
  nd[l].hold_rsp_next = 1;
  t = nd[o].read_unique(x);
  env.wait_done(t);
  expect_grant(t, VH_ST_UC, "ReadUnique beside a late sharer");
  wait_timeout_after(prior);
  nd[l].release_rsp();
  settle();

  timeouts_now(prior);
  nd[l].hold_rsp_next = 1;
  t = nd[r].read_unique(x);
  env.wait_done(t);
  expect_that(nd[o].state(x) == VH_ST_I, $sformatf("core %0d kept line %h", o, x));
  wait_timeout_after(prior);
  nd[l].release_rsp();
  settle();
endtask

// Four lines, each with its own clean owner, and then longer than a fence limit of quiet
task t_owner_debt_clean_answer();
  int uncontained;
  int owners[$];
  vh_tb_txn ts[$];
  start();
  set_fence_limit(FENCE_FLOOR);
  set_timeout(64, 2);
  read_count(VH_EV_UNCONTAINED, uncontained);
  for (int k = 0; k < 4; k++) begin
    clean_owner_beside_late_sharer(env.line_at(640 + k, 96), 10 + k, 14 + k, 18 + k, 22 + k);
    owners.push_back(18 + k);
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  env.cycles(fence_earliest(FENCE_FLOOR) + 2 * FENCE_TICK);
  expect_none_fenced("owners that answered without data beside late sharers");
  expect_count(VH_EV_UNCONTAINED, uncontained, "owners that answered without data");
  foreach (owners[k]) ts.push_back(nd[owners[k]].read_shared(env.line_at(650 + k, 96)));
  env.wait_all(ts);
  env.finish();
endtask

// The random traffic of snp_late_random with the smallest fence limit, run for longer than
// the limit. Late answers come within 2,000 cycles, so no core may ever be fenced.
task t_owner_debt_random();
  int sets = 32;
  int len = 24000;
  int late = 0;
  bit [31:0] cores;
  void'($value$plusargs("sets=%d", sets));
  void'($value$plusargs("cycles=%d", len));
  env.mesh.limit = '{4, 6, 8};
  env.mesh.ret_delay_max = 6;
  start();
  set_fence_limit(FENCE_FLOOR);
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

  // A fenced core's next request would fail on its error completion, so we look first
  for (int done = 0; done < len + fence_earliest(FENCE_FLOOR); done += 1000) begin
    if (done >= len) env.gen.enable = 0;
    env.cycles(1000);
    env.reg_read(VH_REG_FENCE_CORES, cores);
    expect_that(cores == 0, $sformatf(
                "FENCE_CORES reads %h at cycle %0d of late-sharer traffic", cores, done + 1000));
  end
  env.drain();
  foreach (nd[n]) late += nd[n].late_count;
  expect_that(late > 0, "no snoop was answered late");
  expect_none_fenced("late-sharer traffic");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

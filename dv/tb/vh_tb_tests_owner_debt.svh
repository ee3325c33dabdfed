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

// Twelve rounds on lines of four sets, each with its own owner o (cores 8 to 19) and taker r
// (cores 20 to 31), and sharers s and l drawn from cores 0 to 7. The owner writes the line
// or keeps it clean, the late sharer answers 0 to 1,500 cycles after each timeout, and the
// taker finds it late or on time, as the seed draws. No core may be fenced.
task t_owner_debt_random();
  int pool[$];
  int owners[$];
  vh_tb_txn ts[$];
  vh_tb_txn t;
  int uncontained;
  int prior;
  start();
  set_fence_limit(FENCE_FLOOR);
  set_timeout(64, 2);
  read_count(VH_EV_UNCONTAINED, uncontained);
  for (int n = 0; n < 8; n++) pool.push_back(n);
  for (int round = 0; round < 12; round++) begin
    line_t x = env.line_at(670 + round % 4, 98 + round / 4);
    int o = 8 + round;
    int r = 20 + round;
    int s;
    int l;
    bit late;
    s = pool[env.rng.range(0, pool.size()-1)];
    do l = pool[env.rng.range(0, pool.size()-1)]; while (l == s);
    owners.push_back(o);
    own_clean(s, x);
    read_expect(l, x, VH_ST_SC, s, "second reader of a clean line");
    settle();

    timeouts_now(prior);
    nd[l].hold_rsp_next = 1;
    t = nd[o].read_unique(x);
    env.wait_done(t);
    if (env.rng.chance(40)) nd[o].write_local(x);
    wait_timeout_after(prior);
    env.cycles(env.rng.range(0, 1500));
    nd[l].release_rsp();
    settle();

    timeouts_now(prior);
    late = env.rng.chance(75);
    if (late) nd[l].hold_rsp_next = 1;
    t = nd[r].read_unique(x);
    env.wait_done(t);
    if (late) begin
      wait_timeout_after(prior);
      env.cycles(env.rng.range(0, 1500));
      nd[l].release_rsp();
    end
    settle();
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  env.cycles(fence_earliest(FENCE_FLOOR) + 2 * FENCE_TICK);
  expect_none_fenced("owners beside late sharers");
  expect_count(VH_EV_UNCONTAINED, uncontained, "owners beside late sharers");
  foreach (owners[k]) ts.push_back(nd[owners[k]].read_shared(env.line_at(680 + k, 98)));
  env.wait_all(ts);
  env.finish();
endtask

// Acceptance beside owed grants and the grant slot limit, on the qos_order model

// Every grant slot ends up taken by an unused grant, with the trackers of each class known.
// fill[c] reads hold all 64 trackers and burst[c] reads are retried, one per core. Trackers are
// then freed from the classes in turn, freed[c] from class c, one grant after each. Counts are
// for 32 slots and scale with +grant_max.
task room_setup(string name, int aging, int fill[4], int burst[4], int freed[4], int first_gap = 0,
                bit [15:0] reclaim = 16'hffff);
  int left[4];
  int node = 0;
  bit busy = 1;
  vh_tb_txn ts[$];
  order_begin(name, {4{1'b0, VH_RST_QOS_SHARE}}, aging);
  if (reclaim != VH_RST_GRANT_RECLAIM) env.apb_write(VH_REG_GRANT_RECLAIM, 32'(reclaim));
  order_fill(fill);
  for (int n = 0; n < VH_CORE_N; n++) nd[n].hold_grants = 1;

  // Burst
  for (int c = 0; c < 4; c++)
    for (int k = 0; k < burst[c] * order_grant_max / 32; k++)
      ts.push_back(order_read(node++ % VH_CORE_N, c));
  order_expect_retried(ts);
  env.cycles(20);

  // One grant per free
  for (int c = 0; c < 4; c++) left[c] = freed[c] * order_grant_max / 32;
  while (busy) begin
    busy = 0;
    for (int c = 0; c < 4; c++)
    if (left[c] > 0) begin
      order_release(c);
      left[c]--;
      busy = 1;
      order_settle($sformatf("after a class %0d tracker was freed", c));
      if (order_grants == 1) env.cycles(first_gap);
    end
  end
  expect_that(order_held_grants() == order_grant_max && order_node.size() == 0, $sformatf(
              "%s: %0d grants held unused and %0d retries queued after the set-up, expected %0d and 0",
              name,
              order_held_grants(),
              order_node.size(),
              order_grant_max
              ));
endtask

// Retry each class in turn, while no tracker is free
task room_owe(int classes[$]);
  foreach (classes[i])
    order_expect(env.rng.range(0, VH_CORE_N - 1), classes[i], 0, "every tracker held");
endtask

task room_free(int c, int count);
  repeat (count) order_release(c);
  env.cycles(50);
endtask

// Hand back the held grants, oldest first, then free one tracker at a time until no retry waits
task room_drain();
  int nodes[$];
  bit stepped = 1;
  longint t0;
  for (int n = 0; n < VH_CORE_N; n++) begin
    nd[n].hold_grants = 0;
    if (nd[n].held_grants.size() > 0) nodes.push_back(n);
  end
  nodes.sort() with (order_first_grant[item]);
  foreach (nodes[i]) begin
    while (nd[nodes[i]].held_grants.size() > 0)
    nd[nodes[i]].send_req(nd[nodes[i]].held_grants.pop_front());
    env.cycles(1);
  end
  t0 = env.now;
  while (order_outstanding() > 0 && env.now - t0 < 2000) @(posedge env.vif.clk);
  order_settle("after the unused grants were taken");

  while (order_node.size() > 0 && stepped) begin
    int c = order_choose(0);
    t0 = env.now;
    while (c < 0 && env.now - t0 < 500) begin
      @(posedge env.vif.clk);
      c = order_choose(0);
    end
    stepped = c >= 0;
    if (stepped) begin
      order_release(c);
      order_settle($sformatf("after a class %0d tracker was freed", c));
    end
  end
  expect_that(order_node.size() == 0, $sformatf(
              "%s: %0d retries still queued with no free that would grant one;%s",
              order_name,
              order_node.size(),
              order_state()
              ));
endtask

// Every class holds 16 trackers, 8 of them for unused grants, so the pool is full
task room_even(string name, int aging);
  int fill [4] = '{16, 16, 16, 16};
  int burst[4] = '{8, 8, 8, 8};
  room_setup(name, aging, fill, burst, burst);
endtask

// Class 3 holds 40 trackers, 32 of them for unused grants, and the other classes their shares
task room_class3(string name, int first_gap = 0, bit [15:0] reclaim = 16'hffff);
  int fill [4] = '{8, 8, 8, 40};
  int burst[4] = '{0, 0, 0, 32};
  room_setup(name, VH_RST_QOS_AGING, fill, burst, burst, first_gap, reclaim);
endtask

// Class 1 holds 12 trackers and the classes 20 beyond their shares, so 12 pool trackers are
// free. With 5 grants owed, new class 1 requests go in until the pool has no more free trackers
// than grants owed.
task t_accept_pool_room();
  int owe[$] = '{0, 1, 2, 3, 1};
  room_even("accept_pool_room", VH_RST_QOS_AGING);
  room_owe(owe);
  room_free(1, 4);
  room_free(2, 4);
  room_free(3, 4);
  for (int k = 0; k < 8; k++)
    order_expect(env.rng.range(0, VH_CORE_N - 1), 1, k < 7, $sformatf(
                 "pool %0d free beside 5 owed grants", 12 - k));
  room_drain();
  order_end(0, 0);
endtask

// The same trackers with 12 grants owed leave no room, so every class is retried. Five more
// free pool trackers let exactly one new request in.
task t_accept_pool_short();
  int owe [$] = '{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3};
  int late[$] = '{1, 0, 2, 3};
  room_even("accept_pool_short", VH_RST_QOS_AGING);
  room_owe(owe);
  room_free(1, 4);
  room_free(2, 4);
  room_free(3, 4);
  foreach (late[i])
    order_expect(env.rng.range(0, VH_CORE_N - 1), late[i], 0, "pool as free as the grants owed");
  room_free(0, 5);
  order_expect(env.rng.range(0, VH_CORE_N - 1), 2, 1, "pool one above the grants owed");
  order_expect(env.rng.range(0, VH_CORE_N - 1), 2, 0, "pool as free as the grants owed");
  room_drain();
  order_end(0, 0);
endtask

// The pool is full and class 0 is 3 below its share with 2 grants owed, so one new class 0
// request goes in and the next is retried, as are the other classes
task t_accept_own_share();
  int owe[$] = '{0, 1, 0, 1, 1};
  room_class3("accept_own_share");
  room_owe(owe);
  room_free(0, 3);
  order_expect(env.rng.range(0, VH_CORE_N - 1), 0, 1, "class 0 three below its share");
  order_expect(env.rng.range(0, VH_CORE_N - 1), 0, 0, "class 0 as far below as it is owed");
  order_expect(env.rng.range(0, VH_CORE_N - 1), 1, 0, "class 1 at its share, pool full");
  order_expect(env.rng.range(0, VH_CORE_N - 1), 2, 0, "class 2 at its share, pool full");
  room_drain();
  order_end(0, 0);
endtask

// With every slot held by an unused grant, two class 1 retries wait beside free trackers. One
// resend lets exactly one grant out, and the second waits for the oldest grant to be reclaimed.
task t_grant_limit();
  int owe[$] = '{1, 1};
  int newest = -1;
  int oldest = -1;
  longint t0;
  longint due;
  int reclaim = int'(VH_RST_GRANT_RECLAIM);

  // The first grant leaves well ahead of the rest, so that it alone is reclaimed
  room_class3("grant_limit", 200, VH_RST_GRANT_RECLAIM);
  room_owe(owe);
  room_free(3, 4);
  env.cycles(300);
  expect_that(order_grants == order_grant_max, $sformatf(
              "grant_limit: %0d grants sent with %0d unused before, expected none more",
              order_grants - order_grant_max,
              order_grant_max
              ));

  // One grant used
  for (int n = 0; n < VH_CORE_N; n++)
    if (nd[n].held_grants.size() > 0) begin
      if (newest < 0 || order_first_grant[n] > order_first_grant[newest]) newest = n;
      if (oldest < 0 || order_first_grant[n] < order_first_grant[oldest]) oldest = n;
    end
  nd[newest].send_req(nd[newest].held_grants.pop_front());
  t0 = env.now;
  while (order_grants == order_grant_max && env.now - t0 < 300) @(posedge env.vif.clk);
  expect_that(order_grants == order_grant_max + 1, "grant_limit: no grant after one was used");
  env.cycles(300);
  expect_that(
      order_grants == order_grant_max + 1, $sformatf(
      "grant_limit: %0d grants after one was used, expected one", order_grants - order_grant_max));

  // One grant reclaimed
  // The model counts the reclaim two cycles early, because the watch samples at the negative
  // edge, and the grant time check below catches a grant that leaves before it
  due = order_first_grant[oldest] + reclaim + 3;
  while (order_grants == order_grant_max + 1 && env.now < due + 300) begin
    if (env.now >= due - 2 && order_reclaimed == 0) order_reclaimed = 1;
    @(posedge env.vif.clk);
  end
  expect_that(order_grants == order_grant_max + 2,
              "grant_limit: no grant after the oldest was reclaimed");
  expect_that(order_last_grant >= due, $sformatf(
              "grant_limit: grant in cycle %0d, before the oldest unused grant is reclaimed in cycle %0d",
              order_last_grant,
              due
              ));
  env.note($sformatf(
           "grant_limit: oldest grant reclaimed in cycle %0d, next grant in cycle %0d",
           due,
           order_last_grant
           ));
  room_drain();
  order_end(1, 1);
endtask

// Queued retries of mixed classes wait for grant slots while the pool has room for all of them,
// so new requests go in beside them. Each held grant used lets one grant out, and no retry may
// be passed by more than QOS_AGING younger ones meanwhile.
task t_accept_aging();
  int owe[$] = '{0, 3, 3, 1, 0, 3, 2, 3};
  int nodes[$];
  int accepted = 0;
  int tried = 0;
  room_even("accept_aging", 2);
  room_owe(owe);
  for (int c = 0; c < 4; c++) room_free(c, 4);
  for (int n = 0; n < VH_CORE_N; n++) if (nd[n].held_grants.size() > 0) nodes.push_back(n);
  nodes.sort() with (order_first_grant[item]);

  // New requests beside the first twelve grants, until the pool is as free as the grants owed
  while (order_node.size() > 0 && nodes.size() > 0) begin
    int n = nodes.pop_front();
    if (tried < 12) begin
      bit ok;
      order_try(env.rng.range(0, VH_CORE_N - 1), tried % 4, ok);
      accepted += ok;
      tried++;
    end
    nd[n].send_req(nd[n].held_grants.pop_front());
    if (nd[n].held_grants.size() > 0) nodes.push_back(n);
    order_settle("after an unused grant was taken");
  end
  env.note($sformatf(
           "accept_aging: %0d of %0d new requests accepted beside owed grants", accepted, tried));
  expect_that(accepted == 8, $sformatf(
              "accept_aging: %0d new requests accepted, the pool had room for 8", accepted));
  room_drain();
  order_end(0, 0);
endtask

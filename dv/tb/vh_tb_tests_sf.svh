// Snoop filter and back-invalidation tests, included in vh_tb_tests

// A dirty core sends its back-invalidation data home with a SnpResp in an undefined state.
// The response is dropped and logged, and the data, the only copy of the line, must still
// reach the LLC when the entry times out.
task t_bi_dropped_resp_data();
  int tick = 64;
  int limit = 2;
  int bound = (limit + 1) * tick + 1000;
  int set = 740;
  line_t held[$];
  ldata_t owner_data[line_t];
  line_t x;
  vh_tb_txn t;
  snp_t s;
  longint sent_at;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));

  // Core 0 holds every line of the SF set dirty
  fill_sf_set(0, set, 20, 1, held);
  foreach (held[w]) owner_data[held[w]] = nd[0].lines[held[w]].data;
  clear_log();

  // A miss in the full set back-invalidates one line, and core 0 answers with state 6
  nd[0].bad_state_next = 3'd6;
  t = nd[1].read_shared(env.line_at(set, 60));
  while (nd[0].bad_state_next != 0) @(posedge env.vif.clk);
  sent_at = env.now;
  s = nd[0].bi_seen[nd[0].bi_seen.size()-1];
  x = s.line;
  expect_that(s.htid == nd[0].bad_state_htid, $sformatf(
              "core 0 gave state 6 to htid %h, not to its back-invalidation %h",
              nd[0].bad_state_htid,
              s.htid
              ));
  env.wait_done(t);
  env.cycles(50);
  env.arrays.bd.ref_snoop_dropped(x, 0);
  while (env.now < sent_at + bound) @(posedge env.vif.clk);
  settle();

  expect_count(VH_EV_RSP_STRAY, 1, "back-invalidation SnpResp with state 6");
  expect_log(VH_EV_RSP_STRAY, 32'h0, {3'b000, 3'd6, 1'b0, s.htid}, 16'h1fff,
             "back-invalidation SnpResp with state 6");
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation whose SnpResp was dropped");
  expect_count(VH_EV_UNCONTAINED, 0, "back-invalidation data that arrived whole");
  expect_that(env.arrays.llt_way(x) >= 0, $sformatf(
              "line %h is not in the LLC after its back-invalidation data came home", x));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The LLC copy is core 0's data
  t = nd[2].read_shared(x);
  env.wait_done(t);
  expect_that(
      t.data == owner_data[x] && t.psn == '0, $sformatf(
      "line %h read after its back-invalidation does not hold core 0's data (psn %b)", x, t.psn));
  env.finish();
endtask

// Two silent cores on a back-invalidated line, the higher-numbered one holding it dirty.
// The reinstall must keep the evicted entry's owner, core 2, and never name core 1.
task t_bi_timeout_dirty_owner();
  int tick = 64;
  int limit = 2;
  int bound = (limit + 1) * tick + 1000;
  int set = 960;
  ldata_t owner_data[line_t];
  line_t x;
  vh_tb_txn t;
  longint lost_at;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));

  // Every line of the SF set held SD by core 2 and SC by core 1
  nd[1].l2_ways = 1000;
  nd[2].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, 20 + w);
    own_dirty(2, l);
    read_expect(1, l, VH_ST_SC, 2, "read of a line held dirty by core 2");
    expect_that(
        nd[2].state(l) == VH_ST_SD, $sformatf(
        "core 2 holds line %h in %s after forwarding it, expected SD", l, st_name(nd[2].state(l))));
    owner_data[l] = nd[2].lines[l].data;
  end
  settle();

  // A new line evicts one of them, and neither core answers
  nd[1].lose_bi_next = 1;
  nd[2].lose_bi_next = 1;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[1].lose_bi_next > 0 || nd[2].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[2].lost_bi.line;
  expect_that(
      nd[1].lost_bi.line == x, $sformatf(
      "cores 1 and 2 lost back-invalidations of different lines %h and %h", nd[1].lost_bi.line, x));
  lost_at = nd[1].lost_bi_at > nd[2].lost_bi_at ? nd[1].lost_bi_at : nd[2].lost_bi_at;
  env.wait_done(t);
  while (env.now < lost_at + bound) @(posedge env.vif.clk);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation answered by neither core");
  expect_that(nd[2].state(x) == VH_ST_SD && nd[1].state(x) == VH_ST_SC, $sformatf(
              "line %h held %s by core 2 and %s by core 1, expected SD and SC",
              x,
              st_name(
                  nd[2].state(x)
              ),
              st_name(
                  nd[1].state(x)
              )
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The owner forwards a read, and its upgrade keeps the dirty data
  read_expect(4, x, VH_ST_SC, 2, "read of the reinstalled line");
  t = nd[2].upgrade(x);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, "upgrade by the dirty owner after the reinstall");
  writeback(2, x, WB_DIRTY);
  settle();
  t = nd[5].read_shared(x);
  env.wait_done(t);
  expect_that(t.data == owner_data[x] && t.psn == '0, $sformatf(
              "line %h read after the writeback does not hold core 2's data (psn %b)", x, t.psn));
  env.finish();
endtask

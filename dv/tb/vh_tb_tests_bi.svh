// Back-invalidation timeout tests, included in vh_tb_tests

// Dirty data comes home from the owner of a back-invalidated line while a sharer never
// answers, and the line must still reach memory with the owner's data
task t_bi_timeout_dirty_home();
  int tick = 64;
  int limit = 2;
  int bound = (limit + 1) * tick + 1000;
  int set = 950;
  ldata_t owner_data[line_t];
  line_t x;
  vh_tb_txn t;
  int pushed = 0;
  bit in_llc;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));

  // Every line of the SF set held SD by core 1 and SC by core 2
  nd[1].l2_ways = 1000;
  nd[2].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, 20 + w);
    own_dirty(1, l);
    read_expect(2, l, VH_ST_SC, 1, "read of a line held dirty by core 1");
    expect_that(
        nd[1].state(l) == VH_ST_SD, $sformatf(
        "core 1 holds line %h in %s after forwarding it, expected SD", l, st_name(nd[1].state(l))));
    owner_data[l] = nd[1].lines[l].data;
  end
  settle();

  // A new line in the full set evicts one of them. Core 2 keeps its copy and never answers.
  nd[2].lose_bi_next = 1;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[2].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[2].lost_bi.line;
  env.wait_done(t);
  while (env.now < nd[2].lost_bi_at + bound) @(posedge env.vif.clk);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation not answered by core 2");
  expect_that(nd[1].state(x) == VH_ST_I, $sformatf(
              "core 1 still holds line %h after its back-invalidation", x));
  expect_that(nd[2].state(x) == VH_ST_SC, $sformatf(
              "core 2 holds line %h in %s, expected the SC copy it kept", x, st_name(nd[2].state(x))
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // Core 0 takes the line unique and drops it, taking any dirty data home
  t = nd[0].read_unique(x);
  env.wait_done(t);
  expect_that(nd[2].state(x) == VH_ST_I, $sformatf(
              "core 2 holds line %h in %s after a ReadUnique by core 0", x, st_name(nd[2].state(x))
              ));
  writeback(0, x, WB_EVICT);
  settle();

  // Dirty lines through the LLC set until the line has left the LLC
  in_llc = env.arrays.llt_way(x) >= 0;
  while (in_llc && pushed < 128) begin
    line_t f = env.line_at(set, 100 + pushed);
    own_dirty(4, f);
    writeback(4, f, WB_DIRTY);
    pushed++;
    in_llc = env.arrays.llt_way(x) >= 0;
  end
  settle();
  in_llc = env.arrays.llt_way(x) >= 0;
  expect_that(!in_llc, $sformatf(
              "line %h still in the LLC after %0d dirty lines through its set", x, pushed));

  // Memory holds what core 1 wrote
  t = nd[5].read_shared(x);
  env.wait_done(t);
  expect_that(t.data == owner_data[x] && t.psn == '0, $sformatf(
              "line %h read back from memory does not hold core 1's data (psn %b)", x, t.psn));
  env.finish();
endtask

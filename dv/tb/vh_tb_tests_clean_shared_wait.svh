// CleanShared of a dirty LLC line whose write response the tracker timeout closes, included in
// vh_tb_tests

// The LLC holds the line dirty and no core holds it. Memory answers the write 300 cycles after
// its W beats, with OKAY (odd seed) or SLVERR (even seed), far past a tracker timeout of 2
// ticks of 64 cycles. The requester cannot be told the line reached memory, so the Comp must
// carry DERR once the timeout has closed the wait.
task t_clean_shared_llc_b_timeout();
  line_t x = env.line_at(420, 30);
  int seed = 1;
  int prior;
  bit fail_write;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  fail_write = seed % 2 == 0;
  start();
  set_timeout(64, 2);
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  expect_that(env.arrays.llt_way(x) >= 0 && env.arrays.llc_dirty(x),
              "the writeback left no dirty LLC line");
  timeouts_now(prior);
  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;
  if (fail_write) begin
    env.mem.berr_once = 1;
    env.mem.berr[x]   = 1;
  end
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  env.wait_done(t);
  $display("clean_shared_llc_b_timeout: Comp err %0d at cycle %0d, B %s", t.err, env.now,
           env.mem.wr_out == 0 ? "already in" : "still outstanding");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared of a dirty LLC line completed with err %0d, expected DERR after the timeout closed its write wait%s",
              t.err,
              fail_write ? " (the write then fails)" : ""
              ));
  settle();
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "CleanShared waiting 300 cycles for its B");
  if (fail_write) env.chk.home_end(x, env.chk.current(x), 8'hff, env.now);
  restore_memory_latency();
  env.mem.berr_once = 0;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

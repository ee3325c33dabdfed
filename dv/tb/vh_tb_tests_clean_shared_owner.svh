// CleanShared owners that send half their data or keep the line through the recall, included
// in vh_tb_tests

// Half the owner's data
// ---------------------------------------------------------------------------

// The owner holds the line M and sends only the beats in `mask` of its SnpData. The timeout
// closes the wait, the beat that came is written to memory with the other half poisoned,
// and the CleanShared completes with DERR. Later reads see the owner's line or poison.
task clean_shared_half_case(int index, bit [1:0] mask);
  line_t x = env.line_at(668 + index, 42);
  vh_tb_txn t;
  ldata_t d;
  lpsn_t lost;
  int writes;
  int prior;
  bit same;
  string what = $sformatf("CleanShared with SnpData beat %0d only", mask[0] ? 0 : 1);

  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();
  clear_log();
  timeouts_now(prior);
  writes = wr_count(x);

  nd[0].snp_data_left = 1;
  nd[0].snp_data_mask = mask;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  env.wait_done(t);
  settle();

  lost = mask[0] ? 8'hf0 : 8'h0f;
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "%s completes with err %0d, expected DERR", what, t.err));
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, what);
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0, what);
  expect_that(wr_count(x) == writes + 1, $sformatf(
              "%s wrote line %h to memory %0d times, expected once", what, x, wr_count(x) - writes
              ));
  if (env.mem.data.exists(x)) begin
    same = 1;
    for (int c = 0; c < 8; c++) if (!lost[c] && env.mem.data[x][c*64+:64] != d[c*64+:64]) same = 0;
    expect_that(same && env.mem.psn[x] == lost, $sformatf(
                "%s: memory holds poison %b and %s owner data in the beat that came, expected poison %b",
                what,
                env.mem.psn[x],
                same ? "the" : "not the",
                lost
                ));
  end

  // The owner may still hold the line, clean
  read_poison_or(3, x, d, 0, {what, ", then ReadShared"});
  settle();
  read_poison_or(33, x, d, 1, {what, ", then ReadNoSnp"});
  settle();
  if (nd[0].state(x) != VH_ST_I && !is_dirty(nd[0].state(x))) nd[0].silent_drop(x);
  if (nd[3].state(x) != VH_ST_I && !is_dirty(nd[3].state(x))) nd[3].silent_drop(x);
  read_poison_or(34, x, d, 1, {what, ", then ReadNoSnp after every clean copy is dropped"});
  settle();
endtask

task t_clean_shared_owner_half_data();
  start();
  set_timeout(64, 2);
  clean_shared_half_case(0, 2'b01);
  clean_shared_half_case(1, 2'b10);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Owner that keeps its line through the recall
// ---------------------------------------------------------------------------

// A read of another core after the restore, which must come from the LLC with every chunk
// poisoned and without a snoop to core 0
task recall_read_poisoned(int n, line_t x, ldata_t d, string what);
  vh_tb_txn t;
  int snooped = snoops_of(0);
  env.chk.home_begin(x);
  t = nd[n].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("%s: poison %b, expected every chunk", what, t.psn));
  expect_src(t, env.home_id, what);
  expect_that(snoops_of(0) == snooped, $sformatf("%s snooped core 0, which is only a sharer", what
              ));
  env.chk.home_end(x, d, t.psn, t.t_issue);
endtask

// The write of core 0's data fails 200 cycles in, and core 0 answers the recall UC and
// keeps the line as SC. The restore puts the line into the LLC poisoned, and a reader gets
// it from there. Core 0 then upgrades, gets Comp UD, writes the line and writes it back, and
// the LLC takes the new line without poison.
task t_clean_shared_recall_kept();
  line_t x = env.line_at(710, 40);
  ldata_t d;
  vh_tb_txn t;
  int recalls;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 8);
  recalls = nd[0].snp_seen[VH_SNP_UNIQUE];
  clean_shared_berr(x, 200, t, d);
  nd[0].keep_next = 1;
  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write failed completes with err %0d, expected DERR", t.err));
  expect_that(nd[0].snp_seen[VH_SNP_UNIQUE] == recalls + 1 && nd[0].keep_next == 0, $sformatf(
              "core 0 saw %0d SnpUnique during the CleanShared, expected the one recall",
              nd[0].snp_seen[VH_SNP_UNIQUE] - recalls
              ));
  expect_that(nd[0].state(x) == VH_ST_SC, $sformatf(
              "core 0 holds line %h %s after keeping it through the recall, expected SC",
              x,
              st_name(
                  nd[0].state(x)
              )
              ));
  env.cycles(300);
  settle();

  recall_read_poisoned(21, x, d, "ReadShared after the restore");
  t = nd[0].upgrade(x);
  env.wait_done(t);
  expect_that(t.data_src < 0 && t.resp == VH_ST_UD, $sformatf(
              "Upgrade of the core that kept the line got %s %s, expected Comp UD",
              (t.data_src < 0) ? "Comp" : "CompData",
              st_name(
                  t.resp
              )
              ));
  expect_that(nd[21].state(x) == VH_ST_I, "the reader kept its poisoned copy through the Upgrade");
  nd[0].write_local(x);
  d = nd[0].lines[x].data;
  writeback(0, x, WB_DIRTY);
  settle();
  t = nd[22].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == 0 && t.data == d, $sformatf(
              "ReadShared after the written-back Upgrade got poison %b and %s data",
              t.psn,
              (t.data == d) ? "the written" : "other"
              ));
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Core 0 keeps the line through the recall and gives it up later, by Evict after the restore
// (seed 1), by WriteBackClean after the restore (seed 2), or by WriteBackClean after a
// recall that the tracker timeout brought on and before the late B error (seed 3). The line
// stays poisoned in every case, also when the clean writeback allocated it first.
task t_clean_shared_recall_writeback();
  line_t x = env.line_at(714, 40);
  int seed = 1;
  int variant;
  ldata_t d;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  variant = (seed - 1) % 3;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, (variant == 2) ? 2 : 8);
  clean_shared_berr(x, (variant == 2) ? 2500 : 200, t, d);
  nd[0].keep_next = 1;
  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared completes with err %0d, expected DERR", t.err));
  expect_that(nd[0].state(x) == VH_ST_SC, $sformatf(
              "core 0 holds line %h %s after keeping it through the recall, expected SC",
              x,
              st_name(
                  nd[0].state(x)
              )
              ));

  if (variant == 2) begin
    expect_that(env.mem.berr_seen == 0, "CleanShared completed after the B error of its write");
    writeback(0, x, WB_CLEAN);
    expect_that(env.mem.berr_seen == 0, "WriteBackClean completed after the B error");
    while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  end
  env.cycles(300);
  settle();
  if (variant == 0) writeback(0, x, WB_EVICT);
  if (variant == 1) writeback(0, x, WB_CLEAN);
  settle();

  recall_read_poisoned(21, x, d, "ReadShared after the kept copy was given up");
  settle();
  read_poison_or(33, x, d, 1, "ReadNoSnp after the kept copy was given up");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// CleanShared recalls after a late B error and recalls that leave the owner listed, included
// in vh_tb_tests

// Core 0 holds line x dirty, an I/O agent sends CleanShared, and core 0 keeps the line UC
// after sending its data home. Memory answers the write of that data with a B error after
// the given latency. The test waits until core 0 holds the line UC.
task clean_shared_berr(line_t x, int latency, output vh_tb_txn t, output ldata_t d);
  longint limit;
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();
  clear_log();

  env.mem.wr_lat_min = latency;
  env.mem.wr_lat_max = latency;
  env.mem.berr[x] = 1;
  env.mem.berr_budget = 1;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  limit = env.now + 1000;
  while (nd[0].state(x) != VH_ST_UC && env.now < limit) @(posedge env.vif.clk);
  expect_that(nd[0].state(x) == VH_ST_UC, $sformatf(
              "owner of line %h holds it %s after its SnpCleanShared, expected UC",
              x,
              st_name(
                  nd[0].state(x)
              )
              ));
endtask

// The B error of the owner's data comes long after the tracker timeout has closed the wait
// for it, so the slice recalls core 0 before the Comp, which carries DERR. On odd seeds core
// 0 answers the recall with its clean copy untouched, and the restore later puts the failed
// line back poisoned. On even seeds core 0 writes the line before the recall, so the recall
// brings the newer line home dirty and the restore yields to it. Reads after the B error must
// see the line poisoned or as core 0 last held it, never the copy memory held before.
task t_clean_shared_late_berr();
  line_t x = env.line_at(702, 40);
  int seed = 1;
  int recalls;
  bit write_first;
  ldata_t d;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  write_first = (seed % 2) == 0;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 2);
  recalls = nd[0].snp_seen[VH_SNP_UNIQUE];
  clean_shared_berr(x, 2500, t, d);
  if (write_first) begin
    nd[0].write_local(x);
    d = nd[0].lines[x].data;
  end

  env.wait_done(t);
  expect_that(env.mem.berr_seen == 0, "CleanShared completed after the B error of its write");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write wait timed out completes with err %0d, expected DERR", t.err
              ));
  expect_that(nd[0].snp_seen[VH_SNP_UNIQUE] == recalls + 1, $sformatf(
              "core 0 saw %0d SnpUnique during the CleanShared, expected 1",
              nd[0].snp_seen[VH_SNP_UNIQUE] - recalls
              ));
  expect_that(nd[0].state(x) == VH_ST_I, $sformatf(
              "core 0 holds line %h %s after the recall", x, st_name(nd[0].state(x))));
  expect_count(VH_EV_TRK_TIMEOUT, 1, "CleanShared whose write wait timed out");
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0,
             "CleanShared whose write wait timed out");

  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(300);
  settle();
  read_poison_or(21, x, d, 0, "ReadShared after the late B error");
  settle();
  read_poison_or(33, x, d, 1, "ReadNoSnp after the late B error");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a late B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// The write of the owner's data fails before the timeout, and core 0, left in UC, answers
// the recall keeping the line UC (odd seeds) or never answers it (even seeds). Either way it
// stays listed as a sharer only, and the restore puts the failed line back poisoned. Core 0
// then drops any clean copy silently, and reads must see the line poisoned or as core 0
// held it.
task t_clean_shared_recall_uc();
  line_t x = env.line_at(706, 40);
  int seed = 1;
  bit silent;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  silent = (seed % 2) == 0;
  start();
  env.chk.llc_holder = 1;
  set_timeout(64, 8);
  clean_shared_berr(x, 200, t, d);
  p = nd[0].lines[x].psn;

  // Armed for the next snoop, which is the recall
  if (silent) lose_next_snoop(0);
  else nd[0].bad_state_next = VH_ST_UC;
  while (nd[0].bad_state_next != 0) @(posedge env.vif.clk);
  nd[0].no_fwd_next   = 0;
  nd[0].snp_data_left = 0;
  if (!silent) nd[0].install(x, VH_ST_UC, d, p);

  env.wait_done(t);
  expect_that(env.mem.berr_seen == 1, "CleanShared completed before the B error of its write");
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write failed completes with err %0d, expected DERR", t.err));
  expect_count(VH_EV_TRK_TIMEOUT, silent ? 1 : 0, "recall of the CleanShared's owner");
  if (silent) expect_count(VH_EV_RSP_STRAY, 1, "SnpResp with state 5");
  env.cycles(300);
  if (nd[0].state(x) == VH_ST_UC) nd[0].silent_drop(x);
  settle();

  read_poison_or(21, x, d, 0, "ReadShared after the recalled owner dropped the line");
  settle();
  read_poison_or(33, x, d, 1, "ReadNoSnp after the recalled owner dropped the line");
  expect_count(VH_EV_AXI_BERR, 1, "CleanShared write with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

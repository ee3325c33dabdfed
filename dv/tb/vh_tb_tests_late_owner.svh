// Dirty owners that answer a snoop only after its timeout, included in vh_tb_tests

// An I/O read of a line whose only current copy was a late owner's must return that data,
// or every chunk poisoned, and never memory's older line. A poisoned line has no defined
// data, so we give the checker a poisoned version from the read's issue on.
task read_owner_or_poison(int io, line_t x, ldata_t owner, bit poison_only, string what);
  vh_tb_txn t;
  env.chk.home_begin(x);
  t = nd[io].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  if (t.psn == 8'hff) begin
    env.chk.home_end(x, '0, 8'hff, t.t_issue);
    return;
  end
  env.chk.home_abort(x);
  if (poison_only)
    expect_that(0, $sformatf(
                "%s: ReadNoSnp of line %h returned poison %b, expected every chunk", what, x, t.psn
                ));
  else
    expect_that(t.psn == 0 && t.data == owner, $sformatf(
                "%s: ReadNoSnp of line %h returned poison %b and %s",
                what,
                x,
                t.psn,
                t.data == owner ? "the owner's data" : "data other than the owner's"
                ));
endtask

task wait_bi_timeout_after(int prior, int limit, string what);
  int seen = prior;
  longint give_up = env.now + limit;
  while (seen == prior && env.now < give_up) begin
    env.cycles(8);
    read_count(VH_EV_BI_TIMEOUT, seen);
  end
  expect_that(seen > prior, {what, ": BI_TIMEOUT never counted"});
endtask

// Core 0 holds every line of an SF set in M, and a 17th line evicts one. Its SnpCleanInvalid
// reaches core 0 only after the job has timed out, and core 0 then gives up the line and sends
// its dirty data home. With an odd seed the answer comes as soon as the timeout is counted,
// inside the data run, so the entry must take the data and the line reads back unpoisoned.
// With an even seed it comes 2,000 cycles later, after the data run has filled the line with
// poison, and the late data is a stray. An answer in the run leaves nobody to put back, so no
// other line of the full set is evicted and later reads do not snoop core 0. After the run
// core 0 is back in the SF as owner and the reads snoop it.
task t_bi_late_owner();
  int set = 560;
  int seed = 1;
  int victims;
  int snoops;
  int evictions;
  line_t held[$];
  line_t x;
  ldata_t owner;
  vh_tb_txn t;
  longint answered_at;
  bit listed;
  int prior;
  void'($value$plusargs("seed=%d", seed));
  start();
  set_timeout(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  fill_sf_set(0, set, 20, 1, held);
  read_count(VH_EV_BI_TIMEOUT, prior);

  nd[0].lose_bi_next = 1;
  t = nd[2].read_shared(env.line_at(set, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[0].lost_bi.line;
  owner = nd[0].lines[x].data;
  env.wait_done(t);
  wait_bi_timeout_after(prior, 2000, "back-invalidation of a silent owner");
  if (seed % 2 == 0) env.cycles(2000);

  answered_at = env.now;
  nd[0].serve_snoop(nd[0].lost_bi);
  settle();
  expect_that(nd[0].state(x) == VH_ST_I, "core 0 kept the back-invalidated line");
  snoops = snoops_of(0);
  evictions = nd[0].bi_seen.size();
  if (seed % 2 == 0)
    read_owner_or_poison(33, x, owner, 1, "owner that answered after the data run");
  else begin
    t = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
    env.wait_done(t);
    expect_that(t.psn == 0 && t.data == owner, $sformatf(
                "ReadNoSnp of line %h after its owner answered in the data run: poison %b and %s",
                x,
                t.psn,
                t.data == owner ? "the owner's data" : "data other than the owner's"
                ));
    victims = bi_victims_since(set, x, answered_at);
    expect_that(victims == 0, $sformatf(
                "%0d other lines of the set back-invalidated after the owner of line %h answered in the data run",
                victims,
                x
                ));
  end
  t = nd[5].read_unique(x);
  env.wait_done(t);
  settle();
  listed = snoops_since(0, x, snoops, evictions) > 0;
  expect_that(listed == (seed % 2 == 0), $sformatf(
              "Reads of line %h %s core 0, which answered %s the data run",
              x,
              listed ? "snooped" : "did not snoop",
              seed % 2 == 0 ? "after" : "in"
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// Core 0 holds x in M, and the SnpCleanShared of an I/O CleanShared reaches it only after the
// Comp. Core 0 then cleans its copy to UC, sends its data home and drops the clean copy
// silently, as UC allows.
task t_clean_shared_late_owner();
  line_t x = env.line_at(570, 90);
  ldata_t owner;
  vh_tb_txn t;
  int prior;
  start();
  own_dirty(0, x);
  owner = nd[0].lines[x].data;
  settle();
  timeouts_now(prior);
  set_timeout(64, 2);

  nd[0].silent = 1;
  t = nd[33].clean_shared(x);
  t.expect_err = 1;
  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared with a silent owner completed with err %0d, expected DERR", t.err));
  nd[0].wake();
  settle();
  expect_that(nd[0].snp_seen[VH_SNP_CLEAN_SHARED[2:0]] == 1, "core 0 got no SnpCleanShared");
  if (nd[0].state(x) != VH_ST_I) nd[0].silent_drop(x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  read_owner_or_poison(34, x, owner, 0, "owner that answered its SnpCleanShared late");
  env.finish();
endtask

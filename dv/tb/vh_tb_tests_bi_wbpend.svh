// Writebacks that cross a back-invalidation answered in its data run, included in vh_tb_tests

// Core 0 holds the line in UD and keeps its back-invalidation past the timeout. It then writes
// the line back, so when it finally takes the snoop in the data run it answers from its
// writeback buffer: I with wbpend, dhome and pdirty, and both SnpData beats. The entry takes
// that answer and leaves core 0 out of the SF, so the slice must count it, and the writeback
// that then finds core 0 unlisted is a legal race and not WB_UNLISTED.
task t_bi_data_run_wbpend();
  int tick = 64;
  int limit = 3;
  int timeouts;
  int uncontained;
  int unlisted;
  int victims;
  longint answered_at;
  snp_t lost;
  ldata_t owner;
  vh_tb_txn wb;
  vh_tb_txn t;
  start();
  read_count(VH_EV_BI_TIMEOUT, timeouts);
  read_count(VH_EV_UNCONTAINED, uncontained);
  read_count(VH_EV_WB_UNLISTED, unlisted);
  lose_owner_bi(614, 1, tick, limit, lost, owner);

  wb = nd[0].evict_line(lost.line, WB_DIRTY);
  env.cycles(20);
  expect_that(!wb.done, "WriteBackDirty completed while its line waited in the data run");
  answered_at = env.now;
  nd[0].serve_snoop(lost);
  env.wait_done(wb);
  env.cycles(2 * limit * tick);
  settle();
  expect_count(VH_EV_WB_UNLISTED, unlisted, "writeback after a wbpend answer in the data run");
  expect_clean_records(timeouts, uncontained, "wbpend answer in the data run");
  victims = bi_victims_since(614, lost.line, answered_at);
  expect_that(victims == 0, $sformatf(
              "%0d other lines of the set back-invalidated after a wbpend answer to line %h in the data run left nobody to reinstall",
              victims,
              lost.line
              ));

  t = nd[5].read_shared(lost.line);
  env.wait_done(t);
  expect_that(t.psn == 0 && t.data == owner, $sformatf(
              "ReadShared of line %h after its owner answered from its writeback buffer: poison %b and %s",
              lost.line,
              t.psn,
              t.data == owner ? "the owner's data" : "data other than the owner's"
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

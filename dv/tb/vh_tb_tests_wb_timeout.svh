// Writebacks whose WrData times out, and CleanShared after a failed CleanShared write,
// included in vh_tb_tests

typedef enum int {
  WBT_UNIQUE_FWD,
  WBT_UPGRADE,
  WBT_ATOMIC,
  WBT_BI,
  WBT_SNP_ONCE
} wbt_kind_e;

// Odd seeds never send the WrData, even seeds send it after the timeout
function bit wbt_late();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  return seed % 2 == 0;
endfunction

// The writer's next snoop waits in its queue long enough for the test to start the writeback
// that the snoop then crosses
function void wbt_slow_snoops(int w);
  nd[w].snp_delay_min = 12;
  nd[w].snp_delay_max = 12;
endfunction

task wbt_cross(int w, line_t x, bit late, output vh_tb_txn wb);
  int answers = nd[w].wbpend_sent;
  while (nd[w].snpq.size() == 0) @(posedge env.vif.clk);
  if (late) nd[w].hold_wrdata_next = 1;
  wb = nd[w].evict_line(x, WB_CLEAN);
  if (!late) wb.no_data = 1;
  while (nd[w].wbpend_sent == answers) @(posedge env.vif.clk);
  nd[w].snp_delay_min = 0;
  nd[w].snp_delay_max = 4;
endtask

// Waits for the writeback's timeout, then sends the late beats
task wbt_time_out(int w, vh_tb_txn wb, bit late, int prior);
  env.wait_done(wb);
  wait_timeout_after(prior);
  if (late) begin
    env.cycles(16);
    nd[w].release_wrdata();
  end
  env.cycles(50);
  settle();
endtask

// One TRK_TIMEOUT for the writeback, strays for late beats and nothing uncontained. A writer
// that paid its debt with the late beats is never fenced, and one that still owes is.
task wbt_records(int w, line_t x, bit late, int timeouts, int uncontained, int strays, string what);
  longint at;
  expect_count(VH_EV_TRK_TIMEOUT, timeouts + 1, what);
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0, what);
  expect_log_from(VH_EV_TRK_TIMEOUT, w, 16'h0, 16'h0, what);
  expect_count(VH_EV_UNCONTAINED, uncontained, what);
  if (late) begin
    expect_count(VH_EV_DAT_STRAY, strays + 2, {what, ", late WrData"});
    env.cycles(FENCE_FLOOR * FENCE_TICK + 64);
    expect_none_fenced({what, ", late WrData"});
  end else begin
    wait_fenced(w, 2 * fence_earliest(FENCE_FLOOR), at);
    expect_that(at >= 0, $sformatf("%s: core %0d still owes its WrData and is not fenced", what, w
                ));
    nd[w].leave_coherence();
    expect_fenced(w, what);
  end
endtask

task wbt_counts(output int timeouts, output int uncontained, output int strays);
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  read_count(VH_EV_UNCONTAINED, uncontained);
  read_count(VH_EV_DAT_STRAY, strays);
endtask

task wbt_read_io(int io, line_t x, ldata_t d, string what);
  vh_tb_txn t = nd[io].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 0 && t.data == d, $sformatf(
              "%s: ReadNoSnp of line %h returned poison %b and %s",
              what,
              x,
              t.psn,
              t.data == d ? "the current data" : "other data"
              ));
endtask

task wbt_read_core(int n, line_t x, ldata_t d, string what);
  vh_tb_txn t = nd[n].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == 0 && t.data == d, $sformatf(
              "%s: ReadShared of line %h by core %0d returned poison %b and %s",
              what,
              x,
              n,
              t.psn,
              t.data == d ? "the current data" : "other data"
              ));
endtask

// The new owner's line is made clean by a CleanShared, which must find it in memory, and is
// then read by an I/O agent. A clean owner sends nothing to the SnpOnce, so the slice serves
// that read from the LLC or memory, and a stale fill of the LLC would show there.
task wbt_clean_and_read(int owner, line_t x, string what);
  ldata_t d = nd[owner].lines[x].data;
  ldata_t m;
  lpsn_t p;
  vh_tb_txn t = nd[32].clean_shared(x);
  env.wait_done(t);
  env.mem.peek(x, m, p);
  expect_that(p == 0 && m == d, $sformatf(
              "%s: memory holds poison %b and %s after the CleanShared of line %h",
              what,
              p,
              m == d ? "the owner's data" : "other data",
              x
              ));
  wbt_read_io(33, x, d, what);
  wbt_read_core(6, x, d, what);
endtask

task t_wb_timeout(wbt_kind_e kind);
  bit late = wbt_late();
  int w = 0;
  int timeouts;
  int uncontained;
  int strays;
  int unlisted;
  line_t x;
  line_t held[$];
  ldata_t d;
  ldata_t sum;
  string what;
  vh_tb_txn wb;
  vh_tb_txn t;
  start();
  set_timeout(64, 2);
  set_fence_limit(FENCE_FLOOR);

  case (kind)
    WBT_UNIQUE_FWD: what = "writeback crossing SnpUniqueFwd";
    WBT_UPGRADE: what = "writeback crossing SnpMakeInvalid";
    WBT_ATOMIC: what = "writeback crossing the SnpUnique of an atomic";
    WBT_BI: what = "writeback crossing SnpCleanInvalid";
    default: what = "writeback crossing SnpOnce";
  endcase

  // Setup
  if (kind == WBT_BI) begin
    fill_sf_set(w, 540, 20, 1, held);
  end else begin
    x = env.line_at(540, 70);
    own_dirty(w, x);
    if (kind == WBT_UPGRADE) read_expect(2, x, VH_ST_SC, w, "sharer of the dirty line");
  end
  settle();
  wbt_counts(timeouts, uncontained, strays);
  read_count(VH_EV_WB_UNLISTED, unlisted);
  clear_log();

  // The request whose snoop crosses the writeback
  wbt_slow_snoops(w);
  case (kind)
    WBT_UNIQUE_FWD: t = nd[1].read_unique(x);
    WBT_UPGRADE: t = nd[2].upgrade(x);
    WBT_ATOMIC: begin
      env.chk.home_begin(x);
      t = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(x), 3'd3, 64'd5, 64'd0);
      t.home_write = 1;
    end
    WBT_BI: t = nd[1].read_shared(env.line_at(540, 90));
    default: t = nd[35].read_nosnp(addr_of(x), VH_SIZE_LINE);
  endcase
  if (kind == WBT_BI) begin
    while (nd[w].snpq.size() == 0) @(posedge env.vif.clk);
    x = nd[w].snpq[0].line;
  end
  d = nd[w].lines[x].data;
  wbt_cross(w, x, late, wb);
  env.wait_done(t);
  wbt_time_out(w, wb, late, timeouts);
  if (kind != WBT_SNP_ONCE)
    expect_that(nd[w].state(x) == VH_ST_I, $sformatf(
                "%s: writer holds %s", what, st_name(nd[w].state(x))));

  // What the ports show of the line
  case (kind)
    WBT_UNIQUE_FWD: begin
      expect_grant(t, VH_ST_UD, what);
      expect_src(t, w, what);
      nd[1].write_local(x);
      wbt_clean_and_read(1, x, what);
    end
    WBT_UPGRADE: begin
      expect_that(t.got_comp, {what, ": Upgrade of a listed sharer got CompData"});
      expect_grant(t, VH_ST_UD, what);
      nd[2].write_local(x);
      wbt_clean_and_read(2, x, what);
      // The new owner writes the line back
      nd[2].silent_drop(x);
      own_dirty(2, x);
      d = nd[2].lines[x].data;
      writeback(2, x, WB_DIRTY);
      settle();
      wbt_read_io(33, x, d, {what, ", owner's writeback"});
      wbt_read_core(7, x, d, {what, ", owner's writeback"});
    end
    WBT_ATOMIC: begin
      sum = d;
      sum[63:0] = d[63:0] + 64'd5;
      expect_that(t.psn == 0 && t.data[63:0] == d[63:0], $sformatf(
                  "%s: atomic returned poison %b and old value %h, expected %h",
                  what,
                  t.psn,
                  t.data[63:0],
                  d[63:0]
                  ));
      wbt_read_io(33, x, sum, what);
      wbt_read_core(6, x, sum, what);
    end
    WBT_BI: begin
      wbt_read_io(33, x, d, what);
      wbt_read_core(6, x, d, what);
      expect_count(VH_EV_WB_UNLISTED, unlisted, what);
    end
    default: begin
      // The writer kept the line through SnpOnce, so its writeback stands and the timeout
      // writes the line with every chunk poisoned
      expect_that(t.psn == 0 && t.data == d, $sformatf(
                  "%s: ReadNoSnp returned poison %b and %s",
                  what,
                  t.psn,
                  t.data == d ? "the owner's data" : "other data"
                  ));
      env.chk.home_end(x, '0, 8'hff, wb.t_done);
      t = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
      env.wait_done(t);
      expect_that(t.psn == 8'hff, $sformatf(
                  "%s: ReadNoSnp after the timeout returned poison %b", what, t.psn));
      t = nd[6].read_shared(x);
      env.wait_done(t);
      expect_that(t.psn == 8'hff, $sformatf(
                  "%s: ReadShared after the timeout returned poison %b", what, t.psn));
    end
  endcase
  wbt_records(w, x, late, timeouts, uncontained, strays, what);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A sharer's WriteBackClean that times out. A hit on a clean or dirty LLC copy, and a line
// with another owner, are left as they were, because the writeback writes nothing there.
task wbt_clean_round(int round, bit late);
  line_t x = env.line_at(550 + round, 70);
  int w = 10 + round;
  int timeouts;
  int uncontained;
  int strays;
  ldata_t d;
  string what;
  vh_tb_txn wb;
  vh_tb_txn t;
  case (round)
    0: what = "WriteBackClean of a sharer, clean LLC hit";
    1: what = "WriteBackClean of a sharer, dirty LLC hit";
    default: what = "WriteBackClean of a sharer beside an SD owner";
  endcase

  // Setup
  if (round == 0) begin
    own_clean(4, x);
    writeback(4, x, WB_CLEAN);
  end else own_dirty(4, x);
  d = env.chk.current(x);
  if (round == 1) writeback(4, x, WB_DIRTY);
  settle();
  if (round == 2) begin
    read_expect(w, x, VH_ST_SC, 4, what);
  end else begin
    read_expect(w, x, VH_ST_SC, env.home_id, what);
    read_expect(6, x, VH_ST_SC, env.home_id, what);
  end
  settle();
  wbt_counts(timeouts, uncontained, strays);
  clear_log();

  if (late) nd[w].hold_wrdata_next = 1;
  wb = nd[w].evict_line(x, WB_CLEAN);
  if (!late) wb.no_data = 1;
  wbt_time_out(w, wb, late, timeouts);

  // The owner's line is made clean first, so that nothing covers a stale LLC copy
  if (round == 2) begin
    t = nd[32].clean_shared(x);
    env.wait_done(t);
  end
  wbt_read_io(33, x, d, what);
  wbt_read_core(7, x, d, what);
  wbt_records(w, x, late, timeouts, uncontained, strays, what);
endtask

task t_wb_timeout_clean_sharer();
  bit late = wbt_late();
  start();
  set_timeout(64, 2);
  set_fence_limit(FENCE_FLOOR);
  for (int round = 0; round < 3; round++) wbt_clean_round(round, late);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Core 0 holds x in M and answers the SnpCleanShared of a CleanShared only after the timeout,
// so the poisoned write of the line fails and the line goes into the LLC dirty beside core 0,
// still listed in U. A second CleanShared then has to bring the dirty line to memory: the
// poisoned LLC copy when core 0 keeps its clean copy (odd seed), or core 0's newer data when
// it has written the line meanwhile (even seed).
task t_clean_shared_berr_again();
  line_t x = env.line_at(560, 70);
  bit written = wbt_late();
  int prior;
  ldata_t owned;
  ldata_t m;
  lpsn_t p;
  vh_tb_txn t;
  string what = "second CleanShared after a failed CleanShared write";
  start();
  own_dirty(0, x);
  owned = nd[0].lines[x].data;
  settle();
  timeouts_now(prior);
  set_timeout(64, 2);
  env.mem.berr_once = 1;
  env.mem.berr[x] = 1;

  nd[0].hold_rsp_next = 1;
  nd[0].hold_data_next = 1;
  t = nd[33].clean_shared(x);
  t.expect_err = 1;
  wait_timeout_after(prior);
  // The late answer comes well after the count, so that it is surely a stray
  env.cycles(200);
  nd[0].release_rsp();
  nd[0].release_data();
  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "first CleanShared of line %h completed with err %0d", x, t.err));
  wait_berr_of(x, 1, "poisoned write of the silent owner's line");
  wait_restored(x, "failed write of a silent owner's line");
  settle();
  expect_that(nd[0].state(x) == VH_ST_UC, $sformatf(
              "core 0 holds line %h in %s after the late SnpCleanShared", x, st_name(nd[0].state(x))
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);

  if (written) begin
    nd[0].write_local(x);
    owned = nd[0].lines[x].data;
  end
  t = nd[34].clean_shared(x);
  env.wait_done(t);
  env.mem.peek(x, m, p);
  if (written)
    expect_that(p == 0 && m == owned, $sformatf(
                "%s: memory holds poison %b and %s, expected core 0's newer line",
                what,
                p,
                m == owned ? "the owner's data" : "other data"
                ));
  else
    expect_that(p == 8'hff || (p == 0 && m == owned), $sformatf(
                "%s: memory holds poison %b and %s, expected the poisoned LLC line",
                what,
                p,
                m == owned ? "the owner's data" : "other data"
                ));
  if (written) wbt_read_io(35, x, owned, what);
  else read_owner_or_poison(35, x, owned, 0, what);
  env.finish();
endtask

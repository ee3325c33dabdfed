// Answers that reach the ports close to their timeout, included in vh_tb_tests

// Either the answer cancels the timeout, or the timeout closes the wait and the answer is a
// stray. Each round is run alone, so the counts read before and after belong to it. The
// rounds draw the delay and an idle gap before the request, which moves the prescaler phase.

function int race_rounds(int fallback);
  int rounds = fallback;
  void'($value$plusargs("rounds=%d", rounds));
  return rounds;
endfunction

// WriteNoSnpFull whose WrData beats leave the agent 60 to 130 cycles after its CompDBIDResp
task t_answer_race_wrdata();
  int rounds = race_rounds(60);
  int taken = 0;
  int closed = 0;
  start();
  set_timeout(64, 2);
  for (int k = 0; k < rounds; k++) begin
    line_t y = env.line_at(600 + k % 40, 50 + k / 40);
    int delay = env.rng.range(60, 130);
    int t0;
    int t1;
    int s0;
    int s1;
    ldata_t d;
    vh_tb_txn t;
    vh_tb_txn rb;
    bit good;
    int dropped;
    bit kept;
    string what;
    env.cycles(env.rng.range(0, 63));
    read_count(VH_EV_TRK_TIMEOUT, t0);
    read_count(VH_EV_DAT_STRAY, s0);
    for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
    env.chk.home_begin(y);
    nd[35].hold_wrdata_next = 1;
    t = nd[35].write_nosnp(addr_of(y), VH_SIZE_LINE, d, '1);
    env.wait_done(t);
    while (env.now < t.t_done + delay) @(posedge env.vif.clk);
    nd[35].release_wrdata();
    env.cycles(300);
    settle();
    read_count(VH_EV_TRK_TIMEOUT, t1);
    read_count(VH_EV_DAT_STRAY, s1);

    // The checker holds the read-back until we tell it what the line became
    rb = nd[33].read_nosnp(addr_of(y), VH_SIZE_LINE);
    env.wait_done(rb);
    good = rb.psn == 0 && rb.data == d;

    // A timeout between the two beats keeps the first and poisons the second
    dropped = 0;
    kept = 1;
    for (int b = 0; b < 2; b++)
    if (rb.psn[b*4+:4] == 4'hf) dropped++;
    else if (rb.psn[b*4+:4] != 0 || rb.data[b*256+:256] != d[b*256+:256]) kept = 0;
    what =
        $sformatf("WriteNoSnpFull round %0d, WrData %0d cycles after the CompDBIDResp", k, delay);
    if (t1 == t0) begin
      taken++;
      expect_that(good && s1 == s0, $sformatf(
                  "%s: no TRK_TIMEOUT, yet the line reads psn %b and %0d beats were strays",
                  what,
                  rb.psn,
                  s1 - s0
                  ));
    end else begin
      closed++;
      expect_that(dropped > 0 && kept && s1 - s0 == dropped, $sformatf(
                  "%s: TRK_TIMEOUT logged, yet the line reads psn %b%s and %0d beats were strays",
                  what,
                  rb.psn,
                  good ? " with the written data" : "",
                  s1 - s0
                  ));
    end
    env.chk.home_end(y, rb.data, rb.psn, rb.t_issue);
  end
  $display("answer_race_wrdata: %0d rounds, %0d taken, %0d closed by the timeout", rounds, taken,
           closed);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// CleanShared of a line a core holds in M. The owner's SnpResp (UC, dhome, pdirty) and its
// SnpData leave 55 to 125 cycles after the snoop reached it.
task t_answer_race_clean_shared();
  int rounds = race_rounds(60);
  int taken = 0;
  int closed = 0;
  start();
  set_timeout(64, 2);
  for (int k = 0; k < rounds; k++) begin
    line_t x = env.line_at(640 + k % 40, 50 + k / 40);
    int owner = k % 16;
    int delay = env.rng.range(55, 125);
    int t0;
    int t1;
    int r0;
    int r1;
    int s0;
    int s1;
    longint snooped;
    vh_tb_txn t;
    string what;
    own_dirty(owner, x);
    env.cycles(env.rng.range(0, 63));
    read_count(VH_EV_TRK_TIMEOUT, t0);
    read_count(VH_EV_RSP_STRAY, r0);
    read_count(VH_EV_DAT_STRAY, s0);
    nd[owner].hold_rsp_next = 1;
    nd[owner].hold_data_next = 1;
    t = nd[32].clean_shared(x);
    t.expect_err = 1;
    while (nd[owner].held_snp.size() == 0) @(posedge env.vif.clk);
    snooped = env.now;
    while (env.now < snooped + delay) @(posedge env.vif.clk);
    nd[owner].release_rsp();
    nd[owner].release_data();
    env.wait_done(t);
    env.cycles(300);
    settle();
    read_count(VH_EV_TRK_TIMEOUT, t1);
    read_count(VH_EV_RSP_STRAY, r1);
    read_count(VH_EV_DAT_STRAY, s1);
    what = $sformatf("CleanShared round %0d, owner's answer %0d cycles after the snoop", k, delay);
    if (t1 == t0) begin
      taken++;
      expect_that(t.err == VH_ERR_OK && r1 == r0 && s1 == s0, $sformatf(
                  "%s: no TRK_TIMEOUT, yet Comp err %0d, %0d SnpResps and %0d beats were strays",
                  what,
                  t.err,
                  r1 - r0,
                  s1 - s0
                  ));
    end else begin
      closed++;
      // The tracker hears the job and the data a few cycles after the port, so the timeout
      // may close the wait after all three flits were taken and leave no stray
      expect_that(t.err == VH_ERR_DERR, $sformatf(
                  "%s: TRK_TIMEOUT logged with Comp err %0d, %0d SnpResps and %0d SnpData beats strays",
                  what,
                  t.err,
                  r1 - r0,
                  s1 - s0
                  ));
    end

    // The owner gives the line up so the next round starts clean
    if (nd[owner].state(x) != VH_ST_I) writeback(owner, x, WB_EVICT);
    settle();
  end
  $display("answer_race_clean_shared: %0d rounds, %0d taken, %0d closed by the timeout", rounds,
           taken, closed);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// ReadShared misses whose R beats come 62 to 90 cycles after the AR
task t_answer_race_read();
  int rounds = race_rounds(160);
  int taken = 0;
  int closed = 0;
  start();
  set_timeout(64, 2);
  for (int k = 0; k < rounds; k++) begin
    line_t x = env.line_at(680 + k % 40, 50 + k / 40);
    int core = k % VH_CORE_N;
    int lat = env.rng.range(62, 90);
    int t0;
    int t1;
    int l0;
    int l1;
    int dropped;
    bit poisoned;
    vh_tb_txn t;
    string what;
    env.cycles(env.rng.range(0, 63));
    read_count(VH_EV_TRK_TIMEOUT, t0);
    read_count(VH_EV_AXI_LATE, l0);
    env.mem.rd_lat_min = lat;
    env.mem.rd_lat_max = lat;
    t = nd[core].read_shared(x);
    t.timeout_ok = 1;
    env.wait_done(t);
    env.mem.rd_lat_min = 8;
    env.mem.rd_lat_max = 40;
    env.cycles(200);
    settle();
    read_count(VH_EV_TRK_TIMEOUT, t1);
    read_count(VH_EV_AXI_LATE, l1);
    poisoned = t.psn != 0;
    dropped  = 0;
    for (int b = 0; b < 2; b++) if (t.psn[b*4+:4] == 4'hf && t.data[b*256+:256] == '0) dropped++;
    what = $sformatf("ReadShared round %0d, memory latency %0d", k, lat);
    if (t1 == t0) begin
      taken++;
      expect_that(
          !poisoned && l1 == l0, $sformatf(
          "%s: no TRK_TIMEOUT, yet CompData psn %b and %0d beats AXI_LATE", what, t.psn, l1 - l0));
    end else begin
      closed++;
      // Each beat not taken from R before the timeout is zero, poisoned and AXI_LATE
      expect_that(
          dropped > 0 && l1 - l0 == dropped, $sformatf(
          "%s: TRK_TIMEOUT logged, yet CompData psn %b and %0d beats AXI_LATE", what, t.psn, l1 - l0
          ));
    end
    nd[core].silent_drop(x);
  end
  $display("answer_race_read: %0d rounds, %0d taken, %0d closed by the timeout", rounds, taken,
           closed);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Cores 1 and 2 share the 16 lines of a set, and a read of a 17th line evicts one. Core 1
// answers its SnpCleanInvalid 129 to 154 cycles after the snoop, against a job timeout of
// 3 ticks of 64 cycles. Every round takes a set of its own.
task t_answer_race_bi();
  int rounds = race_rounds(40);
  int taken = 0;
  int closed = 0;
  start();
  set_timeout(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  nd[1].l2_ways = 1000;
  nd[2].l2_ways = 1000;
  for (int k = 0; k < rounds; k++) begin
    int set = 300 + k;
    int delay = env.rng.range(129, 154);
    int b0;
    int b1;
    int r0;
    int r1;
    vh_tb_txn ts[$];
    vh_tb_txn t;
    string what;
    for (int w = 0; w < VH_WAY_N; w++) ts.push_back(nd[1].read_shared(env.line_at(set, 20 + w)));
    env.wait_all(ts);
    ts.delete();
    for (int w = 0; w < VH_WAY_N; w++) ts.push_back(nd[2].read_shared(env.line_at(set, 20 + w)));
    env.wait_all(ts);
    settle();
    env.cycles(env.rng.range(0, 63));
    read_count(VH_EV_BI_TIMEOUT, b0);
    read_count(VH_EV_RSP_STRAY, r0);
    nd[1].lose_bi_next = 1;
    t = nd[3].read_shared(env.line_at(set, 60));
    while (nd[1].lose_bi_next != 0) @(posedge env.vif.clk);
    while (env.now < nd[1].lost_bi_at + delay) @(posedge env.vif.clk);
    nd[1].serve_snoop(nd[1].lost_bi);
    env.wait_done(t);
    env.cycles(600);
    settle();
    read_count(VH_EV_BI_TIMEOUT, b1);
    read_count(VH_EV_RSP_STRAY, r1);
    what = $sformatf("back-invalidation round %0d, core 1 answers %0d cycles after the snoop", k,
                     delay);
    if (b1 == b0) begin
      taken++;
      expect_that(r1 == r0, $sformatf(
                  "%s: no BI_TIMEOUT, yet %0d SnpResps were strays", what, r1 - r0));
    end else begin
      closed++;
      expect_that(r1 - r0 == 1, $sformatf(
                  "%s: BI_TIMEOUT logged, yet the answer was taken (%0d strays)", what, r1 - r0));
    end
  end
  $display("answer_race_bi: %0d rounds, %0d taken, %0d closed by the timeout", rounds, taken,
           closed);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

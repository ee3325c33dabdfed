// TRK_TIMEOUT and BI_TIMEOUT rewritten while waits are open, included in vh_tb_tests

// Directed: one held SnpResp per case
// ---------------------------------------------------------------------------

// Cycles from the snoop to the TRK_TIMEOUT count moving, read every few cycles
task timeout_regs_watch(int prior, longint since, output longint fired);
  int seen = prior;
  while (seen == prior) begin
    env.cycles(4);
    read_count(VH_EV_TRK_TIMEOUT, seen);
    if (env.now - since > 20000) begin
      env.fail("no tracker timeout within 20,000 cycles of the held snoop");
      return;
    end
  end
  fired = env.now - since;
endtask

// Cores 1 and 2 share the line, core 3 reads it unique, and core 2 holds its SnpResp. The
// register is written `delay` cycles after the snoop reaches core 2. We report which reading
// the slice follows: every tick counted against the setting in force at that tick, or the
// whole wait run on the setting it started with. Anything else fails.
task timeout_regs_case(string what, int index, int div0, int lim0, int delay, int div1, int lim1);
  line_t x = env.line_at(930 + index, 61);
  vh_tb_txn t;
  int prior;
  longint t_snoop;
  longint t_write;
  longint fired;
  longint tick_lo;
  longint tick_hi;
  longint start_lo;
  longint start_hi;
  longint count;
  longint fire_at;
  bit per_tick;
  bit at_start;

  own_clean(1, x);
  read_expect(2, x, VH_ST_SC, 1, {what, ": second reader"});
  settle();
  timeouts_now(prior);
  set_timeout(div0, lim0);

  nd[2].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  while (nd[2].held_snp.size() == 0) @(posedge env.vif.clk);
  t_snoop = env.now;
  env.cycles(delay);
  set_timeout(div1, lim1);
  t_write = env.now - t_snoop;
  timeout_regs_watch(prior, t_snoop, fired);

  // Setting at the wait start: the limit-th tick of the first divider
  start_lo = longint'(lim0 - 1) * div0 - 16;
  start_hi = longint'(lim0) * div0 + 24;

  // Setting at each tick: ticks counted by the write, then one more tick if that already
  // reaches the new limit, else the rest at the new divider
  count = t_write / div0;
  if (count >= lim1) begin
    tick_lo = t_write - 16;
    tick_hi = t_write + div1 + div0 + 24;
  end else begin
    fire_at = t_write + longint'(lim1 - count - 1) * div1;
    tick_lo = fire_at - div0 - 16;
    tick_hi = fire_at + div1 + div0 + 24;
  end
  per_tick = fired >= tick_lo && fired <= tick_hi;
  at_start = fired >= start_lo && fired <= start_hi;
  $display(
      "timeout_regs %s: %0d x %0d, written %0d x %0d at cycle %0d, fired at cycle %0d; per tick %0d to %0d%s, at wait start %0d to %0d%s",
      what, lim0, div0, lim1, div1, t_write, fired, tick_lo, tick_hi, per_tick ? " (match)" : "",
      start_lo, start_hi, at_start ? " (match)" : "");
  expect_that(per_tick || at_start, $sformatf(
              "%s: timeout fired %0d cycles after the snoop, which neither the setting at each tick nor the setting at the wait start gives",
              what,
              fired
              ));

  env.wait_done(t);
  nd[2].release_rsp();
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
endtask

task t_timeout_regs_open_wait();
  start();
  timeout_regs_case("limit raised", 0, 64, 4, 100, 64, 12);
  timeout_regs_case("limit lowered below the count", 1, 64, 12, 300, 64, 2);
  timeout_regs_case("limit lowered above the count", 2, 64, 12, 130, 64, 6);
  timeout_regs_case("divider lowered", 3, 256, 3, 100, 16, 3);
  timeout_regs_case("divider raised", 4, 16, 8, 40, 128, 8);
  env.finish();
endtask

// Random: rewrites under traffic with late snoop answers
// ---------------------------------------------------------------------------

// The shortest tracker and back-invalidation timeouts drawn stay above 400 cycles, so prompt
// agents and memory never time out, and only the late SnpResps of clean sharers can
task timeout_regs_draw(output int div, output int lim, output int bi);
  div = 32 << env.rng.range(0, 2);
  lim = env.rng.range(1 + (400 + div - 1) / div, 15);
  bi  = env.rng.range(1 + (400 + div - 1) / div, 15);
endtask

task t_timeout_regs_traffic();
  int sets = 32;
  int len = 20000;
  int late = 0;
  int writes = 0;
  int strays;
  int timeouts;
  int bi_timeouts;
  int div;
  int lim;
  int bi;
  longint stop;
  void'($value$plusargs("sets=%d", sets));
  void'($value$plusargs("cycles=%d", len));
  env.mesh.limit = '{4, 6, 8};
  env.mesh.ret_delay_max = 6;
  start();
  timeout_regs_draw(div, lim, bi);
  set_timeout(div, lim);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(bi));
  env.gen.build(sets, 256, 32, 16, 16);
  foreach (nd[n]) begin
    nd[n].l2_sets = 16;
    nd[n].l2_ways = 4;
    nd[n].max_out = 4;
    nd[n].snp_delay_max = 12;
    nd[n].qos = 2'(env.rng.range(0, 3));
    env.gen.rate_pct[n] = 8;
  end
  env.gen.w_core = '{20, 15, 45, 8, 8, 4};
  env.gen.cached_pct = 30;
  for (int k = 0; k < 8; k++) begin
    int n = env.rng.range(0, VH_CORE_N - 1);
    nd[n].late_pct = 50;
    nd[n].late_min = 50;
    nd[n].late_max = 2000;
  end
  env.mem.rd_lat_max = 120;
  env.mem.wr_lat_max = 120;
  env.gen.enable = 1;

  // Either register, or both, every 150 to 1,200 cycles
  stop = env.now + len;
  while (env.now < stop) begin
    env.cycles(env.rng.range(150, 1200));
    timeout_regs_draw(div, lim, bi);
    if (env.rng.chance(70)) begin
      set_timeout(div, lim);
      env.note($sformatf("TRK_TIMEOUT %0d x %0d", lim, div));
    end
    if (env.rng.chance(50)) begin
      env.apb_write(VH_REG_BI_TIMEOUT, 32'(bi));
      env.note($sformatf("BI_TIMEOUT %0d", bi));
    end
    writes++;
  end

  env.drain();
  foreach (nd[n]) late += nd[n].late_count;
  read_count(VH_EV_RSP_STRAY, strays);
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  read_count(VH_EV_BI_TIMEOUT, bi_timeouts);
  $display(
      "timeout_regs_traffic: %0d rewrites, %0d late SnpResps, RSP_STRAY %0d, TRK_TIMEOUT %0d, BI_TIMEOUT %0d",
      writes, late, strays, timeouts, bi_timeouts);
  expect_that(late > 0, "no snoop was answered late");
  expect_that(timeouts > 0, "no tracker timed out, so no rewrite met an open wait that fired");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// Passes waiting in P0 under random traffic on few sets, included in vh_tb_tests

// Many cores on two sets, memory answering every read within 8 to 30 cycles and a tracker
// timeout of 4 ticks of 64 cycles. I/O writes and atomics stay off cached lines, so no job
// snoops more than a few cores. Every wait on an outside agent then ends in far less than
// 193 cycles, and a pass waits in P0 at most 76 cycles, so nothing may time out: no read is
// poisoned (the memory-value checker sees every read), and no R beat comes too late.
task t_p0_wait_traffic();
  int sets = 2;
  int len = 30000;
  int rate = 25;
  int shared = 32;
  int timeouts;
  int late;
  int ack_strays;
  int rsp_strays;
  void'($value$plusargs("sets=%d", sets));
  void'($value$plusargs("cycles=%d", len));
  void'($value$plusargs("rate=%d", rate));
  void'($value$plusargs("shared=%d", shared));
  start();
  set_timeout(64, 4);
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 30;
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 30;
  env.gen.build(sets, 64, shared, 8, 8);
  env.gen.w_core = '{20, 20, 45, 8, 4, 3};
  env.gen.cached_pct = 0;
  foreach (nd[n]) begin
    nd[n].l2_sets = 4;
    nd[n].l2_ways = 4;
    nd[n].max_out = 4;
    nd[n].snp_delay_max = 8;
    nd[n].qos = 2'(env.rng.range(0, 3));
    env.gen.rate_pct[n] = rate;
  end
  env.gen.enable = 1;
  env.cycles(len);
  env.drain();
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  read_count(VH_EV_AXI_LATE, late);
  read_count(VH_EV_ACK_STRAY, ack_strays);
  read_count(VH_EV_RSP_STRAY, rsp_strays);
  $display(
      "p0_wait_traffic: %0d requests, TRK_TIMEOUT %0d, AXI_LATE %0d, ACK_STRAY %0d, RSP_STRAY %0d",
      env.gen.issued, timeouts, late, ack_strays, rsp_strays);
  expect_that(timeouts == 0, $sformatf(
              "%0d tracker timeouts with every agent answering promptly", timeouts));
  expect_that(late == 0, $sformatf("%0d R beats dropped as AXI_LATE", late));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

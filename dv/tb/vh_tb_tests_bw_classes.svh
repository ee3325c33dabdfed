// LLC-hit bandwidth with a QoS class drawn per request, included in vh_tb_tests

// 32 cores keep three ReadShared of random LLC-resident lines outstanding, each request in a
// random class, and drop every line as soon as its data has come. The window is 20,000
// cycles, with the scrubber at interval 0 when scrub is set.
task t_bw_classes(string name, bit scrub);
  line_t pool[$];
  vh_tb_txn open[VH_CORE_N][$];
  int window = 20000;
  int depth = 3;
  int aging = -1;
  int sets = 1 << env.set_w;
  int lines0;
  int lines1;
  int reads0;
  int retries0;
  int finished;
  longint t_start;
  real rate;

  void'($value$plusargs("outstanding=%d", depth));
  void'($value$plusargs("aging=%d", aging));
  start();
  if (scrub) env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
  if (aging >= 0) env.apb_write(VH_REG_QOS_AGING, 32'(aging));
  for (int k = 0; k < sets; k++) pool.push_back(env.line_at(k, 40));
  foreach (nd[n]) nd[n].max_out = 4;

  // Every line goes into the LLC through a dirty writeback
  finished = 0;
  for (int c = 0; c < VH_CORE_N; c++) begin
    fork
      automatic int core = c;
      begin
        for (int k = core; k < pool.size(); k += VH_CORE_N) begin
          vh_tb_txn t = nd[core].read_unique(pool[k]);
          env.wait_done(t);
          nd[core].write_local(pool[k]);
          t = nd[core].evict_line(pool[k], WB_DIRTY);
          env.wait_done(t);
        end
        finished++;
      end
    join_none
  end
  while (finished < VH_CORE_N) @(posedge env.vif.clk);
  settle();

  // Measurement
  reads0   = env.mem.rd_total;
  lines0   = 0;
  retries0 = 0;
  foreach (nd[n]) lines0 += nd[n].lines_received;
  t_start = env.now;
  while (env.now < t_start + window) begin
    for (int n = 0; n < VH_CORE_N; n++) begin
      for (int i = open[n].size() - 1; i >= 0; i--) begin
        if (open[n][i].done) begin
          retries0 += open[n][i].retries;
          nd[n].silent_drop(open[n][i].line);
          open[n].delete(i);
        end
      end
      while (open[n].size() < depth) begin
        line_t l;
        for (int tries = 0; tries < 16; tries++) begin
          l = pool[env.rng.range(0, pool.size()-1)];
          if (nd[n].state(l) == VH_ST_I && !nd[n].busy(l)) break;
        end
        if (nd[n].state(l) != VH_ST_I || nd[n].busy(l)) break;
        nd[n].qos = 2'(env.rng.range(0, 3));
        open[n].push_back(nd[n].read_shared(l));
      end
    end
    @(posedge env.vif.clk);
  end
  lines1 = 0;
  foreach (nd[n]) lines1 += nd[n].lines_received;
  rate = real'(lines1 - lines0) / real'(env.now - t_start);
  expect_that(env.mem.rd_total == reads0, $sformatf(
              "%0d memory reads during the LLC-hit window", env.mem.rd_total - reads0));
  $display("FIGURE %s %0.3f lines/cycle target >= 0.45 (%0d retries of finished reads)", name,
           rate, retries0);
  expect_that(rate >= 0.45, $sformatf("LLC-hit throughput %0.3f lines per cycle under 0.45", rate));
  env.finish();
endtask

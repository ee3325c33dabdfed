// LLC-hit bandwidth with ordinary core and mesh delays

function int retries_total();
  int total = 0;
  for (int q = 0; q < 4; q++) total += retries_seen[q];
  return total;
endfunction

function int grants_total();
  int total = 0;
  for (int q = 0; q < 4; q++) total += grants_seen[q];
  return total;
endfunction

function int late_retries();
  int total = 0;
  for (int n = 0; n < VH_CORE_N; n++) total += nd[n].late_retry_count;
  return total;
endfunction

// The load of bw_llc_hit_classes, but a core tops up its three reads only on its own turn,
// which comes every 1 to 15 cycles. Its CompAck leaves 0 to 4 cycles after the data, a
// retried read goes again 0 to 20 cycles after its PCrdGrant, and the mesh hands every
// outbound flit over 0 to 3 cycles late. Plusargs of the same names as the knobs widen the
// three delays.
task t_bw_llc_hit_delays(bit scrub);
  string tag = scrub ? "_scrub" : "";
  string name = {"bw_llc_hit_delays", tag};
  int window = 20000;
  int depth = 3;
  int ack_max = 4;
  int resend_max = 20;
  int deliver_max = 3;
  int lines0;
  int reads0;
  int retries0;
  int grants0;
  int retries;
  int grants;
  longint next_turn[VH_CORE_N];
  longint t_start;
  real rate;
  vh_tb_txn reads[$];

  void'($value$plusargs("outstanding=%d", depth));
  void'($value$plusargs("ack_delay_max=%d", ack_max));
  void'($value$plusargs("resend_delay_max=%d", resend_max));
  void'($value$plusargs("deliver_delay_max=%d", deliver_max));
  start();
  watch_grants();
  if (scrub) env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
  fill_llc_pool(40);
  env.note("warm-up done");

  // Core and mesh delays
  env.mesh.deliver_delay_max = deliver_max;
  for (int n = 0; n < VH_CORE_N; n++) begin
    nd[n].ack_delay_max = ack_max;
    nd[n].resend_delay_max = resend_max;
    next_turn[n] = env.now + env.rng.range(0, 15);
  end

  // Measurement
  reads0   = env.mem.rd_total;
  lines0   = lines_in_cores();
  retries0 = retries_total();
  grants0  = grants_total();
  t_start  = env.now;
  while (env.now < t_start + window) begin
    for (int n = 0; n < VH_CORE_N; n++) begin
      drop_settled_lines(nd[n]);
      if (env.now < next_turn[n]) continue;
      next_turn[n] = env.now + env.rng.range(1, 15);
      while (nd[n].outstanding() < depth) begin
        line_t line = pool_line();
        while (nd[n].busy(line) || nd[n].state(line) != VH_ST_I) line = pool_line();
        nd[n].qos = 2'(env.rng.range(0, 3));
        reads.push_back(nd[n].read_shared(line));
      end
    end
    @(posedge env.vif.clk);
  end
  rate = real'(lines_in_cores() - lines0) / real'(env.now - t_start);
  retries = retries_total() - retries0;
  grants = grants_total() - grants0;
  expect_that(env.mem.rd_total == reads0, $sformatf(
              "%0d memory reads during the LLC-hit window", env.mem.rd_total - reads0));

  settle();
  $display("FIGURE llc_hit_throughput_delays%s %0.3f lines/cycle target >= 0.45", tag, rate);
  $display("FIGURE llc_hit_delays_retry_ack%s %0d in %0d cycles", tag, retries, window);
  $display("FIGURE llc_hit_delays_pcrd_grant%s %0d in %0d cycles", tag, grants, window);
  $display("NOTE %s worst cycles/reads/retried:%s", name, class_latency(reads));
  $display("NOTE %s credited resends retried again: %0d, RetryAcks before the window: %0d", name,
           late_retries(), retries0);
  book_report(name);
  expect_that(rate >= 0.45, $sformatf("LLC-hit throughput %0.3f lines per cycle under 0.45", rate));
  book_check();
  env.finish();
endtask

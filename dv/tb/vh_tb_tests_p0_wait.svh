// Passes waiting in P0 with many trackers on few sets, included in vh_tb_tests

// Many cores on two sets, memory answering every read within 8 to 30 cycles and a tracker
// timeout of 4 ticks of 64 cycles. I/O writes and atomics stay off cached lines, so no job
// snoops more than a few cores. Every wait on an outside agent then ends in far less than
// 193 cycles, and a wait counts only once the slice's own message has left, so time spent
// in P0 does not count. Nothing may time out: no read is poisoned (the memory-value checker
// sees every read), and no R beat comes too late.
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

// Answer-to-message gaps seen at the ports, by tracker HTID (generation and index). A gap
// opens with a SnpResp, SnpData or WrData and closes with the tracker's next snoop, Comp,
// DBID response or CompData. A CompAck ends the transaction, so the next message with that
// HTID belongs to a later allocation.
longint p0_answered_at[256];
bit p0_acked[256];
longint p0_gap_worst;
int p0_gap_htid;
longint p0_gap_at;
int p0_gap_count;
bit p0_watching;

function void p0_gap_answer(bit [8:0] htid, bit ack);
  int h = int'(htid[7:0]);
  if (htid[8]) return;
  if (ack) begin
    p0_acked[h] = 1;
    p0_answered_at[h] = -1;
  end else if (!p0_acked[h]) p0_answered_at[h] = env.now;
endfunction

function void p0_gap_message(bit [8:0] htid);
  int h = int'(htid[7:0]);
  if (htid[8]) return;
  if (p0_acked[h]) p0_acked[h] = 0;
  else if (p0_answered_at[h] >= 0) begin
    p0_gap_count++;
    if (env.now - p0_answered_at[h] > p0_gap_worst) begin
      p0_gap_worst = env.now - p0_answered_at[h];
      p0_gap_htid  = h;
      p0_gap_at    = env.now;
    end
  end
  p0_answered_at[h] = -1;
endfunction

task p0_gap_watch();
  rsp_t r;
  dat_t d;
  snp_t s;
  foreach (p0_answered_at[h]) begin
    p0_answered_at[h] = -1;
    p0_acked[h] = 0;
  end
  p0_gap_worst = 0;
  p0_gap_count = 0;
  while (p0_watching) begin
    @(posedge env.vif.clk);
    if (env.vif.rsp_in_valid) begin
      r = rsp_unpack(env.vif.rsp_in_flit);
      if (r.opc == VH_RSP_SNP_RESP) p0_gap_answer(r.htid, 0);
      if (r.opc == VH_RSP_COMP_ACK) p0_gap_answer(r.htid, 1);
    end
    if (env.vif.dat_in_valid) begin
      d = dat_unpack(fbits_t'(env.vif.dat_in_flit));
      if (d.opc == VH_DAT_SNP_DATA || d.opc == VH_DAT_WR_DATA) p0_gap_answer(d.htid, 0);
    end
    if (env.vif.snp_out_valid) begin
      s = snp_unpack(env.vif.snp_out_flit);
      p0_gap_message(s.htid);
    end
    if (env.vif.rsp_out_valid) begin
      r = rsp_unpack(env.vif.rsp_out_flit);
      if (r.opc == VH_RSP_COMP || r.opc == VH_RSP_COMP_DBID || r.opc == VH_RSP_DBID)
        p0_gap_message(r.htid);
    end
    if (env.vif.dat_out_valid) begin
      d = dat_unpack(fbits_t'(env.vif.dat_out_flit));
      if (d.opc == VH_DAT_COMP_DATA) p0_gap_message(d.htid);
    end
  end
endtask

// Rounds of reads on 24 lines of one SF set, which has 16 ways. Three cores first share
// each line, then three more read it at once: a ReadUnique that snoops the sharers, a
// ReadShared forwarded by the new owner and a second ReadUnique. Cores answer snoops at
// once and memory within 4 cycles, so the passes of many trackers of the set become ready
// together, among the back-invalidations of the lines that do not fit. Between a tracker's
// last answer and its next message there is at most one directory pass (P0 wait, P1 to P4
// and a backoff), an LLC data read, the completion, and a read of the test memory.
task t_p0_wait_one_set();
  int rounds = 16;
  int lines_n = 24;
  int set = 77;
  int limit;
  line_t x[$];
  int cores[$];
  vh_tb_txn ts[$];
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("lines=%d", lines_n));
  if (lines_n > 64) lines_n = 64;
  start();
  env.mem.rd_lat_min = 2;
  env.mem.rd_lat_max = 4;
  env.mem.wr_lat_min = 2;
  env.mem.wr_lat_max = 4;
  foreach (nd[n]) begin
    nd[n].snp_delay_min = 0;
    nd[n].snp_delay_max = 0;
  end
  limit = (5 * (2 * 63 + 8 + 12) + 4 + 4 + 31) + (32 * 12 + 7 + 4) + (63 * 2 + 2 + 2) +
      env.mem.rd_lat_max;
  p0_watching = 1;
  fork
    p0_gap_watch();
  join_none

  for (int round = 0; round < rounds; round++) begin
    int pick[64][6];
    x.delete();
    for (int k = 0; k < lines_n; k++) begin
      x.push_back(env.line_at(set, 1 + round * lines_n + k));
      cores.delete();
      for (int c = 0; c < VH_CORE_N; c++) cores.push_back(c);
      cores.shuffle();
      for (int j = 0; j < 6; j++) pick[k][j] = cores[j];
    end

    // Three sharers per line
    for (int j = 0; j < 3; j++) begin
      ts.delete();
      for (int k = 0; k < lines_n; k++) ts.push_back(nd[pick[k][j]].read_shared(x[k]));
      env.wait_all(ts);
    end

    // Readers of every line at once
    ts.delete();
    for (int k = 0; k < lines_n; k++) begin
      ts.push_back(nd[pick[k][3]].read_unique(x[k]));
      ts.push_back(nd[pick[k][4]].read_shared(x[k]));
      ts.push_back(nd[pick[k][5]].read_unique(x[k]));
    end
    env.wait_all(ts);
    settle();
  end

  p0_watching = 0;
  $display("p0_wait_one_set: %0d gaps, longest %0d cycles (HTID %02h, ending at %0d), limit %0d",
           p0_gap_count, p0_gap_worst, p0_gap_htid, p0_gap_at, limit);
  expect_that(p0_gap_count > 0, "no answer was followed by a message of its tracker");
  expect_that(p0_gap_worst <= limit, $sformatf(
              "a tracker sent its next message %0d cycles after its last answer, over %0d",
              p0_gap_worst,
              limit
              ));
  env.finish();
endtask

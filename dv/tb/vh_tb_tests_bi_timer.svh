// Back-invalidation timer and its log records, included in vh_tb_tests

// Every log record of the class, as address and info words
task log_records(int cls, ref bit [31:0] addrs[$], ref bit [31:0] infos[$]);
  bit [31:0] count;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), w1);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == 5'(cls)) begin
      addrs.push_back(w1);
      infos.push_back(w3);
    end
  end
endtask

// BI_TIMEOUT and UNCONTAINED records of back-invalidations hold the line address and the
// entry in info [2:0], every other info bit 0. Cores 4 and 5 share a set, core 5 never
// answers two back-invalidations of it, and core 7 sends only the first SnpData beat of a
// dirty line.
task t_bi_timer_records();
  line_t dirty[$];
  bit [31:0] addrs[$];
  bit [31:0] infos[$];
  vh_tb_txn ts[$];
  vh_tb_txn t;
  start();
  set_timeout(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  nd[4].l2_ways = 1000;
  nd[5].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) ts.push_back(nd[5].read_shared(env.line_at(400, 20 + w)));
  env.wait_all(ts);
  ts.delete();
  for (int w = 0; w < VH_WAY_N; w++) ts.push_back(nd[4].read_shared(env.line_at(400, 20 + w)));
  env.wait_all(ts);
  ts.delete();
  settle();
  clear_log();

  // Two misses of the set, whose back-invalidations core 5 keeps unanswered
  nd[5].lose_bi_next = 2;
  nd[5].bi_seen.delete();
  ts.push_back(nd[6].read_shared(env.line_at(400, 60)));
  ts.push_back(nd[6].read_shared(env.line_at(400, 61)));
  env.wait_all(ts);
  env.cycles(800);
  settle();
  expect_that(nd[5].bi_seen.size() == 2, $sformatf(
              "core 5 got %0d back-invalidations, expected 2", nd[5].bi_seen.size()));
  log_records(VH_EV_BI_TIMEOUT, addrs, infos);
  expect_that(infos.size() == 2, $sformatf("%0d BI_TIMEOUT records, expected 2", infos.size()));
  foreach (infos[i]) begin
    bit named = 0;
    foreach (nd[5].bi_seen[s]) if (addrs[i] == 32'(addr_of(nd[5].bi_seen[s].line))) named = 1;
    $display("bi_timer_records: BI_TIMEOUT address %h info %h", addrs[i], infos[i]);
    expect_that(infos[i][15:0] == 16'(infos[i][2:0]), $sformatf(
                "BI_TIMEOUT record info %h, expected the entry alone in [2:0]", infos[i][15:0]));
    expect_that(named, $sformatf(
                "BI_TIMEOUT record address %h names no line that core 5 left unanswered", addrs[i]
                ));
  end

  // Half the dirty data of a back-invalidation: the close poisons the rest
  fill_sf_set(7, 401, 20, 1, dirty);
  clear_log();
  addrs.delete();
  infos.delete();
  nd[7].snp_data_left = 1;
  nd[7].snp_data_mask = 2'b01;
  t = nd[8].read_shared(env.line_at(401, 60));
  env.wait_done(t);
  env.cycles(800);
  settle();
  expect_that(nd[7].cut_count == 1, "no back-invalidation took dirty data from core 7");
  env.chk.home_end(nd[7].cut_line, nd[7].cut_data, nd[7].cut_psn | 8'hf0, env.now);
  log_records(VH_EV_UNCONTAINED, addrs, infos);
  expect_that(infos.size() == 1, $sformatf("%0d UNCONTAINED records, expected 1", infos.size()));
  foreach (infos[i]) begin
    $display("bi_timer_records: UNCONTAINED address %h info %h", addrs[i], infos[i]);
    expect_that(infos[i][15:0] == 16'(infos[i][2:0]), $sformatf(
                "UNCONTAINED record of a back-invalidation has info %h, expected the entry alone in [2:0]",
                infos[i][15:0]
                ));
    expect_that(addrs[i] == 32'(addr_of(nd[7].cut_line)), $sformatf(
                "UNCONTAINED record address %h, expected line %h", addrs[i], nd[7].cut_line));
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// BI_TIMEOUT lowered from 15 to 3 while a job waits for a core that never answers. The job
// has counted more ticks than the new limit by then, so it must time out at the next tick.
task bi_timer_lower(int set, int delay, int core);
  line_t held[$];
  int prior;
  int seen;
  longint snooped;
  longint written;
  longint fired;
  vh_tb_txn t;
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd15);
  fill_sf_set(core, set, 20, 0, held);
  read_count(VH_EV_BI_TIMEOUT, prior);
  nd[core].lose_bi_next = 1;
  t = nd[10].read_shared(env.line_at(set, 60));
  while (nd[core].lose_bi_next != 0) @(posedge env.vif.clk);
  snooped = nd[core].lost_bi_at;
  while (env.now < snooped + delay) @(posedge env.vif.clk);
  read_count(VH_EV_BI_TIMEOUT, seen);
  expect_that(seen == prior, $sformatf(
              "BI_TIMEOUT 15 x 64 fired within %0d cycles of the snoop", env.now - snooped));
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  written = env.now - snooped;
  while (seen == prior && env.now - snooped < 20000) begin
    env.cycles(2);
    read_count(VH_EV_BI_TIMEOUT, seen);
  end
  fired = env.now - snooped;
  $display("bi_timer_lowered: BI_TIMEOUT 3 written %0d cycles after the snoop, fired at %0d",
           written, fired);
  expect_that(seen > prior, "no BI_TIMEOUT within 20,000 cycles of the snoop");
  expect_that(fired <= written + 64 + 16, $sformatf(
              "BI_TIMEOUT lowered to 3 at cycle %0d of the job fired at cycle %0d, later than the next tick",
              written,
              fired
              ));
  env.wait_done(t);
  settle();
endtask

task t_bi_timer_lowered();
  start();
  set_timeout(64, 15);
  bi_timer_lower(410, 503, 9);
  bi_timer_lower(411, 300, 11);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

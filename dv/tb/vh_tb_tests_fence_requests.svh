// Requests of a fenced core that are already in trackers, included in vh_tb_tests

// Core n shares line x with core 1 and withholds its SnpResp to a ReadUnique of core 3. Once
// the tracker timeout has ended that job, core n owes the SnpResp until it is fenced.
task owe_snoop_response(int n, line_t x);
  vh_tb_txn t;
  int prior;
  env.apb_write(VH_REG_FENCE_LIMIT, 32'h0000_0040);
  own_clean(1, x);
  read_expect(n, x, VH_ST_SC, 1, "second reader of a clean line");
  settle();
  timeouts_now(prior);
  set_timeout(64, 4);
  nd[n].hold_rsp_next = 1;
  t = nd[3].read_unique(x);
  env.wait_done(t);
  expect_that(nd[n].held_rsp.size() == 1, "the future debtor was not snooped");
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "snoop job with a silent sharer");

  // Later jobs must outlast the fence limit, about 16,400 cycles
  set_timeout(4096, 15);
endtask

task wait_core_fenced(int n);
  bit [31:0] fenced = '0;
  for (int i = 0; i < 100 && !fenced[n]; i++) begin
    env.cycles(256);
    env.reg_read(VH_REG_FENCE_CORES, fenced);
  end
  expect_that(fenced[n], $sformatf("core %0d not fenced, FENCE_CORES reads %h", n, fenced));
endtask

task wait_held_rsp(int n);
  for (int i = 0; i < 2000 && nd[n].held_rsp.size() == 0; i++) @(posedge env.vif.clk);
  expect_that(nd[n].held_rsp.size() == 1, $sformatf("core %0d was not snooped", n));
endtask

// Core 4 reads a line whose ReadUnique job waits on a silent core, so its request waits in
// the line's chain. Core 4 is fenced meanwhile. When the job ends, its request gets the
// error CompData, and the line stays with the ReadUnique's requester.
task t_fence_request_chained();
  line_t x = env.line_at(700, 61);
  line_t y = env.line_at(701, 61);
  vh_tb_txn t;
  vh_tb_txn u;
  int reads;
  int writes;
  start();
  owe_snoop_response(4, x);

  // Long job on y, and core 4 behind it
  own_clean(6, y);
  settle();
  nd[6].hold_rsp_next = 1;
  t = nd[7].read_unique(y);
  wait_held_rsp(6);
  u = nd[4].read_shared(y);
  u.expect_err = 1;
  env.cycles(100);
  expect_that(!u.done, "ReadShared behind a running job completed early");

  // Fence, then end the job
  wait_core_fenced(4);
  env.cycles(20);
  expect_that(!u.done, "request of the fenced core completed before the job ahead of it");
  reads  = rd_count(y);
  writes = wr_count(y);
  nd[6].release_rsp();
  env.wait_done(t);
  env.wait_done(u);
  expect_that(is_unique(t.resp), $sformatf(
              "ReadUnique ahead of the fenced core granted %s", st_name(t.resp)));
  expect_that(u.err == VH_ERR_DERR, $sformatf(
              "fenced core's ReadShared completed with err %0d, expected DERR", u.err));
  settle();
  expect_that(wr_count(y) == writes, "pass of the fenced core wrote memory");
  expect_that(rd_count(y) <= reads + 1, "pass of the fenced core read memory");

  // The SF still names core 7 alone, so the next reader is served by it
  read_expect(8, y, VH_ST_SC, 7, "reader after the fenced request");

  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Core 4 reads a line unique while its dirty owner holds back its SnpResp, so the request has
// made its first pass and waits for the second. A second sharer keeps the snoop from being
// forwarded, so the owner's data comes home. Core 4 is fenced meanwhile. The second pass ends
// the request with the error CompData, grants nothing and keeps the owner's data in the LLC.
task t_fence_request_mid_pass();
  line_t x = env.line_at(702, 62);
  line_t z = env.line_at(703, 62);
  vh_tb_txn u;
  vh_tb_txn v;
  int writes;
  start();
  owe_snoop_response(4, x);

  own_dirty(9, z);
  read_expect(11, z, VH_ST_SC, 9, "sharer beside a dirty owner");
  settle();
  nd[9].hold_rsp_next = 1;
  u = nd[4].read_unique(z);
  u.expect_err = 1;
  wait_held_rsp(9);

  wait_core_fenced(4);
  env.cycles(20);
  expect_that(!u.done, "ReadUnique of the fenced core completed while its snoop was open");
  writes = wr_count(z);
  nd[9].release_rsp();
  env.wait_done(u);
  expect_that(u.err == VH_ERR_DERR, $sformatf(
              "fenced core's ReadUnique completed with err %0d, expected DERR", u.err));
  settle();
  expect_that(wr_count(z) == writes, "second pass of the fenced core wrote memory");

  // The owner's dirty data is in the LLC, and the next reader gets it from there
  v = nd[10].read_shared(z);
  env.wait_done(v);
  expect_that(v.err == VH_ERR_OK, $sformatf("reader after the fenced request got err %0d", v.err));
  expect_src(v, env.home_id, "reader after the fenced request");

  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

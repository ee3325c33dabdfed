// Reads held behind a failed write whose data came from a line buffer, included in vh_tb_tests

// A full I/O write of a line that no core and not the LLC holds goes to memory from its line
// buffer, and memory answers SLVERR 200 cycles later. A read sent once the AW is out is held
// behind the write and must get the written data with every chunk poisoned. With a ReadNoSnp
// (first round) the line is then put back into the LLC, and a later read and memory after a
// CleanShared must hold the same. The second round holds a ReadShared instead.
task berr_write_round(int round, bit cached, ref int berrs);
  line_t x = env.line_at(430 + round, 30);
  int aws;
  ldata_t d;
  ldata_t md;
  lpsn_t mp;
  vh_tb_txn t;
  vh_tb_txn rb;
  string what = $sformatf("%s held behind a failed I/O write", cached ? "ReadShared" : "ReadNoSnp");
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  env.mem.wr_lat_min = 200;
  env.mem.wr_lat_max = 200;
  env.mem.berr_once = 1;
  env.mem.berr[x] = 1;
  env.chk.home_begin(x);
  aws = env.mem.aw_lines.size();
  t   = nd[34].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  env.wait_done(t);
  while (!(env.mem.aw_lines.size() > aws && env.mem.aw_lines[$] == x)) @(posedge env.vif.clk);
  rb = cached ? nd[6].read_shared(x) : nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
  rb.allow_ud = 1;
  env.wait_done(rb);
  $display("berr_write_data: %s got psn %b, data %s", what, rb.psn,
           rb.data == d ? "the written line" : (rb.data == '0 ? "zero" : "other"));
  expect_that(rb.psn == 8'hff && rb.data == d, $sformatf(
              "%s: psn %b and %s, expected the written data with every chunk poisoned",
              what,
              rb.psn,
              rb.data == d ? "the written data" : (rb.data == '0 ? "data 0" : "other data")
              ));
  env.chk.home_end(x, d, 8'hff, t.t_issue);
  settle();
  berrs++;
  expect_count(VH_EV_AXI_BERR, berrs, what);
  if (cached) begin
    restore_memory_latency();
    return;
  end

  // The restored line, from the LLC and then from memory
  t = nd[37].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 8'hff && t.data == d, $sformatf(
              "read of the restored line: psn %b and %s, expected the written data poisoned",
              t.psn,
              t.data == d ? "the written data" : (t.data == '0 ? "data 0" : "other data")
              ));
  restore_memory_latency();
  t = nd[35].clean_shared(x);
  env.wait_done(t);
  settle();
  env.mem.peek(x, md, mp);
  expect_that(mp == 8'hff && md == d, $sformatf(
              "memory after a CleanShared of the restored line: psn %b and %s",
              mp,
              md == d ? "the written data" : (md == '0 ? "data 0" : "other data")
              ));
endtask

task t_berr_buffer_write_data();
  int berrs = 0;
  start();
  berr_write_round(0, 0, berrs);
  berr_write_round(1, 1, berrs);
  env.mem.berr_once = 0;
  env.finish();
endtask

// Error, timeout, exclusive and register tests, included in vh_tb_tests

task read_count(int c, output int n);
  bit [31:0] v;
  env.reg_read(env.err_cnt_addr(c), v);
  n = int'(v);
endtask

task expect_count(int c, int n, string what);
  int got;
  read_count(c, got);
  expect_that(got == n, $sformatf("%s: ERR_CNT[%0d] is %0d, expected %0d", what, c, got, n));
endtask

task expect_count_min(int c, int n, string what);
  int got;
  read_count(c, got);
  expect_that(got >= n, $sformatf("%s: ERR_CNT[%0d] is %0d, expected at least %0d", what, c, got, n
              ));
endtask

task expect_reg(bit [11:0] addr, bit [31:0] value, string what);
  bit [31:0] v;
  env.reg_read(addr, v);
  expect_that(v == value, $sformatf("%s (%h) reads %h, expected %h", what, addr, v, value));
endtask

task set_timeout(int tick_div, int limit);
  env.apb_write(VH_REG_TRK_TIMEOUT, {12'h0, 4'(limit), 16'(tick_div)});
endtask

// AXI SLVERR and DECERR on R poison every chunk
task t_axi_rerr();
  line_t x = env.line_at(800, 22);
  line_t y = env.line_at(801, 22);
  vh_tb_txn t;
  bit [31:0] info;
  start();
  env.mem.rerr[x] = 1;
  void'(env.chk.get(x));
  t = nd[0].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("SLVERR read returned poison %b", t.psn));

  env.mem.rerr_code = 2'b11;
  env.mem.rerr[y]   = 1;
  void'(env.chk.get(y));
  t = nd[32].read_nosnp(addr_of(y), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("DECERR read returned poison %b", t.psn));
  settle();

  expect_count_min(VH_EV_AXI_RERR, 2, "AXI read errors");
  env.reg_read(VH_REG_RAS_FIRST_INFO, info);
  expect_that(info[31] && info[4:0] == VH_EV_AXI_RERR, $sformatf(
              "first RAS event is %h, expected an AXI_RERR record", info));
  env.reg_read(VH_REG_RAS_FIRST_SYN, info);
  expect_that(info[3:2] == 2'b10, $sformatf("first AXI_RERR record holds RRESP %0d", info[3:2]));
  env.mem.rerr.delete(x);
  env.mem.rerr.delete(y);
  env.finish();
endtask

// Fill one LLC set with dirty lines until a victim write has taken the B error
task fill_until_victim(int set, int tag, inout int next);
  while (env.mem.berr_budget != 0) begin
    line_t l = env.line_at(set, tag + next);
    int core = next % 8;
    own_dirty(core, l);
    writeback(core, l, WB_DIRTY);
    next++;
    expect_that(next < 40, "no LLC victim after 40 dirty lines in one set");
  end
endtask

// B error on a victim write, first with a read held behind it, then without
task t_axi_berr();
  int next = 0;
  line_t v;
  vh_tb_txn t;
  start();
  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;

  // Every line of the set fails its write, but only one B error is given per phase
  // so that a line restored into the full set does not start a chain of victims.
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(810, 30+k)] = 1;

  // Held read gets the written data poisoned, with dirtiness (UD)
  env.mem.berr_budget = 1;
  fill_until_victim(810, 30, next);
  v = env.mem.berr_pending;
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
  t = nd[20].read_shared(v);
  t.allow_ud = 1;
  env.wait_done(t);
  expect_that(env.mem.berr_seen >= 1, "read of the victim line finished before its B response");
  expect_grant(t, VH_ST_UD, "read held behind a failed write");
  expect_that(t.psn == 8'hff, $sformatf("read held behind a failed write has poison %b", t.psn));

  // Nothing held: the line goes back into the LLC dirty and poisoned
  env.mem.berr_budget = 1;
  fill_until_victim(810, 30, next);
  v = env.mem.berr_pending;
  while (env.mem.berr_seen < 2) @(posedge env.vif.clk);
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
  settle();
  t = nd[21].read_shared(v);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("read after a failed victim write has poison %b", t.psn));

  expect_count(VH_EV_AXI_BERR, 2, "victim writes with B errors");
  expect_count(VH_EV_UNCONTAINED, 2, "victim writes with B errors");
  env.mem.berr.delete();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  env.finish();
endtask

// Memory slower than the tracker timeout, then the trackers are used again
task t_mem_timeout_reuse();
  line_t x = env.line_at(820, 23);
  vh_tb_txn t;
  vh_tb_txn ts[$];
  start();
  set_timeout(16, 2);
  env.mem.rd_lat_min = 400;
  env.mem.rd_lat_max = 400;
  t = nd[0].read_shared(x);
  t.expect_poison = 1;
  env.wait_done(t);
  expect_that(t.t_done - t.t_wire < 200, $sformatf(
              "timed-out read took %0d cycles", t.t_done - t.t_wire));
  nd[0].silent_drop(x);
  while (env.mem.rd_out > 0) @(posedge env.vif.clk);
  env.cycles(20);
  expect_count(VH_EV_TRK_TIMEOUT, 1, "read timed out");
  expect_count_min(VH_EV_AXI_LATE, 1, "late read beats");

  // Normal memory again, and enough reads to cycle through every tracker
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  for (int k = 0; k < 128; k++)
    ts.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(821 + k % 8, 24 + k / 8)));
  env.wait_all(ts);
  read_expect(1, x, -1, -1, "read of the line after its timeout");
  expect_count(VH_EV_TRK_TIMEOUT, 1, "reads after the timeout");
  env.finish();
endtask

// WrData or CompAck never sent, closed by a short timeout
task t_missing_write_data();
  line_t x = env.line_at(830, 25);
  line_t y = env.line_at(831, 25);
  line_t z = env.line_at(832, 25);
  vh_tb_txn t;
  ldata_t d = '0;
  int snoops;
  start();
  set_timeout(64, 2);
  env.mem.rd_lat_max = 20;
  env.mem.wr_lat_max = 20;

  // Writeback without its data: poisoned, and the writer leaves the SF
  own_dirty(1, y);
  t = nd[1].evict_line(y, WB_DIRTY);
  t.no_data = 1;
  env.wait_done(t);
  env.chk.home_end(y, env.chk.current(y), 8'hff, env.now);
  env.cycles(300);
  snoops = 0;
  foreach (nd[1].snp_seen[k]) snoops += nd[1].snp_seen[k];
  t = nd[2].read_shared(y);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("line after missing writeback data has poison %b", t.psn));
  foreach (nd[1].snp_seen[k]) snoops -= nd[1].snp_seen[k];
  expect_that(snoops == 0, "writer of a timed-out writeback was still snooped");

  // Missing CompAck: the tracker frees and the line moves on
  t = nd[3].read_shared(z);
  t.no_ack = 1;
  env.wait_done(t);
  t = nd[4].read_unique(z);
  env.wait_done(t);
  expect_that(nd[3].state(z) == VH_ST_I, "reader kept its copy after a ReadUnique");

  // I/O write without its data: the whole line is written poisoned
  t = nd[32].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  t.no_data = 1;
  env.wait_done(t);
  env.chk.home_end(x, env.chk.current(x), 8'hff, t.t_issue);
  env.cycles(300);
  t = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("line after missing I/O data has poison %b", t.psn));

  expect_count(VH_EV_TRK_TIMEOUT, 3, "missing WrData and CompAck");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// ExclLoad and ExclStore, succeeding and failing against competing writes
task t_excl_pair();
  line_t x = env.line_at(840, 26);
  line_t y = env.line_at(841, 26);
  line_t z = env.line_at(842, 26);
  vh_tb_txn t;
  vh_tb_txn a;
  vh_tb_txn b;
  start();

  // Success from a shared copy
  own_clean(2, x);
  t = nd[1].request(VH_REQ_EXCL_LOAD, addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  t = nd[1].request(VH_REQ_EXCL_STORE, addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.err == VH_ERR_EXOK, $sformatf("ExclStore with a live monitor got err %0d", t.err));
  expect_that(is_unique(nd[1].state(x)), "successful ExclStore left the line shared");
  expect_that(nd[2].state(x) == VH_ST_I, "other sharer kept its copy over an ExclStore");
  nd[1].write_local(x);

  // Two ExclStores at once: exactly one wins
  own_clean(5, y);
  t = nd[1].request(VH_REQ_EXCL_LOAD, addr_of(y), VH_SIZE_LINE);
  env.wait_done(t);
  t = nd[3].request(VH_REQ_EXCL_LOAD, addr_of(y), VH_SIZE_LINE);
  env.wait_done(t);
  a = nd[1].request(VH_REQ_EXCL_STORE, addr_of(y), VH_SIZE_LINE);
  b = nd[3].request(VH_REQ_EXCL_STORE, addr_of(y), VH_SIZE_LINE);
  env.wait_done(a);
  env.wait_done(b);
  expect_that((a.err == VH_ERR_EXOK) != (b.err == VH_ERR_EXOK), $sformatf(
              "competing ExclStores got err %0d and %0d", a.err, b.err));
  expect_that(a.err == VH_ERR_EXFAIL || b.err == VH_ERR_EXFAIL, "losing ExclStore not EXFAIL");

  // A ReadUnique and a WriteNoSnp between the pair clear the monitor
  own_clean(6, z);
  t = nd[1].request(VH_REQ_EXCL_LOAD, addr_of(z), VH_SIZE_LINE);
  env.wait_done(t);
  t = nd[4].read_unique(z);
  env.wait_done(t);
  t = nd[1].request(VH_REQ_EXCL_STORE, addr_of(z), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.err == VH_ERR_EXFAIL, $sformatf("ExclStore after a ReadUnique got err %0d", t.err));
  t = nd[1].request(VH_REQ_EXCL_LOAD, addr_of(z), VH_SIZE_LINE);
  env.wait_done(t);
  io_write(32, z, 0, VH_SIZE_LINE);
  t = nd[1].request(VH_REQ_EXCL_STORE, addr_of(z), VH_SIZE_LINE);
  env.wait_done(t);
  expect_that(t.err == VH_ERR_EXFAIL, $sformatf("ExclStore after a WriteNoSnp got err %0d", t.err));
  read_expect(7, z, -1, -1, "read after the exclusive pair");
  env.finish();
endtask

// Partial I/O writes that miss everywhere, over poisoned chunks
task t_io_partial_write_miss_poison();
  line_t x = env.line_at(850, 27);
  start();
  env.mem.data[x] = mem_pattern(x);
  env.mem.psn[x]  = 8'b0010_0100;
  void'(env.chk.get(x));
  io_write(32, x, 16, 3);
  io_write(33, x, 40, 2);
  settle();
  expect_that(env.mem.psn[x] == 8'b0010_0000, $sformatf(
              "memory holds poison %b after the partial writes, expected 00100000", env.mem.psn[x]
              ));
  read_expect(0, x, -1, -1, "read after partial writes over poison");
  env.finish();
endtask

// Register file: reset values, access types, PSTRB, PSLVERR, W1C, WC and the log
task t_registers();
  bit [31:0] v;
  bit err;
  bit [11:0] bad[11] = '{
      12'h00c,
      12'h03c,
      12'h0fc,
      12'h11c,
      12'h1a0,
      12'h280,
      12'h330,
      12'h400,
      12'hffc,
      12'h001,
      12'h102
  };
  vh_tb_txn t;
  line_t junk = env.line_at(860, 28);
  start();

  // Reset values
  expect_reg(VH_REG_ID, 32'h5648_0001, "ID");
  expect_reg(VH_REG_STRAP, {19'h0, env.slice, 1'b0, env.home_id}, "STRAP");
  expect_reg(VH_REG_STATUS, 32'h1, "STATUS");
  expect_reg(VH_REG_TRK_TIMEOUT, 32'h000f_0400, "TRK_TIMEOUT");
  expect_reg(VH_REG_PF_THRESH, 32'h8, "PF_THRESH");
  expect_reg(VH_REG_QOS_SHARE, 32'h0808_0808, "QOS_SHARE");
  expect_reg(VH_REG_GRANT_RECLAIM, 32'h1000, "GRANT_RECLAIM");
  expect_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING");
  expect_reg(VH_REG_SCRUB_CTRL, 32'h0100_0000, "SCRUB_CTRL");
  expect_reg(VH_REG_BI_TIMEOUT, 32'hf, "BI_TIMEOUT");
  expect_reg(VH_REG_RAS_STATUS, 0, "RAS_STATUS");
  expect_reg(VH_REG_RAS_IRQ_EN, 0, "RAS_IRQ_EN");
  for (int a = 'h108; a <= 'h118; a += 4) expect_reg(12'(a), 0, "RAS first record or log control");
  for (int a = 'h120; a < 'h1a0; a += 4) expect_reg(12'(a), 0, "RAS_LOG");
  for (int c = 0; c < 32; c++) expect_reg(env.err_cnt_addr(c), 0, "ERR_CNT");
  for (int k = 0; k < 11; k++) expect_reg(12'(VH_REG_PERF_BASE + 4 * k), 0, "PERF");
  env.reg_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_CYCLES), v);
  expect_that(v > 1000, $sformatf("PERF cycles reads %0d after initialization", v));
  expect_that(!env.vif.irq, "irq high after reset");

  // Read-write fields, reserved bits and byte strobes
  env.apb_write(VH_REG_TRK_TIMEOUT, '1);
  expect_reg(VH_REG_TRK_TIMEOUT, 32'h000f_ffff, "TRK_TIMEOUT all ones");
  env.apb_write(VH_REG_PF_THRESH, '1);
  expect_reg(VH_REG_PF_THRESH, 32'h7f, "PF_THRESH all ones");
  env.apb_write(VH_REG_GRANT_RECLAIM, '1);
  expect_reg(VH_REG_GRANT_RECLAIM, 32'hffff, "GRANT_RECLAIM all ones");
  env.apb_write(VH_REG_QOS_AGING, '1);
  expect_reg(VH_REG_QOS_AGING, 32'hff, "QOS_AGING all ones");
  env.apb_write(VH_REG_SCRUB_CTRL, 32'hfffe_fffe);
  expect_reg(VH_REG_SCRUB_CTRL, 32'hfffe_0000, "SCRUB_CTRL");
  env.apb_write(VH_REG_BI_TIMEOUT, '1);
  expect_reg(VH_REG_BI_TIMEOUT, 32'hf, "BI_TIMEOUT all ones");
  env.apb_write(VH_REG_QOS_SHARE, 32'h1234_5678, 4'b0101);
  expect_reg(VH_REG_QOS_SHARE, 32'h0834_0878, "QOS_SHARE after a write of bytes 0 and 2");
  env.apb_write(VH_REG_QOS_SHARE, 32'hffff_ffff, 4'b1000);
  expect_reg(VH_REG_QOS_SHARE, 32'h7f34_0878, "QOS_SHARE after a write of byte 3");
  env.apb_write_resp(VH_REG_PF_THRESH, 32'h5, 4'hf, v, err);
  expect_that(!err && v == 0, $sformatf("write returned PRDATA %h PSLVERR %0d", v, err));
  env.apb_write(VH_REG_TRK_TIMEOUT, 32'h000f_0400);
  env.apb_write(VH_REG_PF_THRESH, 32'h8);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0100_0000);

  // Read-only registers ignore writes without an error
  env.apb_write_resp(VH_REG_ID, 32'h0, 4'hf, v, err);
  expect_that(!err, "write to ID returned PSLVERR");
  expect_reg(VH_REG_ID, 32'h5648_0001, "ID after a write");
  env.apb_write_resp(VH_REG_STATUS, 32'h0, 4'hf, v, err);
  expect_that(!err, "write to STATUS returned PSLVERR");
  expect_reg(VH_REG_STATUS, 32'h1, "STATUS after a write");

  // Holes and unaligned offsets
  foreach (bad[i]) begin
    env.apb_read(bad[i], v, err);
    expect_that(err && v == 0, $sformatf("read of %h: PSLVERR %0d data %h", bad[i], err, v));
    env.apb_write_resp(bad[i], '1, 4'hf, v, err);
    expect_that(err, $sformatf("write of %h gave no PSLVERR", bad[i]));
  end

  // One logged event: status, counter, first record, log entry
  t = nd[33].request(5'h0e, addr_of(junk), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);
  env.cycles(10);
  expect_reg(VH_REG_RAS_STATUS, 32'h1, "RAS_STATUS after an unknown opcode");
  expect_reg(env.err_cnt_addr(VH_EV_UNKNOWN_OPC), 1, "ERR_CNT[UNKNOWN_OPC]");
  expect_reg(VH_REG_RAS_FIRST_INFO, 32'h8000_0000 | (32'd33 << 8), "RAS_FIRST_INFO");
  expect_reg(VH_REG_RAS_FIRST_ADDR_LO, 32'(addr_of(junk)), "RAS_FIRST_ADDR_LO");
  expect_reg(VH_REG_RAS_FIRST_ADDR_HI, 32'(addr_of(junk) >> 32), "RAS_FIRST_ADDR_HI");
  expect_reg(VH_REG_RAS_FIRST_SYN, {16'h0, 2'd0, 1'b0, 5'h0e, t.txnid}, "RAS_FIRST_SYN");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h1, "RAS_LOG_CTRL after one event");
  expect_reg(VH_REG_RAS_LOG_BASE, 32'h8000_0000 | (32'd33 << 8), "RAS_LOG[0] info");
  expect_that(!env.vif.irq, "irq high with every enable clear");

  // Interrupt enable and W1C
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h1);
  env.cycles(2);
  expect_that(env.vif.irq, "irq low with an enabled status bit set");
  env.apb_write(VH_REG_RAS_STATUS, 32'h1, 4'h0);
  expect_reg(VH_REG_RAS_STATUS, 32'h1, "RAS_STATUS after a write with no strobe");
  env.apb_write(VH_REG_RAS_STATUS, 32'hffff_fffe, 4'hf);
  expect_reg(VH_REG_RAS_STATUS, 32'h1, "RAS_STATUS after writing zero to its bit");
  env.apb_write(VH_REG_RAS_STATUS, 32'h1, 4'h1);
  expect_reg(VH_REG_RAS_STATUS, 32'h0, "RAS_STATUS after W1C");
  env.cycles(2);
  expect_that(!env.vif.irq, "irq high after its status bit was cleared");
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0);

  // Write-to-clear counters ignore data and strobes
  env.apb_write(env.err_cnt_addr(VH_EV_UNKNOWN_OPC), 32'h5, 4'h0);
  expect_reg(env.err_cnt_addr(VH_EV_UNKNOWN_OPC), 0, "ERR_CNT after a write");
  env.apb_write(12'(VH_REG_PERF_BASE + 4 * VH_PERF_CYCLES), 32'h0);
  env.reg_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_CYCLES), v);
  expect_that(v < 32, $sformatf("PERF cycles reads %0d just after a clear", v));

  // Log order and overflow: nine events fill eight entries
  for (int k = 0; k < 9; k++) begin
    t = nd[34].request(5'h1f, addr_of(junk), VH_SIZE_LINE);
    t.expect_err = 1;
    env.wait_done(t);
    if (k < 7) begin
      env.cycles(10);
      expect_reg(12'(VH_REG_RAS_LOG_BASE + 16 * (k + 1) + 12), {2'd0, 1'b0, 5'h1f, t.txnid},
                 "RAS_LOG info in arrival order");
    end
  end
  env.cycles(10);
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h108, "RAS_LOG_CTRL after nine events");
  expect_reg(VH_REG_RAS_FIRST_INFO, 32'h8000_0000 | (32'd33 << 8), "RAS_FIRST_INFO kept");
  expect_reg(env.err_cnt_addr(VH_EV_UNKNOWN_OPC), 9, "ERR_CNT[UNKNOWN_OPC]");
  env.apb_write(VH_REG_RAS_LOG_CTRL, 32'h8000_0000);
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h0, "RAS_LOG_CTRL after emptying the log");
  expect_reg(VH_REG_RAS_FIRST_INFO, 32'h0, "RAS_FIRST_INFO after emptying the log");
  expect_reg(VH_REG_RAS_LOG_BASE, 32'h0, "RAS_LOG[0] after emptying the log");
  env.finish();
endtask

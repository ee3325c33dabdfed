// Performance counters and RAS register side effects, included in vh_tb_tests

// Port counts that the performance counters must match
typedef struct {
  int req;
  int retry;
  int decline;
  int snp;
  int dat;
  int axi_rd;
  int axi_wr;
  int bi;
} port_counts_t;

function port_counts_t port_counts();
  port_counts_t c;
  c.req = env.mesh.sent[CH_REQ];
  c.snp = env.mesh.recv[OUT_SNP];
  c.dat = env.mesh.recv[OUT_DAT];
  c.axi_rd = env.mem.rd_total;
  c.axi_wr = env.mem.wr_total;
  c.retry = 0;
  c.decline = 0;
  c.bi = 0;
  foreach (nd[n]) begin
    c.retry += nd[n].retry_count;
    c.decline += nd[n].decline_count;
    c.bi += nd[n].snp_seen[VH_SNP_CLEAN_INVALID];
  end
  return c;
endfunction

task perf_read(int k, output bit [31:0] v);
  env.reg_read(12'(VH_REG_PERF_BASE + 4 * k), v);
endtask

task expect_perf(int k, int want, string what);
  bit [31:0] v;
  perf_read(k, v);
  expect_that(v == 32'(want), $sformatf("PERF[%0d] (%s) reads %0d, expected %0d", k, what, v, want
              ));
endtask

// LLC hits and misses so far
task expect_llc(int hits, int misses, string what);
  expect_perf(VH_PERF_LLC_HIT, hits, {"LLC hits after ", what});
  expect_perf(VH_PERF_LLC_MISS, misses, {"LLC misses after ", what});
endtask

// Every counter of PERF against the ports and the LLC outcome of each request
task t_perf_counters();
  line_t a = env.line_at(900, 1);
  line_t b = env.line_at(901, 1);
  line_t c = env.line_at(902, 1);
  line_t d = env.line_at(903, 1);
  line_t e = env.line_at(904, 1);
  line_t f = env.line_at(905, 1);
  line_t g = env.line_at(906, 1);
  line_t h = env.line_at(907, 1);
  line_t w = env.line_at(908, 1);
  line_t held[$];
  port_counts_t start_counts;
  port_counts_t end_counts;
  vh_tb_txn t;
  vh_tb_txn pair[$];
  int hits = 0;
  int misses = 0;
  int accepted;
  bit [31:0] v;
  bit [31:0] busy;
  bit [31:0] cycles_a;
  bit [31:0] cycles_b;
  longint at_a;
  longint at_b;
  start();
  for (int k = 0; k < VH_PERF_N; k++) env.apb_write(12'(VH_REG_PERF_BASE + 4 * k), 32'h0);
  start_counts = port_counts();

  // Reads from memory and from an owner
  own_clean(0, a);
  misses++;
  read_expect(1, a, VH_ST_SC, 0, "ReadShared forwarded by the owner");
  misses++;
  expect_llc(hits, misses, "reads from memory and from an owner");

  // LLC hits: a ReadShared, a ReadNoSnp and an atomic on a dirty LLC line
  own_dirty(2, b);
  misses++;
  writeback(2, b, WB_DIRTY);
  read_expect(3, b, VH_ST_SC, env.home_id, "ReadShared of a dirty LLC line");
  hits++;
  t = nd[32].read_nosnp(addr_of(b) | 48'd8, 3'd3);
  env.wait_done(t);
  hits++;
  env.chk.home_begin(b);
  t = nd[33].atomic(VH_REQ_ATOM_ADD, addr_of(b), 3'd3, 64'd1, 64'd0);
  t.home_write = 1;
  env.wait_done(t);
  hits++;
  expect_llc(hits, misses, "hits on a dirty LLC line");

  // Atomic on a memory line, ExclLoad, and an Upgrade from a core that is not listed
  env.chk.home_begin(c);
  t = nd[34].atomic(VH_REQ_ATOM_SWAP, addr_of(c) | 48'd16, 3'd3, 64'd9, 64'd0);
  t.home_write = 1;
  env.wait_done(t);
  misses++;
  t = nd[4].request(VH_REQ_EXCL_LOAD, addr_of(d), VH_SIZE_LINE);
  env.wait_done(t);
  expect_grant(t, VH_ST_UC, "ExclLoad of an unshared line");
  misses++;
  expect_llc(hits, misses, "an atomic on a memory line and an ExclLoad");
  own_dirty(6, e);
  misses++;
  writeback(6, e, WB_DIRTY);
  t = nd[5].request(VH_REQ_UPGRADE, addr_of(e), VH_SIZE_LINE);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, "Upgrade of an unlisted core over a dirty LLC line");
  hits++;
  expect_llc(hits, misses, "an Upgrade of an unlisted core");

  // An Upgrade of a listed sharer passes no LLC lookup that counts
  own_clean(7, f);
  misses++;
  read_expect(8, f, VH_ST_SC, 7, "ReadShared forwarded by the owner");
  misses++;
  t = nd[8].upgrade(f);
  env.wait_done(t);
  expect_llc(hits, misses, "an Upgrade of a listed sharer");

  // ReadUnique of a line held by two sharers
  t = nd[10].read_unique(a);
  env.wait_done(t);
  misses++;
  expect_llc(hits, misses, "a ReadUnique of a shared line");

  // Requests that count no LLC outcome, apart from the ReadNoSnp that reads back the write
  t = nd[35].clean_shared(c);
  env.wait_done(t);
  t = nd[36].request(VH_REQ_MAKE_INVALID, addr_of(b), VH_SIZE_LINE);
  env.wait_done(t);
  io_write(37, w, 0, VH_SIZE_LINE);
  misses++;
  t = nd[10].evict_line(a, WB_DIRTY);
  env.wait_done(t);
  expect_llc(hits, misses, "writes, CleanShared and MakeInvalid");

  // Declined, then accepted prefetches
  env.apb_write(VH_REG_PF_THRESH, 32'h7f);
  t = nd[9].prefetch(g);
  env.wait_done(t);
  expect_that(t.declined, "PrefetchRead with PF_THRESH above 64 was not declined");
  expect_llc(hits, misses, "a declined PrefetchRead");
  env.apb_write(VH_REG_PF_THRESH, 32'h0);
  t = nd[9].prefetch(g);
  env.wait_done(t);
  expect_that(!t.declined, "PrefetchRead with PF_THRESH 0 was declined");
  misses++;
  expect_llc(hits, misses, "an accepted PrefetchRead");
  env.apb_write(VH_REG_PF_THRESH, 32'(VH_RST_PF_THRESH));

  // Class 0 holds only the pool tracker, so the second of two reads is retried
  env.apb_write(VH_REG_QOS_SHARE, 32'h3f3f_3f00);
  env.mem.rd_lat_min = 300;
  env.mem.rd_lat_max = 300;
  nd[38].qos = 0;
  nd[39].qos = 0;
  pair.push_back(nd[38].read_nosnp(addr_of(h), VH_SIZE_LINE));
  pair.push_back(nd[39].read_nosnp(addr_of(h) | 48'd32, 3'd5));
  env.wait_all(pair);
  misses += 2;
  expect_llc(hits, misses, "a retried ReadNoSnp");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.apb_write(VH_REG_QOS_SHARE, {4{8'(VH_RST_QOS_SHARE)}});

  // One SF eviction
  fill_sf_set(11, 910, 1, 0, held);
  misses += VH_WAY_N;
  t = nd[11].read_shared(env.line_at(910, 1 + VH_WAY_N));
  env.wait_done(t);
  misses++;
  settle();

  end_counts = port_counts();
  accepted   = end_counts.req - start_counts.req;
  accepted -= (end_counts.retry - start_counts.retry) + (end_counts.decline - start_counts.decline);
  expect_that(end_counts.retry > start_counts.retry, "no RetryAck in a full pool");
  expect_that(end_counts.bi - start_counts.bi == 1, $sformatf(
              "%0d back-invalidation snoops, expected one", end_counts.bi - start_counts.bi));
  expect_perf(VH_PERF_REQ_ACCEPT, accepted, "requests accepted");
  expect_perf(VH_PERF_RETRY, end_counts.retry - start_counts.retry, "RetryAck");
  expect_perf(VH_PERF_DECLINE, end_counts.decline - start_counts.decline, "Declined");
  expect_perf(VH_PERF_LLC_HIT, hits, "LLC hits");
  expect_perf(VH_PERF_LLC_MISS, misses, "LLC misses");
  expect_perf(VH_PERF_SNP_SENT, end_counts.snp - start_counts.snp, "snoops sent");
  expect_perf(VH_PERF_DAT_OUT, end_counts.dat - start_counts.dat, "DAT flits sent");
  expect_perf(VH_PERF_AXI_RD, end_counts.axi_rd - start_counts.axi_rd, "AXI reads");
  expect_perf(VH_PERF_AXI_WR, end_counts.axi_wr - start_counts.axi_wr, "AXI writes");
  expect_perf(VH_PERF_SF_EVICT, 1, "SF evictions");

  // Busy trackers: at least one cycle per request, at most all 64 in every cycle
  perf_read(VH_PERF_TRK_BUSY, busy);
  perf_read(VH_PERF_CYCLES, v);
  expect_that(busy >= 32'(accepted) && 64'(busy) <= 64 * 64'(v), $sformatf(
              "PERF tracker busy cycles %0d for %0d requests in %0d cycles", busy, accepted, v));

  // The cycle counter advances by exactly the cycles between two reads
  perf_read(VH_PERF_CYCLES, cycles_a);
  at_a = env.now;
  env.cycles(137);
  perf_read(VH_PERF_CYCLES, cycles_b);
  at_b = env.now;
  expect_that(64'(cycles_b - cycles_a) == at_b - at_a, $sformatf(
              "PERF cycles moved by %0d over %0d cycles", cycles_b - cycles_a, at_b - at_a));

  // A clear of one counter leaves the others alone
  env.apb_write(12'(VH_REG_PERF_BASE + 4 * VH_PERF_LLC_MISS), 32'hffff_ffff, 4'h0);
  expect_perf(VH_PERF_LLC_MISS, 0, "LLC misses after a clear");
  expect_perf(VH_PERF_LLC_HIT, hits, "LLC hits after a clear of the misses");
  env.finish();
endtask

// Events of one class raised in one cycle on several inbound channels are all counted
task t_ras_same_cycle();
  line_t x = env.line_at(920, 2);
  bit [31:0] v;
  vh_tb_txn t;
  snp_t s = '{default: 0};
  rsp_t r = '{default: 0};
  dat_t w = '{default: 0};
  int c;
  bit [31:0] raised;
  int classes[6] = '{
      VH_EV_UNKNOWN_OPC,
      VH_EV_BAD_SIZE,
      VH_EV_BAD_NODE,
      VH_EV_SNP_IN,
      VH_EV_ACK_STRAY,
      VH_EV_DAT_STRAY
  };
  s.opc  = VH_SNP_UNIQUE;
  s.tgt  = env.home_id;
  s.line = x;
  r.tgt  = env.home_id;
  w.tgt  = env.home_id;
  w.be   = '1;

  // A flit without a credit on every channel, in the cycle of the first credit pulse
  env.reset_slice(8);
  begin
    req_t q = '{default: 0};
    q.opc = VH_REQ_RD_SHARED;
    q.src = 7'd7;
    q.tgt = env.home_id;
    q.txnid = 8'd254;
    q.size = VH_SIZE_LINE;
    q.addr = addr_of(x);
    env.mesh.nocrd_bits[CH_REQ] = fbits_t'(req_pack(q));
  end
  s.src = 7'd4;
  env.mesh.nocrd_bits[CH_SNP] = fbits_t'(snp_pack(s));
  r.opc = VH_RSP_SNP_RESP;
  r.src = 7'd5;
  env.mesh.nocrd_bits[CH_RSP] = fbits_t'(rsp_pack(r));
  w.opc = VH_DAT_WR_DATA;
  w.src = 7'd6;
  env.mesh.nocrd_bits[CH_DAT] = dat_pack(w);
  for (c = CH_REQ; c <= CH_DAT; c++) begin
    env.mesh.nocrd_on_pulse[c] = 1;
    env.mesh.nocrd_armed[c] = 1;
  end
  env.wait_init();
  env.cycles(20);
  for (c = CH_REQ; c <= CH_DAT; c++) begin
    expect_that(!env.mesh.nocrd_armed[c], $sformatf("flit without credit on channel %0d not sent", c
                ));
    env.mesh.nocrd_on_pulse[c] = 0;
  end
  expect_count(VH_EV_NO_CREDIT, 4, "flits without credit on four channels in one cycle");
  expect_count(VH_EV_SNP_IN, 0, "flits without credit");
  expect_count(VH_EV_RSP_STRAY, 0, "flits without credit");
  expect_count(VH_EV_DAT_STRAY, 0, "flits without credit");
  expect_reg(VH_REG_RAS_STATUS, 32'(1 << VH_EV_NO_CREDIT), "RAS_STATUS after flits without credit");

  // Unknown opcodes on REQ, RSP and DAT and a snoop, all in one cycle
  env.apb_write(VH_REG_RAS_STATUS, '1);
  for (c = 0; c < VH_EV_N; c++) env.apb_write(env.err_cnt_addr(c), 0);
  clear_log();
  env.cycles(5);
  t = nd[33].request(5'h0e, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  r.opc = 4'd9;
  r.src = 7'd2;
  env.mesh.send(CH_RSP, 2, fbits_t'(rsp_pack(r)), 0);
  w.opc = 3'd0;
  w.src = 7'd3;
  env.mesh.send(CH_DAT, 3, dat_pack(w), 0);
  s.src = 7'd4;
  env.mesh.send(CH_SNP, 4, fbits_t'(snp_pack(s)), 0);
  env.wait_done(t);
  env.cycles(40);
  expect_count(VH_EV_UNKNOWN_OPC, 3, "unknown opcodes on three channels in one cycle");
  expect_count(VH_EV_SNP_IN, 1, "snoop sent to the slice");

  // Flits from nodes above 39 on REQ, RSP and DAT in one cycle
  begin
    req_t q = '{default: 0};
    q.opc  = VH_REQ_RD_SHARED;
    q.src  = 7'd45;
    q.tgt  = env.home_id;
    q.size = VH_SIZE_LINE;
    q.addr = addr_of(x);
    env.mesh.send(CH_REQ, 45, fbits_t'(req_pack(q)), 0);
  end
  r.opc = VH_RSP_COMP_ACK;
  r.src = 7'd50;
  env.mesh.send(CH_RSP, 50, fbits_t'(rsp_pack(r)), 0);
  w.opc = VH_DAT_SNP_DATA;
  w.src = 7'd60;
  env.mesh.send(CH_DAT, 60, dat_pack(w), 0);
  env.cycles(40);
  expect_count(VH_EV_BAD_NODE, 3, "flits from nodes above 39 on three channels in one cycle");

  // Strays on RSP and DAT, a bad size on REQ and a snoop, all in one cycle
  t = nd[6].request(VH_REQ_RD_SHARED, addr_of(x) | 48'd8, 3'd3);
  t.expect_err = 1;
  raw_rsp_txn(35, VH_RSP_COMP_ACK, 9'd0, 8'd0);
  w.opc  = VH_DAT_WR_DATA;
  w.src  = 7'd7;
  w.htid = 9'd12;
  env.mesh.send(CH_DAT, 7, dat_pack(w), 0);
  s.src = 7'd8;
  env.mesh.send(CH_SNP, 8, fbits_t'(snp_pack(s)), 0);
  env.wait_done(t);
  env.cycles(40);
  expect_count(VH_EV_BAD_SIZE, 1, "ReadShared of eight bytes");
  expect_count(VH_EV_ACK_STRAY, 1, "CompAck from an I/O agent");
  expect_count(VH_EV_DAT_STRAY, 1, "WrData for a free tracker");
  expect_count(VH_EV_SNP_IN, 2, "snoops sent to the slice");
  raised = '0;
  foreach (classes[k]) raised[classes[k]] = 1;
  expect_reg(VH_REG_RAS_STATUS, raised, "RAS_STATUS after the strays");

  // The log keeps at least one record of every cycle with events, and the monitor checks them
  env.reg_read(VH_REG_RAS_LOG_CTRL, v);
  expect_that(v[3:0] >= 3, $sformatf("RAS_LOG_CTRL reads %h after three cycles with events", v));
  for (int i = 0; i < 8; i++)
    for (int k = 0; k < 4; k++) env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4 * k), v);

  // Every credit came home
  own_dirty(0, x);
  read_expect(1, x, VH_ST_SC, 0, "read after the malformed flits");
  writeback(0, x, WB_DIRTY);
  env.finish();
endtask

// Interrupt enables, write-one-to-clear strobes, read-only writes and the log clear
task t_ras_controls();
  line_t x = env.line_at(921, 2);
  vh_tb_txn t;
  bit [31:0] v;
  bit [31:0] info;
  bit err;
  start();

  // One UNKNOWN_OPC (bit 0) and one ACK_STRAY (bit 8)
  t = nd[33].request(5'h0e, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);
  raw_rsp_txn(34, VH_RSP_COMP_ACK, 9'd3, 8'd0);
  env.cycles(30);
  expect_reg(VH_REG_RAS_STATUS, 32'h101, "RAS_STATUS after two events");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h2, "RAS_LOG_CTRL after two events");

  // Enables of other classes keep irq low, and the level follows STATUS AND IRQ_EN
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h3fff_fefe);
  env.cycles(3);
  expect_that(!env.vif.irq, "irq high with no enabled status bit set");
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0000_ff00, 4'h2);
  expect_reg(VH_REG_RAS_IRQ_EN, 32'h3fff_fffe, "RAS_IRQ_EN after a write of byte 1");
  env.cycles(2);
  expect_that(env.vif.irq, "irq low with ACK_STRAY enabled and set");

  // A 1 in a byte whose strobe is clear does not clear
  env.apb_write(VH_REG_RAS_STATUS, 32'h0000_0100, 4'hd);
  expect_reg(VH_REG_RAS_STATUS, 32'h101, "RAS_STATUS after W1C without the strobe of its byte");
  env.cycles(2);
  expect_that(env.vif.irq, "irq dropped although its status bit stayed set");
  env.apb_write(VH_REG_RAS_STATUS, 32'h0000_0100, 4'h2);
  expect_reg(VH_REG_RAS_STATUS, 32'h1, "RAS_STATUS after W1C of ACK_STRAY");
  env.cycles(2);
  expect_that(!env.vif.irq, "irq high after the enabled status bit was cleared");

  // Clearing status leaves counters and log alone, and a new event sets the bit again
  expect_count(VH_EV_ACK_STRAY, 1, "ACK_STRAY count after its status was cleared");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h2, "RAS_LOG_CTRL after a status clear");
  raw_rsp_txn(34, VH_RSP_COMP_ACK, 9'd4, 8'd0);
  env.cycles(30);
  expect_that(env.vif.irq, "irq low after a new enabled event");
  expect_reg(VH_REG_RAS_STATUS, 32'h101, "RAS_STATUS after a new ACK_STRAY");
  expect_count(VH_EV_ACK_STRAY, 2, "ACK_STRAY count");
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0);
  env.cycles(2);
  expect_that(!env.vif.irq, "irq high with every enable clear");

  // Writes to read-only RAS words complete without PSLVERR and change nothing
  for (int a = VH_REG_RAS_FIRST_INFO; a <= VH_REG_RAS_FIRST_SYN; a += 4) begin
    env.apb_write_resp(12'(a), '1, 4'hf, v, err);
    expect_that(!err, $sformatf("write of read-only %h returned PSLVERR", a));
  end
  for (int a = VH_REG_RAS_LOG_BASE; a < VH_REG_RAS_LOG_BASE + 12'h80; a += 4) begin
    env.apb_write_resp(12'(a), '1, 4'hf, v, err);
    expect_that(!err, $sformatf("write of read-only log word %h returned PSLVERR", a));
  end
  env.reg_read(VH_REG_RAS_FIRST_INFO, info);
  expect_that(info == (32'h8000_0000 | (32'd33 << 8) | VH_EV_UNKNOWN_OPC), $sformatf(
              "RAS_FIRST_INFO reads %h after writes", info));
  expect_reg(12'(VH_REG_RAS_LOG_BASE + 16 * 3), 0, "RAS_LOG[3] past the count");

  // Only bit 31 with its strobe empties the log
  env.apb_write(VH_REG_RAS_LOG_CTRL, 32'h7fff_ffff);
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h3, "RAS_LOG_CTRL after a write without bit 31");
  env.apb_write(VH_REG_RAS_LOG_CTRL, 32'h8000_0000, 4'h7);
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h3, "RAS_LOG_CTRL after bit 31 without its strobe");
  env.apb_write(VH_REG_RAS_LOG_CTRL, 32'h8000_0000, 4'h8);
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h0, "RAS_LOG_CTRL after the clear");
  expect_reg(VH_REG_RAS_STATUS, 32'h101, "RAS_STATUS after a log clear");
  expect_count(VH_EV_ACK_STRAY, 2, "ACK_STRAY count after a log clear");
  expect_count(VH_EV_UNKNOWN_OPC, 1, "UNKNOWN_OPC count after a log clear");

  // The next event becomes the first record
  raw_rsp_txn(36, VH_RSP_COMP_ACK, 9'd5, 8'd0);
  env.cycles(30);
  expect_reg(VH_REG_RAS_FIRST_INFO, 32'h8000_0000 | (32'd36 << 8) | VH_EV_ACK_STRAY,
             "RAS_FIRST_INFO after a log clear");
  expect_reg(VH_REG_RAS_FIRST_SYN, 32'd5, "RAS_FIRST_SYN of the stray CompAck");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h1, "RAS_LOG_CTRL after one event");

  // A counter clear touches only its own counter
  env.apb_write(env.err_cnt_addr(VH_EV_ACK_STRAY), 32'h0, 4'h0);
  expect_count(VH_EV_ACK_STRAY, 0, "ACK_STRAY count after its clear");
  expect_count(VH_EV_UNKNOWN_OPC, 1, "UNKNOWN_OPC count after another counter's clear");
  expect_reg(VH_REG_RAS_STATUS, 32'h101, "RAS_STATUS after a counter clear");
  env.finish();
endtask

// Every register back at its reset value after a reset in mid-traffic, with the interrupt
// high and each writable register holding another value
task t_reset_regs_mid();
  line_t x = env.line_at(922, 2);
  vh_tb_txn t;
  bit [31:0] v;
  start();
  env.apb_write(VH_REG_TRK_TIMEOUT, 32'h000e_0800);
  env.apb_write(VH_REG_PF_THRESH, 32'h20);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0405_0607);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h2000);
  env.apb_write(VH_REG_QOS_AGING, 32'h7);
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0040_0001);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'h9);
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h3fff_ffff);
  t = nd[33].request(5'h0e, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);
  env.cycles(20);
  expect_that(env.vif.irq, "irq low with an enabled status bit set");

  // Traffic, then reset while it runs
  env.gen.build(64, 128, 16, 8, 8);
  foreach (nd[n]) begin
    nd[n].l2_sets = 16;
    nd[n].l2_ways = 4;
    env.gen.rate_pct[n] = 10;
  end
  env.gen.enable = 1;
  env.cycles(2500 + env.rng.range(0, 500));
  env.reset_slice(16);
  env.wait_init();
  expect_that(!env.vif.irq, "irq high after reset");

  expect_reg(VH_REG_TRK_TIMEOUT, 32'h000f_0400, "TRK_TIMEOUT after reset");
  expect_reg(VH_REG_PF_THRESH, 32'h8, "PF_THRESH after reset");
  expect_reg(VH_REG_QOS_SHARE, 32'h0808_0808, "QOS_SHARE after reset");
  expect_reg(VH_REG_GRANT_RECLAIM, 32'h1000, "GRANT_RECLAIM after reset");
  expect_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING after reset");
  expect_reg(VH_REG_SCRUB_CTRL, 32'h0100_0000, "SCRUB_CTRL after reset");
  expect_reg(VH_REG_BI_TIMEOUT, 32'hf, "BI_TIMEOUT after reset");
  expect_reg(VH_REG_RAS_STATUS, 0, "RAS_STATUS after reset");
  expect_reg(VH_REG_RAS_IRQ_EN, 0, "RAS_IRQ_EN after reset");
  for (int a = 'h108; a <= 'h118; a += 4) expect_reg(12'(a), 0, "RAS first record or log control");
  for (int a = 'h120; a < 'h1a0; a += 4) expect_reg(12'(a), 0, "RAS_LOG after reset");
  for (int c = 0; c < 32; c++) expect_reg(env.err_cnt_addr(c), 0, "ERR_CNT after reset");
  for (int k = 0; k < VH_PERF_TRK_BUSY; k++)
    expect_reg(12'(VH_REG_PERF_BASE + 4 * k), 0, "PERF after reset");

  // The slice works with the reset values
  env.gen.enable = 1;
  env.cycles(2000);
  env.reg_read(VH_REG_STATUS, v);
  expect_that(v[0], "STATUS.init_done low after initialization");
  env.finish();
endtask

// Line buffer tests, included in vh_tb_tests

function void raw_snpdata(int n, bit [8:0] htid, bit beat, bit [255:0] data);
  dat_t w = '{default: 0};
  w.opc = VH_DAT_SNP_DATA;
  w.src = 7'(n);
  w.tgt = env.home_id;
  w.htid = htid;
  w.pdirty = 1;
  w.beat = beat;
  w.be = '1;
  w.data = data;
  env.mesh.send(CH_DAT, n, dat_pack(w));
endfunction

// The first logged event is a DAT stray from the given node
task expect_first_stray(int n, string what);
  bit [31:0] info;
  env.reg_read(VH_REG_RAS_FIRST_INFO, info);
  expect_that(info[31] && info[4:0] == VH_EV_DAT_STRAY && info[14:8] == 7'(n), $sformatf(
              "%s: first RAS event %h, expected DAT_STRAY from node %0d", what, info, n));
endtask

// WrData and SnpData from a node other than the one the transaction expects arrive ahead
// of the real data. They must be dropped as strays, and the real data must still complete
// the buffer: writeback data, I/O write data, an atomic operand, snoop data for a tracker
// and snoop data for a back-invalidation. +part=<0..4> runs one of the five alone.
task t_dat_wrong_node();
  line_t x = env.line_at(760, 24);
  line_t y = env.line_at(761, 24);
  line_t z = env.line_at(762, 24);
  line_t w = env.line_at(763, 24);
  line_t held[$];
  line_t v;
  ldata_t d;
  lpsn_t p;
  lbe_t be;
  vh_tb_txn t;
  bit [8:0] htid;
  int strays = 0;
  int part = -1;
  void'($value$plusargs("part=%d", part));
  start();

  // Writeback data from another core
  if (part < 0 || part == 0) begin
    clear_log();
    own_dirty(1, x);
    d = nd[1].lines[x].data;
    p = nd[1].lines[x].psn;
    t = nd[1].evict_line(x, WB_DIRTY);
    t.no_data = 1;
    env.wait_done(t);
    raw_wrdata(5, t.htid, 0, {8{32'hdead_0001}});
    raw_wrdata(5, t.htid, 1, {8{32'hdead_0002}});
    env.cycles(30);
    t.no_data = 0;
    nd[1].send_wrdata(t, d, '1, p, 0, 2);
    strays += 2;
    settle();
    read_expect(2, x, -1, -1, "read after a writeback with data from another core");
    expect_first_stray(5, "writeback data from core 5");
  end

  // I/O write data from another agent
  if (part < 0 || part == 1) begin
    clear_log();
    t = start_home_write(33, y, 0, VH_SIZE_LINE);
    t.no_data = 1;
    while (!t.got_dbid) @(posedge env.vif.clk);
    raw_wrdata(36, t.htid, 0, {8{32'hdead_0003}});
    raw_wrdata(36, t.htid, 1, {8{32'hdead_0004}});
    env.cycles(30);
    t.no_data = 0;
    nd[33].send_wrdata(t, t.wdata, t.wbe, t.wpsn, 0, 2);
    strays += 2;
    settle();
    read_expect(3, y, -1, -1, "read after an I/O write with data from another agent");
    expect_first_stray(36, "I/O write data from agent 36");
  end

  // Atomic operand from another agent, on a line in the LLC
  if (part < 0 || part == 2) begin
    own_dirty(3, z);
    writeback(3, z, WB_DIRTY);
    settle();
    clear_log();
    env.chk.home_begin(z);
    t = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(z) | 48'd16, 3'd3, 64'd11, 0);
    t.no_data = 1;
    t.home_write = 1;
    while (!t.got_dbid) @(posedge env.vif.clk);
    raw_wrdata(37, t.htid, 0, {8{32'h0000_7000}});
    env.cycles(30);
    t.no_data = 0;
    d = '0;
    be = '0;
    d[63:0] = t.operand;
    for (int i = 0; i < 8; i++) be[i] = 1;
    nd[34].send_wrdata(t, d, be, '0, 0, 1);
    strays += 1;
    env.wait_done(t);
    settle();
    read_expect(4, z, -1, -1, "read after an atomic with an operand from another agent");
    expect_first_stray(37, "atomic operand from agent 37");
  end

  // Snoop data for a tracker's snoop from a core that was not snooped. Core 6 holds the
  // line dirty and answers late, so the stray beats come first.
  if (part < 0 || part == 3) begin
    own_dirty(6, w);
    clear_log();
    nd[6].snp_delay_min = 200;
    nd[6].snp_delay_max = 200;
    t = start_home_write(35, w, 8, 3'd3);
    while (nd[6].snpq.size() == 0) @(posedge env.vif.clk);
    htid = nd[6].snpq[0].htid;
    raw_snpdata(9, htid, 0, {8{32'hdead_0005}});
    raw_snpdata(9, htid, 1, {8{32'hdead_0006}});
    strays += 2;
    env.wait_done(t);
    settle();
    nd[6].snp_delay_min = 0;
    nd[6].snp_delay_max = 4;
    read_expect(7, w, -1, -1, "read after a partial I/O write with snoop data from another core");
    expect_first_stray(9, "snoop data from core 9");
  end

  // Snoop data for a back-invalidation from a core that was not snooped. Core 0 holds the
  // set's sixteen lines dirty and answers late.
  if (part < 0 || part == 4) begin
    fill_sf_set(0, 770, 20, 1, held);
    clear_log();
    nd[0].snp_delay_min = 200;
    nd[0].snp_delay_max = 200;
    nd[0].bi_seen.delete();
    t = nd[1].read_shared(env.line_at(770, 60));
    while (nd[0].bi_seen.size() == 0) @(posedge env.vif.clk);
    htid = nd[0].bi_seen[0].htid;
    v = nd[0].bi_seen[0].line;
    raw_snpdata(10, htid, 0, {8{32'hdead_0007}});
    raw_snpdata(10, htid, 1, {8{32'hdead_0008}});
    strays += 2;
    env.wait_done(t);
    settle();
    nd[0].snp_delay_min = 0;
    nd[0].snp_delay_max = 4;
    read_expect(11, v, -1, -1, "read of a back-invalidated line with data from another core");
    expect_first_stray(10, "back-invalidation data from core 10");
  end

  expect_count(VH_EV_DAT_STRAY, strays, "data from wrong nodes");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "data from wrong nodes");
  expect_count(VH_EV_BI_TIMEOUT, 0, "data from wrong nodes");
  env.finish();
endtask

// Data from a node other than the one the transaction expects, included in vh_tb_tests

// One DAT beat from any node, for data a test sends by hand
function void send_dat_beat(int n, bit [2:0] opc, bit [8:0] htid, bit beat, bit [255:0] data,
                            bit [31:0] be, bit [3:0] psn);
  dat_t w = '{default: 0};
  w.opc = opc;
  w.src = 7'(n);
  w.tgt = env.home_id;
  w.txnid = 8'hfd;
  w.htid = htid;
  w.pdirty = (opc == VH_DAT_SNP_DATA);
  w.beat = beat;
  w.be = be;
  w.psn = psn;
  w.data = data;
  env.mesh.send(CH_DAT, n, dat_pack(w));
endfunction

function void send_dat_line(int n, bit [2:0] opc, bit [8:0] htid, ldata_t d, lpsn_t p);
  for (int b = 0; b < 2; b++) send_dat_beat(n, opc, htid, b[0], d[b*256+:256], '1, p[b*4+:4]);
endfunction

// A DAT_STRAY record from the given node, opcode and HTID
task expect_stray_log(int n, bit [2:0] opc, bit [8:0] htid, string what);
  bit [31:0] count;
  bit found = 0;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == VH_EV_DAT_STRAY && w0[14:8] == 7'(n) && w3[15:13] == opc && w3[8:0] == htid)
      found = 1;
  end
  expect_that(
      found, $sformatf(
      "%s: no DAT_STRAY record from node %0d with opcode %0d and htid %h", what, n, opc, htid));
endtask

// WrData of a writeback from another core, then the writer's own
task t_stray_wrong_node_wb();
  line_t x = env.line_at(986, 40);
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  start();
  own_dirty(1, x);
  d = nd[1].lines[x].data;
  p = nd[1].lines[x].psn;
  clear_log();
  t = nd[1].evict_line(x, WB_DIRTY);
  t.no_data = 1;
  env.wait_done(t);
  send_dat_line(2, VH_DAT_WR_DATA, t.htid, ~d, '0);
  env.cycles(30);
  send_dat_line(1, VH_DAT_WR_DATA, t.htid, d, p);
  settle();
  read_expect(3, x, VH_ST_SC, env.home_id, "read after a writeback with stray data");
  expect_count(VH_EV_DAT_STRAY, 2, "writeback data from another core");
  expect_stray_log(2, VH_DAT_WR_DATA, t.htid, "writeback data from another core");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "writeback data from another core");
  env.finish();
endtask

// WrData of an I/O write from another I/O agent, then the writer's own
task t_stray_wrong_node_io();
  line_t y = env.line_at(987, 40);
  vh_tb_txn t;
  start();
  clear_log();
  t = start_home_write(32, y, 0, VH_SIZE_LINE);
  t.no_data = 1;
  while (!t.got_dbid) @(posedge env.vif.clk);
  send_dat_line(33, VH_DAT_WR_DATA, t.htid, ~t.wdata, '0);
  env.cycles(30);
  send_dat_line(32, VH_DAT_WR_DATA, t.htid, t.wdata, '0);
  settle();
  read_expect(3, y, -1, -1, "read after an I/O write with stray data");
  expect_count(VH_EV_DAT_STRAY, 2, "I/O write data from another agent");
  expect_stray_log(33, VH_DAT_WR_DATA, t.htid, "I/O write data from another agent");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "I/O write data from another agent");
  env.finish();
endtask

// An atomic's operand from another agent, then the requester's own
task t_stray_wrong_node_amo();
  line_t z = env.line_at(988, 40);
  ldata_t operand = '0;
  ldata_t wrong = '0;
  lbe_t be = '0;
  vh_tb_txn a;
  start();
  own_dirty(4, z);
  writeback(4, z, WB_DIRTY);
  settle();
  clear_log();
  operand[63:0] = 64'd7;
  wrong[63:0]   = 64'h0100_0000_0000_0000;
  for (int i = 0; i < 8; i++) be[i] = 1;
  env.chk.home_begin(z);
  a = nd[34].atomic(VH_REQ_ATOM_ADD, addr_of(z) | 48'd16, 3'd3, operand[63:0], 64'd0);
  a.no_data = 1;
  a.home_write = 1;
  while (!a.got_dbid) @(posedge env.vif.clk);
  send_dat_beat(35, VH_DAT_WR_DATA, a.htid, 1'b0, wrong[255:0], be[31:0], 4'h0);
  env.cycles(30);
  send_dat_beat(34, VH_DAT_WR_DATA, a.htid, 1'b0, operand[255:0], be[31:0], 4'h0);
  env.wait_done(a);
  settle();
  read_expect(5, z, -1, -1, "read after an atomic with a stray operand");
  expect_count(VH_EV_DAT_STRAY, 1, "atomic operand from another agent");
  expect_stray_log(35, VH_DAT_WR_DATA, a.htid, "atomic operand from another agent");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "atomic operand from another agent");
  env.finish();
endtask

// SnpData from a core that was not snooped, ahead of the owner's: for a ReadNoSnp, whose
// data is returned, and for a partial I/O write, whose line is written
task t_stray_wrong_node_snp();
  line_t x = env.line_at(989, 40);
  line_t y = env.line_at(990, 40);
  ldata_t junk;
  vh_tb_txn r;
  vh_tb_txn w;
  snp_t s;
  bit [8:0] htids[2];
  start();
  for (int i = 0; i < 16; i++) junk[i*32+:32] = 32'(env.rng.next());
  own_dirty(0, x);
  own_dirty(0, y);
  settle();
  nd[0].snp_delay_min = 150;
  nd[0].snp_delay_max = 150;
  clear_log();

  r = nd[32].read_nosnp(addr_of(x), VH_SIZE_LINE);
  while (nd[0].snpq.size() == 0) @(posedge env.vif.clk);
  s = nd[0].snpq[0];
  htids[0] = s.htid;
  send_dat_line(3, VH_DAT_SNP_DATA, s.htid, junk, '0);
  env.wait_done(r);
  expect_that(r.data == nd[0].lines[x].data, "ReadNoSnp returned data other than the owner's");

  w = start_home_write(33, y, 8, 3'd3);
  while (nd[0].snpq.size() == 0) @(posedge env.vif.clk);
  s = nd[0].snpq[0];
  htids[1] = s.htid;
  send_dat_line(4, VH_DAT_SNP_DATA, s.htid, junk, '0);
  settle();
  nd[0].snp_delay_min = 0;
  nd[0].snp_delay_max = 4;

  read_expect(5, x, -1, -1, "read after a ReadNoSnp with stray snoop data");
  read_expect(6, y, -1, -1, "read after a partial write with stray snoop data");
  expect_count(VH_EV_DAT_STRAY, 4, "SnpData from cores that were not snooped");
  expect_stray_log(3, VH_DAT_SNP_DATA, htids[0], "SnpData from a core that was not snooped");
  expect_stray_log(4, VH_DAT_SNP_DATA, htids[1], "SnpData from a core that was not snooped");
  expect_count(VH_EV_TRK_TIMEOUT, 0, "SnpData from cores that were not snooped");
  env.finish();
endtask

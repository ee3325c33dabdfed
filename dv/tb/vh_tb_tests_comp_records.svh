// Grants of unforwarded reads, error completion fields and log records, included in
// vh_tb_tests

// A dirty owner alone answers SnpSharedFwd with its whole line home (I, dhome, pdirty). The
// requester gets SC from the home and stays listed as the one sharer beside the dirty LLC
// copy. Then the lowest of two sharers has dropped the line and the LLC misses, so memory
// serves the read, which is SC because the other sharer is still listed.
task t_sharedfwd_no_forward();
  line_t x = env.line_at(1140, 7);
  line_t y = env.line_at(1141, 7);
  vh_tb_txn t;
  int reads;
  int snoops;
  start();
  env.chk.llc_holder = 1;

  // Dirty data home
  own_dirty(0, x);
  nd[0].no_fwd_next = 1;
  t = nd[1].read_shared(x);
  env.wait_done(t);
  expect_that(nd[0].no_fwd_next == 0, "dirty owner forwarded after all");
  expect_src(t, env.home_id, "ReadShared whose dirty owner sent its line home");
  expect_grant(t, VH_ST_SC, "ReadShared whose dirty owner sent its line home");
  settle();
  expect_that(wr_count(x) == 0, "dirty data written to memory instead of kept in the LLC");
  reads = rd_count(x);
  nd[1].silent_drop(x);
  read_expect(2, x, VH_ST_SC, env.home_id, "read after the requester dropped its SC copy");
  expect_that(rd_count(x) == reads, "read of the dirty line went to memory");
  snoops = snoops_of(1);
  t = nd[3].read_unique(x);
  env.wait_done(t);
  expect_that(snoops_of(1) == snoops + 1, "the first requester was not listed as a sharer");

  // No data and an LLC miss beside another sharer
  own_clean(10, y);
  read_expect(11, y, VH_ST_SC, 10, "second sharer");
  nd[10].silent_drop(y);
  reads = rd_count(y);
  t = nd[12].read_shared(y);
  env.wait_done(t);
  expect_src(t, env.home_id, "ReadShared whose lowest sharer dropped the line");
  expect_grant(t, VH_ST_SC, "ReadShared whose lowest sharer dropped the line beside another");
  expect_that(rd_count(y) == reads + 1,
              "ReadShared after a sharer without data did not read memory");
  env.finish();
endtask

// Every request that is answered by Comp alone, sent to another slice, gets resp I, DERR and
// htid 0. A CleanShared also answers resp I, with OK and with DERR after a failed write.
task t_error_comp_resp();
  line_t x = env.line_at(1142, 7);
  line_t y = env.line_at(1143, 7);
  line_t other = line_of(sla_of(x), env.slice + 5'd1);
  bit [4:0] opcs[10] = '{
      VH_REQ_UPGRADE,
      VH_REQ_EXCL_STORE,
      VH_REQ_WB_DIRTY,
      VH_REQ_WB_CLEAN,
      VH_REQ_EVICT,
      VH_REQ_CLEAN_SHARED,
      VH_REQ_MAKE_INVALID,
      VH_REQ_WR_NOSNP_FULL,
      VH_REQ_WR_NOSNP_PTL,
      5'h0e
  };
  int nodes[10] = '{1, 2, 3, 4, 5, 6, 7, 33, 34, 35};
  vh_tb_txn t;
  start();
  foreach (opcs[i]) begin
    string what = $sformatf("opcode %h from node %0d to another slice", opcs[i], nodes[i]);
    t = nd[nodes[i]].request(opcs[i], addr_of(other),
                             (opcs[i] == VH_REQ_WR_NOSNP_PTL) ? 3'd3 : VH_SIZE_LINE);
    t.expect_err = 1;
    env.wait_done(t);
    expect_that(
        t.got_comp && t.resp == VH_ST_I && t.err == VH_ERR_DERR && t.htid == 0, $sformatf(
        "%s: Comp %0d resp %s err %0d htid %h", what, t.got_comp, st_name(t.resp), t.err, t.htid));
  end

  // CleanShared of a Modified line, then again with its write failing
  own_dirty(8, x);
  t = nd[36].clean_shared(x);
  env.wait_done(t);
  expect_that(t.resp == VH_ST_I && t.err == VH_ERR_OK, $sformatf(
              "CleanShared: resp %s err %0d", st_name(t.resp), t.err));
  env.chk.llc_holder = 1;
  env.mem.berr_once  = 1;
  own_dirty(9, y);
  env.mem.berr[y] = 1;
  t = nd[37].clean_shared(y);
  t.expect_err = 1;
  env.wait_done(t);
  expect_that(t.resp == VH_ST_I && t.err == VH_ERR_DERR, $sformatf(
              "CleanShared whose write failed: resp %s err %0d", st_name(t.resp), t.err));
  env.finish();
endtask

// An I/O write waits behind a slow read while every word of its line buffer gets a double
// bit error. Each BUF_UE record then has address 0, node 0, a non-ALU read, the write's
// tracker as buffer, a beat, and chunk bits that name only chunks in error.
task t_buf_record_fields();
  line_t z = env.line_at(1144, 7);
  vh_tb_txn first;
  vh_tb_txn t;
  bit [31:0] v;
  bit beats_seen[2];
  int records = 0;
  int count;
  start();
  clear_log();
  env.mem.rd_lat_min = 1500;
  env.mem.rd_lat_max = 1500;
  first = nd[0].read_shared(z);
  env.cycles(50);
  t = full_write(32, z);
  env.wait_done(t);
  env.cycles(100);
  for (int half = 0; half < 2; half++) begin
    env.arrays.flip_every_word(BD_BUF, half, 0);
    env.arrays.flip_every_word(BD_BUF, half, 1);
  end
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.wait_done(first);
  while (wr_count(z) == 0) @(posedge env.vif.clk);
  settle();

  read_count(VH_EV_BUF_UE, count);
  expect_that(count >= 2, $sformatf("ERR_CNT[BUF_UE] is %0d after both beats went bad", count));
  audit_read_log();
  foreach (audit_log[i]) begin
    if (audit_log[i].info[4:0] != 5'(VH_EV_BUF_UE)) continue;
    records++;
    v = audit_log[i].syn;
    expect_that(
        audit_log[i].info[14:8] == 0 && audit_log[i].addr_lo == 0 && audit_log[i].addr_hi == 0,
        $sformatf("BUF_UE record %0d: %s", i, audit_show(i)));
    expect_that(v[15:13] == 0 && !v[12] && v[11:5] == 7'(t.htid[5:0]) && v[3:0] != 0, $sformatf(
                "BUF_UE record %0d: info %h, write tracker %0d", i, v[15:0], t.htid[5:0]));
    beats_seen[v[4]] = 1;
  end
  expect_that(records > 0, "no BUF_UE record in the log");
  expect_that(beats_seen[0] && beats_seen[1], "BUF_UE records do not name both beats");
  env.finish();
endtask

// Both SF tag copies of a way go bad, and later the LLC tag of a dirty line. Each lookup
// counts the array error and UNCONTAINED and sets both status bits, but the log keeps only
// the array error's record, which is also the first.
task t_uncontained_no_record();
  int set = 1145;
  int lset;
  int lway;
  line_t x;
  line_t dirty;
  bd_word_t fresh[VH_WAY_N];
  int way = -1;
  bit [31:0] v;
  vh_tb_txn t;
  set = set % (1 << env.set_w);
  x   = env.line_at(set, 5);
  start();
  for (int w = 0; w < VH_WAY_N; w++) fresh[w] = env.arrays.sf_field(0, set, w);
  own_clean(0, x);
  settle();
  for (int w = 0; w < VH_WAY_N; w++)
    if (way < 0 && env.arrays.sf_field(0, set, w) != fresh[w]) way = w;
  expect_that(way >= 0, "backdoor: the fill changed no SF tag way in its set");
  for (int copy = 0; copy < 2; copy++) begin
    env.arrays.sf_flip(copy, set, way, 0);
    env.arrays.sf_flip(copy, set, way, 1);
  end
  nd[0].silent_drop(x);
  env.arrays.bd.ref_forget(x);
  env.apb_write(VH_REG_RAS_STATUS, '1);
  clear_log();
  t = nd[1].read_shared(x);
  env.wait_done(t);
  settle();
  env.arrays.bd.ref_uncontained(1);
  expect_count(VH_EV_SF_UE_TAG, 1, "both SF tag copies bad");
  expect_count(VH_EV_UNCONTAINED, 1, "both SF tag copies bad");
  expect_reg(VH_REG_RAS_STATUS, 32'(1 << VH_EV_SF_UE_TAG) | 32'(1 << VH_EV_UNCONTAINED),
             "RAS_STATUS after an SF tag double error");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h1, "RAS_LOG_CTRL after an SF tag double error");
  env.reg_read(VH_REG_RAS_LOG_BASE, v);
  expect_that(v[31] && v[4:0] == 5'(VH_EV_SF_UE_TAG), $sformatf("RAS_LOG[0] info %h", v));
  env.reg_read(VH_REG_RAS_FIRST_INFO, v);
  expect_that(v[31] && v[4:0] == 5'(VH_EV_SF_UE_TAG), $sformatf("RAS_FIRST_INFO %h", v));

  // A dirty LLC line whose tag word goes bad, found by a read of another line of its set.
  // Its data is lost, so the line is not read again.
  lset  = (set + 1) % (1 << env.set_w);
  dirty = env.line_at(lset, 6);
  own_dirty(2, dirty);
  writeback(2, dirty, WB_DIRTY);
  settle();
  lway = env.arrays.llt_way(dirty);
  expect_that(lway >= 0, "backdoor: the written-back line is not in the LLC tags");
  env.arrays.llt_flip(lset, lway, 0);
  env.arrays.llt_flip(lset, lway, 1);
  env.arrays.bd.ref_forget(dirty);
  env.apb_write(VH_REG_RAS_STATUS, '1);
  clear_log();
  t = nd[3].read_shared(env.line_at(lset, 9));
  env.wait_done(t);
  settle();
  env.arrays.bd.ref_uncontained(0);
  expect_count(VH_EV_LLT_UE, 1, "LLC tag of a dirty line bad");
  expect_count(VH_EV_UNCONTAINED, 2, "LLC tag of a dirty line bad");
  expect_reg(VH_REG_RAS_STATUS, 32'(1 << VH_EV_LLT_UE) | 32'(1 << VH_EV_UNCONTAINED),
             "RAS_STATUS after an LLC tag double error");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h1, "RAS_LOG_CTRL after an LLC tag double error");
  env.reg_read(VH_REG_RAS_LOG_BASE, v);
  expect_that(v[31] && v[4:0] == 5'(VH_EV_LLT_UE), $sformatf("RAS_LOG[0] info %h", v));
  env.reg_read(VH_REG_RAS_FIRST_INFO, v);
  expect_that(v[31] && v[4:0] == 5'(VH_EV_LLT_UE), $sformatf("RAS_FIRST_INFO %h", v));
  env.finish();
endtask

// Upgrades that cross a writeback or an I/O write, included in vh_tb_tests

// Core 0 holds a line SD beside core 1 in SC (and core 2 on odd rounds). Core 0 writes it
// back while core 1 upgrades, from 3 cycles before to 4 after. Whichever is accepted first,
// core 1 must be granted UD, and the stale writeback must not fill the LLC beside its copy.
task t_wb_cross_upgrade();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  start();
  env.chk.llc_holder = 1;
  for (int k = 0; k < 8; k++) begin
    line_t x = env.line_at(760 + k, 47 + seed);
    int offset = k - 3;
    vh_tb_txn u;
    vh_tb_txn w;
    own_dirty(0, x);
    read_expect(1, x, VH_ST_SC, 0, "sharer of a dirty line");
    if (k % 2) read_expect(2, x, VH_ST_SC, 0, "second sharer of a dirty line");
    settle();
    if (offset < 0) begin
      u = nd[1].upgrade(x);
      env.cycles(-offset);
      w = nd[0].evict_line(x, WB_DIRTY);
    end else begin
      w = nd[0].evict_line(x, WB_DIRTY);
      env.cycles(offset);
      u = nd[1].upgrade(x);
    end
    env.wait_done(u);
    env.wait_done(w);
    expect_grant(u, VH_ST_UD, $sformatf(
                 "Upgrade %0d cycles after the writeback of an SD copy", offset));
    settle();
    env.cycles(50);
    expect_no_llc_beside(1, x, $sformatf("writeback crossing an Upgrade at offset %0d", offset));
    if (is_unique(nd[1].state(x))) nd[1].write_local(x);
    read_expect(3, x, VH_ST_SC, 1, "read after the Upgrade");
  end
  env.finish();
endtask

// Cores 1 and 2 share a line, and core 1 sends an Upgrade (or an ExclStore after its
// ExclLoad) while an I/O agent writes the whole line, from 3 cycles before to 2 after.
// If the write is accepted first, core 1 is no longer listed and gets CompData holding the
// written data (an ExclStore fails, its monitor cleared). Otherwise core 1 is granted the line
// and then loses it to the write. Every read afterwards must see the written data.
task t_io_write_vs_upgrade();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  start();
  for (int k = 0; k < 12; k++) begin
    line_t x = env.line_at(770 + k, 47 + seed);
    int offset = k % 6 - 3;
    bit excl = k >= 6;
    ldata_t d;
    vh_tb_txn u;
    vh_tb_txn w;
    string what;
    what =
        $sformatf("%s %0d cycles after a full I/O write", excl ? "ExclStore" : "Upgrade", offset);
    for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
    if (excl) excl_load(1, x, VH_ST_UC, "ExclLoad of an unshared line");
    else own_clean(1, x);
    read_expect(2, x, VH_ST_SC, 1, "sharer");
    settle();

    if (offset < 0) begin
      u = nd[1].request(excl ? VH_REQ_EXCL_STORE : VH_REQ_UPGRADE, addr_of(x), VH_SIZE_LINE);
      env.cycles(-offset);
    end
    env.chk.home_begin(x);
    w = nd[32+k%8].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
    w.home_write = 1;
    w.expect_data = d;
    w.expect_psn = '0;
    if (offset >= 0) begin
      env.cycles(offset);
      u = nd[1].request(excl ? VH_REQ_EXCL_STORE : VH_REQ_UPGRADE, addr_of(x), VH_SIZE_LINE);
    end
    env.wait_done(u);
    env.wait_done(w);
    settle();
    $display("io_write_vs_upgrade: %s got %s err %0d resp %s", what,
             u.got_comp ? "Comp" : "CompData", u.err, st_name(u.resp));
    expect_that(nd[1].state(x) == VH_ST_I || !u.got_comp || u.err == VH_ERR_EXFAIL, $sformatf(
                "%s: core 1 still holds the line %s after the write", what, st_name(nd[1].state(x))
                ));
    if (excl && u.err == VH_ERR_EXFAIL)
      expect_that(u.got_comp && nd[1].state(x) == VH_ST_I, $sformatf(
                  "%s: failed ExclStore leaves core 1 in %s", what, st_name(nd[1].state(x))));
    expect_that(nd[2].state(x) == VH_ST_I, $sformatf("%s: core 2 kept its copy", what));
    if (is_unique(nd[1].state(x))) nd[1].write_local(x);
    read_expect(3, x, 3'd7, -1, {what, ", read after both"});
  end
  env.finish();
endtask

// Lines and completions of requests that meet a fence while their snoops wait, included in
// vh_tb_tests

// I/O agent n holds back the WrData of a full write until the tracker timeout has closed it,
// so it owes both beats from then on
task owe_write_data(int n, line_t x);
  ldata_t   d = '0;
  vh_tb_txn t;
  nd[n].hold_wrdata_next = 1;
  t = nd[n].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  while (nd[n].held_wrdata.size() < 2) @(posedge env.vif.clk);
endtask

task wait_fenced_all(int nodes[$], string what);
  longint at;
  foreach (nodes[i]) begin
    wait_fenced(nodes[i], 40000, at);
    expect_that(at >= 0, $sformatf("%s: node %0d never fenced", what, nodes[i]));
  end
endtask

// Core 3 owns every line of an SF set in M and owes a SnpResp. A read of a 17th line evicts
// one of them, and its SnpCleanInvalid never reaches core 3, which is fenced while the job
// waits. The line must end in the LLC with every chunk poisoned.
task t_fence_bi_owner_lost();
  int set = 580;
  line_t held[$];
  line_t x;
  ldata_t owner;
  bit [8:0] htid;
  vh_tb_txn t;
  longint at;
  int prior;
  start();
  set_fence_limit(FENCE_FLOOR);
  fill_sf_set(3, set, 20, 1, held);
  owe_snoop_resp(3, 4, 5, env.line_at(581, 92), htid);
  set_timeout(2048, 15);
  read_count(VH_EV_BI_TIMEOUT, prior);

  nd[3].lose_bi_next = 1;
  t = nd[6].read_shared(env.line_at(set, 60));
  while (nd[3].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[3].lost_bi.line;
  owner = nd[3].lines[x].data;
  wait_fenced(3, 40000, at);
  expect_that(at >= 0, "core 3 never fenced while its back-invalidation waited");
  nd[3].leave_coherence();
  env.wait_done(t);
  wait_bi_timeout_after(prior, 80000, "back-invalidation of a fenced owner");
  settle();

  read_owner_or_poison(33, x, owner, 1, "line back-invalidated from a fenced owner");
  expect_fenced(3, "owner fenced during its back-invalidation", 0);
  nd[3].release_rsp();
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Core 9 owns z in M. Core 4, which owes a SnpResp, sends ReadUnique z, and the SnpUniqueFwd
// reaches core 9 only after core 4 is fenced. Core 9 forwards UD with pdirty to core 4 and
// sends nothing home, so the only current copy is now outside coherence.
task t_fence_fwd_owner_lost();
  line_t z = env.line_at(590, 93);
  ldata_t owner;
  bit [8:0] htid;
  snp_t s;
  vh_tb_txn t;
  longint at;
  start();
  set_fence_limit(FENCE_FLOOR);
  own_dirty(9, z);
  owner = nd[9].lines[z].data;
  owe_snoop_resp(4, 5, 6, env.line_at(591, 93), htid);
  set_timeout(2048, 15);

  hold_snoops(9);
  t = nd[4].read_unique(z);
  wait_snoop_held(9, s);
  expect_that(s.opc == VH_SNP_UNIQUE_FWD, $sformatf(
              "core 9 got snoop opcode %0d, expected SnpUniqueFwd", s.opc));
  wait_fenced(4, 40000, at);
  expect_that(at >= 0, "core 4 never fenced while its ReadUnique waited");
  free_snoops(9);
  env.wait_done(t);
  nd[4].leave_coherence();
  nd[4].release_rsp();
  settle();

  read_owner_or_poison(33, z, owner, 0, "line forwarded to a fenced requester");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// I/O agents 34, 35 and 36 owe WrData. Core 9 owns three lines in M, and the agents send a
// WriteNoSnpPtl, an AtomicAdd and a CleanShared to them. The snoops reach core 9 only after
// the agents are fenced, and core 9 then sends its dirty data home. The written and the
// atomic's line must hold core 9's data or every chunk poisoned, and the CleanShared's line
// must still read core 9's data once core 9 drops its clean copy. +part=<k> runs the write (0),
// the atomic (1) or the CleanShared (2) alone.
task t_fence_write_owner_lost();
  line_t z[3];
  ldata_t owner[3];
  ldata_t d;
  int part = -1;
  int agents[$];
  vh_tb_txn t[$];
  int prior;
  string what;
  void'($value$plusargs("part=%d", part));
  start();
  set_fence_limit(FENCE_FLOOR);
  for (int k = 0; k < 3; k++) begin
    z[k] = env.line_at(600 + k, 94);
    if (part < 0 || part == k) begin
      agents.push_back(34 + k);
      own_dirty(9, z[k]);
      owner[k] = nd[9].lines[z[k]].data;
    end
  end
  settle();

  timeouts_now(prior);
  set_timeout(64, 2);
  foreach (agents[k]) owe_write_data(agents[k], env.line_at(570 + agents[k], 94));
  for (int i = 0; i < 200; i++) begin
    int seen;
    env.cycles(20);
    read_count(VH_EV_TRK_TIMEOUT, seen);
    if (seen >= prior + agents.size()) break;
  end
  expect_count(VH_EV_TRK_TIMEOUT, prior + agents.size(), "writes whose data never came");
  set_timeout(4096, 15);

  hold_snoops(9);
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  foreach (agents[k])
    case (agents[k] - 34)
      0: t.push_back(nd[34].write_nosnp(addr_of(z[0]), 3'd3, d, write_mask(0, 3'd3)));
      1: begin
        t.push_back(nd[35].atomic(VH_REQ_ATOM_ADD, addr_of(z[1]), 3'd3, 64'd1, 64'd0));
        t[k].expect_err = 1;
      end
      default: begin
        t.push_back(nd[36].clean_shared(z[2]));
        t[k].expect_err = 1;
      end
    endcase
  while (nd[9].snpq.size() < agents.size()) @(posedge env.vif.clk);
  wait_fenced_all(agents, "agent owing WrData");
  free_snoops(9);
  env.wait_all(t);
  foreach (agents[k]) nd[agents[k]].release_wrdata();
  settle();

  foreach (agents[k]) begin
    int i = agents[k] - 34;
    what = i == 0 ? "partial write" : i == 1 ? "atomic" : "CleanShared";
    if (i == 2) begin
      expect_that(
          nd[9].state(z[2]) == VH_ST_UC, $sformatf(
          "core 9 holds the CleanShared's line in %s, expected UC", st_name(nd[9].state(z[2]))));
      nd[9].silent_drop(z[2]);
    end
    read_owner_or_poison(33, z[i], owner[i], 0, {what, " of a fenced agent"});
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Core 4 owes a SnpResp and agent 34 owes WrData. Each then sends requests to lines that
// core 9 holds, and core 9 answers the snoops only after both are fenced, so every request
// ends at a fenced pass. Two more requests wait in the chains of those lines and make their
// first pass after the fence. Every error completion must carry htid 0.
task t_fence_error_htid();
  line_t l[9];
  line_t owed_line = env.line_at(629, 95);
  bit [8:0] htid;
  int nodes[$] = '{4, 34};
  vh_tb_txn ts[$];
  vh_tb_txn wr;
  vh_tb_txn t;
  ldata_t d = '0;
  int prior;
  start();
  set_fence_limit(FENCE_FLOOR);
  for (int k = 0; k < 9; k++) l[k] = env.line_at(620 + k, 95);
  own_clean(9, l[0]);
  read_expect(4, l[0], VH_ST_SC, 9, "sharer for the Upgrade");
  own_clean(9, l[1]);
  own_clean(9, l[2]);
  own_clean(9, l[3]);
  own_clean(9, l[4]);
  excl_load(4, l[4], VH_ST_SC, "ExclLoad beside core 9");
  own_clean(9, l[5]);
  read_expect(10, l[5], VH_ST_SC, 9, "second sharer, so that the ReadUnique is not forwarded");
  own_clean(9, l[6]);
  own_dirty(9, l[7]);
  own_clean(9, l[8]);
  settle();

  owe_snoop_resp(4, 5, 6, owed_line, htid);
  timeouts_now(prior);
  owe_write_data(34, env.line_at(630, 95));
  wait_timeout_after(prior);
  set_timeout(4096, 15);

  hold_snoops(9);
  ts.push_back(nd[4].upgrade(l[0]));
  ts.push_back(nd[4].atomic(VH_REQ_ATOM_ADD, addr_of(l[1]), 3'd3, 64'd1, 64'd0));
  ts.push_back(nd[4].clean_shared(l[2]));
  ts.push_back(nd[4].request(VH_REQ_MAKE_INVALID, addr_of(l[3]), VH_SIZE_LINE));
  ts.push_back(nd[4].request(VH_REQ_EXCL_STORE, addr_of(l[4]), VH_SIZE_LINE));
  ts.push_back(nd[4].read_unique(l[5]));
  ts.push_back(nd[34].read_nosnp(addr_of(l[7]), VH_SIZE_LINE));
  ts.push_back(nd[34].atomic(VH_REQ_ATOM_SWAP, addr_of(l[8]), 3'd3, 64'd5, 64'd0));
  wr = nd[34].write_nosnp(addr_of(l[6]), VH_SIZE_LINE, d, '1);
  while (nd[9].snpq.size() < 9) @(posedge env.vif.clk);
  ts.push_back(nd[34].read_nosnp(addr_of(l[0]), VH_SIZE_LINE));
  ts.push_back(nd[4].read_shared(l[6]));
  foreach (ts[k]) ts[k].expect_err = 1;
  env.cycles(100);
  foreach (ts[k])
    expect_that(!ts[k].done, $sformatf("%s completed while its snoop was held", ts[k].describe()));

  wait_fenced_all(nodes, "requester with a debt");
  free_snoops(9);
  env.wait_all(ts);
  env.wait_done(wr);
  foreach (ts[k]) begin
    t = ts[k];
    expect_that(t.err == VH_ERR_DERR, $sformatf(
                "%s at its fenced pass: err %0d, expected DERR", t.describe(), t.err));
    expect_that(t.htid == 0, $sformatf(
                "%s at its fenced pass: error completion carries htid %h", t.describe(), t.htid));
  end
  nd[4].leave_coherence();
  nd[4].release_rsp();
  nd[34].release_wrdata();
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

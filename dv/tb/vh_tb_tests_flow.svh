// Line order, retry and grant, and atomic throughput tests, included in vh_tb_tests

// I/O write with its expected result, not waited for; its read-back closes it
function vh_tb_txn start_home_write(int n, line_t line, int off, bit [2:0] size);
  vh_tb_txn t;
  ldata_t d;
  ldata_t cur;
  lpsn_t p;
  lbe_t be = '0;
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  env.chk.home_begin(line);
  t = nd[n].write_nosnp(addr_of(line) | 48'(off), size, d, be);
  t.home_write = 1;
  cur = env.chk.current(line);
  p = env.chk.current_psn(line);
  for (int i = 0; i < 64; i++) if (be[i]) cur[i*8+:8] = d[i*8+:8];
  for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) p[c] = 0;
  t.expect_data = cur;
  t.expect_psn  = p;
  return t;
endfunction

// An atomic followed at once by a ReadNoSnp, a ReadShared and a WriteNoSnp to its line
task t_atomic_then_mixed();
  bit [4:0] opcs[6] = '{
      VH_REQ_ATOM_ADD,
      VH_REQ_ATOM_SWAP,
      VH_REQ_ATOM_CAS,
      VH_REQ_ATOM_SMIN,
      VH_REQ_ATOM_SMAX,
      VH_REQ_ATOM_UMAX
  };
  start();

  // LLC lines for the reads that keep the DAT channel busy in the last round
  for (int i = 0; i < 24; i++) begin
    own_dirty(3, env.line_at(150 + i, 17));
    writeback(3, env.line_at(150 + i, 17), WB_DIRTY);
  end
  settle();

  for (int k = 0; k < 24; k++) begin
    line_t z = env.line_at(120 + k, 18);
    // Rounds 12 to 15 are compare-and-swaps that do not match on lines from memory, which
    // are then not allocated, so the reads after them go to memory again
    bit miss_cas = k >= 12 && k < 16;
    bit [4:0] opc = miss_cas ? VH_REQ_ATOM_CAS : opcs[k%6];
    bit [2:0] size = (k % 2) ? 3'd2 : 3'd3;
    int n = 1 << size;
    int off = 8 * (k % 4);
    bit [63:0] mask = (size == 3) ? '1 : 64'h0000_0000_ffff_ffff;
    ldata_t init;
    ldata_t wd;
    ldata_t atomic_d;
    lpsn_t init_p;
    bit [63:0] operand;
    bit [63:0] compare;
    bit [63:0] newv;
    vh_tb_txn a;
    vh_tb_txn rn;
    vh_tb_txn rs;
    vh_tb_txn wr;
    vh_tb_txn t;
    vh_tb_txn filler[$];

    // Memory, a dirty LLC copy, or M in a core
    case (miss_cas ? 0 : k % 3)
      0: ;
      1: begin
        own_dirty(10, z);
        writeback(10, z, WB_DIRTY);
      end
      default: own_dirty(10, z);
    endcase
    settle();

    init   = env.chk.current(z);
    init_p = env.chk.current_psn(z);
    for (int i = 0; i < 16; i++) wd[i*32+:32] = 32'(env.rng.next());
    operand = env.rng.next();
    compare = get_bytes(init, off, n);
    if (miss_cas) compare = ~compare;
    newv = atomic_apply(opc, size, get_bytes(init, off, n), operand, compare);
    atomic_d = init;
    for (int i = 0; i < n; i++) atomic_d[(off+i)*8+:8] = newv[i*8+:8];

    // Then the DAT credits run out first, so completions queue in the slice, and last the
    // channel is kept busy by reads of other lines sent just ahead of the four
    if (k >= 16)
      for (int i = 0; i < 24; i++)
      filler.push_back(nd[37+i%3].read_nosnp(addr_of(env.line_at(150 + i, 17)), VH_SIZE_LINE));
    else if (k >= 6) begin
      env.mesh.hold_until[OUT_DAT] = env.now + 300;
      for (int i = 0; i < 8; i++)
      filler.push_back(nd[37+i%3].read_nosnp(addr_of(env.line_at(140 + i, 17)), VH_SIZE_LINE));
      env.cycles(60);
    end

    // Four requesters in consecutive cycles, accepted in this order
    env.chk.home_begin(z);
    a  = nd[34].atomic(opc, addr_of(z) | 48'(off), size, operand, compare);
    rn = nd[35].read_nosnp(addr_of(z), VH_SIZE_LINE);
    rs = nd[4+k].read_shared(z);
    wr = nd[36].write_nosnp(addr_of(z), VH_SIZE_LINE, wd, '1);
    env.wait_done(a);
    env.wait_done(rn);
    env.wait_done(rs);
    env.wait_done(wr);
    env.wait_all(filler);
    expect_that(a.retries == 0 && rn.retries == 0 && rs.retries == 0 && wr.retries == 0,
                "a request was retried on an idle slice");

    expect_that(a.t_first_data < rn.t_first_data, $sformatf(
                "line %h: ReadNoSnp data at %0d before the atomic's at %0d",
                z,
                rn.t_first_data,
                a.t_first_data
                ));
    expect_that(rn.t_first_data < rs.t_first_data, $sformatf(
                "line %h: ReadShared data at %0d before the ReadNoSnp's at %0d",
                z,
                rs.t_first_data,
                rn.t_first_data
                ));
    expect_that((a.data[63:0] & mask) == get_bytes(init, off, n) && a.psn == 0, $sformatf(
                "line %h: atomic returned %h psn %b, expected %h",
                z,
                a.data[63:0],
                a.psn,
                get_bytes(
                    init, off, n
                )
                ));
    expect_that(rn.data == atomic_d && rn.psn == init_p, $sformatf(
                "line %h: ReadNoSnp after the atomic returned %h..., expected %h...",
                z,
                rn.data[off*8+:64],
                atomic_d[off*8+:64]
                ));
    expect_that(rs.data == atomic_d && rs.psn == init_p, $sformatf(
                "line %h: ReadShared after the atomic returned %h..., expected %h...",
                z,
                rs.data[off*8+:64],
                atomic_d[off*8+:64]
                ));

    // The write comes last in line order
    env.chk.home_end(z, atomic_d, init_p, a.t_issue);
    env.chk.home_begin(z);
    env.chk.home_end(z, wd, '0, wr.t_issue);
    t = nd[(16+k)%32].read_shared(z);
    env.wait_done(t);
    expect_that(t.data == wd && t.psn == 0, $sformatf(
                "line %h: read after the WriteNoSnp returned %h..., expected %h...",
                z,
                t.data[63:0],
                wd[63:0]
                ));
  end
  env.finish();
endtask

// Requests of every requester kept topped up to a depth; returns once all are issued or
// the limit has passed
task issue_reads(int depth, int per_node, int tag, int limit);
  int issued[VH_RQ_N];
  longint start_at = env.now;
  foreach (issued[n]) issued[n] = 0;
  while (env.now - start_at < limit) begin
    bit more = 0;
    for (int n = 0; n < VH_RQ_N; n++) begin
      while (nd[n].outstanding() < depth && issued[n] < per_node) begin
        int k = n * per_node + issued[n];
        line_t l = env.line_at(k % 1024, tag + k / 1024);
        if (n < VH_CORE_N) load.push_back(nd[n].read_shared(l));
        else load.push_back(nd[n].read_nosnp(addr_of(l), VH_SIZE_LINE));
        issued[n]++;
      end
      if (issued[n] < per_node) more = 1;
    end
    if (!more) break;
    @(posedge env.vif.clk);
  end
endtask

// Every request issued and completed within the limit, and every RetryAck got its grant
task expect_all_served(int count, int limit, string what);
  longint start_at = env.now;
  int retries = 0;
  expect_that(load.size() == count, $sformatf(
              "%s: only %0d of %0d requests could be issued, the rest waited behind them",
              what,
              load.size(),
              count
              ));
  while (env.now - start_at < limit) begin
    bit busy = 0;
    foreach (load[i]) if (!load[i].done) busy = 1;
    if (!busy) break;
    @(posedge env.vif.clk);
  end
  foreach (load[i])
    expect_that(load[i].done, $sformatf(
                "%s: %s not done %0d cycles after the last issue%s",
                what,
                load[i].describe(),
                limit,
                load[i].wait_grant ? ", still waiting for a grant" : ""
                ));
  foreach (nd[n]) begin
    expect_that(nd[n].grant_count == nd[n].retry_count, $sformatf(
                "%s: node %0d got %0d RetryAck and %0d PCrdGrant",
                what,
                n,
                nd[n].retry_count,
                nd[n].grant_count
                ));
    retries += nd[n].retry_count;
  end
  expect_that(retries > 0, $sformatf("%s: no request was retried, so trackers were not scarce", what
              ));
endtask

// Worst time from first send to completion, per QoS class
function void report_classes(string what);
  longint worst[4] = '{0, 0, 0, 0};
  int count[4] = '{0, 0, 0, 0};
  int retried[4] = '{0, 0, 0, 0};
  foreach (load[i]) begin
    longint lat = load[i].t_done - load[i].t_wire;
    count[load[i].qos]++;
    if (load[i].retries > 0) retried[load[i].qos]++;
    if (lat > worst[load[i].qos]) worst[load[i].qos] = lat;
  end
  for (int c = 0; c < 4; c++)
  if (count[c] > 0)
    $display(
        "%s: class %0d, %0d requests, %0d retried, worst %0d cycles",
        what,
        c,
        count[c],
        retried[c],
        worst[c]
    );
endfunction

// All 40 requesters in class 0 with at least four requests each in flight
task t_retry_qos0_4();
  start();
  env.mem.rd_lat_min = 300;
  env.mem.rd_lat_max = 600;
  foreach (nd[n]) begin
    nd[n].qos = 0;
    nd[n].l2_ways = 1000;
  end
  // Six in flight each leave more than 128 requesters retried in the class
  issue_reads(6, 12, 90, 40000);
  expect_all_served(480, 40000, "class 0 at depth 6");
  report_classes("class 0 at depth 6");
  expect_count(VH_EV_GRANT_RECLAIM, 0, "class 0 at depth 6");
  expect_count(VH_EV_LATE_GRANT, 0, "class 0 at depth 6");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.finish();
endtask

// Mixed classes with the tracker shares at their extremes
task t_retry_mixed_extreme();
  bit [31:0] share;
  string what;
  start();
  foreach (nd[n]) begin
    nd[n].qos = 2'(n % 4);
    nd[n].l2_ways = 1000;
  end
  // The names are not kept in an array of strings, which the simulator frees twice across
  // the waits.
  for (int p = 0; p < 3; p++) begin
    case (p)
      0: begin
        share = 32'h1414_1400;
        what  = "class 0 has share 0";
      end
      1: begin
        share = 32'h0a14_2828;
        what  = "shares add up to 110";
      end
      default: begin
        share = 32'h4000_0000;
        what  = "class 3 holds all 64";
      end
    endcase
    load.delete();
    settle();
    env.apb_write(VH_REG_QOS_SHARE, share);
    env.mem.rd_lat_min = 200;
    env.mem.rd_lat_max = 400;
    // With class 3 holding all 64, the 180 reads of the share-0 classes pass one at a
    // time through the single pool tracker, each up to a 400-cycle memory read long
    issue_reads(4, 6, 100 + p, p == 2 ? 100000 : 30000);
    expect_all_served(240, p == 2 ? 100000 : 30000, what);
    // The per-class figures are printed so that the share rule can be checked on them
    // once the specification settles it
    report_classes(what);
    expect_count(VH_EV_GRANT_RECLAIM, 0, what);
    expect_count(VH_EV_LATE_GRANT, 0, what);
  end
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  settle();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.finish();
endtask

// A grant never used is reclaimed, and the late credited resend is taken as new
task t_grant_reclaim_no_credit();
  vh_tb_txn fill[$];
  vh_tb_txn t;
  vh_tb_txn late;
  line_t x = env.line_at(1002, 12);
  bit [31:0] v;
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'd300);
  env.mem.rd_lat_min = 800;
  env.mem.rd_lat_max = 800;
  foreach (nd[n]) nd[n].l2_ways = 1000;
  for (int k = 0; k < 64; k++) fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(1003, k)));
  env.cycles(100);
  nd[33].hold_grants = 1;
  t = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.cycles(50);
  expect_that(t.retries == 1, "read with every tracker busy was not retried");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  while (nd[33].held_grants.size() == 0) @(posedge env.vif.clk);
  env.apb_write(VH_REG_RAS_LOG_CTRL, 32'h8000_0000);
  env.cycles(500);
  expect_count(VH_EV_GRANT_RECLAIM, 1, "grant left unused");
  env.reg_read(VH_REG_RAS_FIRST_INFO, v);
  expect_that(v == (32'h8000_0000 | (32'd33 << 8) | VH_EV_GRANT_RECLAIM), $sformatf(
              "first event after the unused grant is %h, expected GRANT_RECLAIM from node 33", v));

  // The credited resend finds no live grant
  nd[33].hold_grants = 0;
  late = nd[33].held_grants.pop_front();
  nd[33].send_req(late);
  env.wait_done(late);
  env.wait_all(fill);
  expect_count(VH_EV_LATE_GRANT, 1, "credited resend after the reclaim");
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.finish();
endtask

// A dirty LLC victim on its way to memory, then an I/O write and a read of that line
task t_victim_then_io_write();
  int next = 0;
  int set = 830;
  start();
  env.mem.wr_lat_min = 600;
  env.mem.wr_lat_max = 600;
  foreach (nd[n]) nd[n].l2_ways = 1000;
  for (int k = 0; k < 2; k++) begin
    int seen = env.mem.aw_lines.size();
    line_t v;
    vh_tb_txn w;
    vh_tb_txn r;
    while (env.mem.aw_lines.size() == seen) begin
      line_t l = env.line_at(set, 40 + next);
      own_dirty(next % 8, l);
      writeback(next % 8, l, WB_DIRTY);
      next++;
      expect_that(next < 40, "no LLC victim after 40 dirty lines in one set");
    end
    v = env.mem.aw_lines[seen];

    // A full write first, then a partial one that must merge over the victim data
    if (k == 0) w = start_home_write(32, v, 0, VH_SIZE_LINE);
    else w = start_home_write(33, v, 24, 3'd3);
    env.cycles(2);
    r = nd[20+k].read_shared(v);
    env.wait_done(r);
    settle();
    expect_that(env.mem.data.exists(v) && env.mem.data[v] == env.chk.current(v), $sformatf(
                "line %h: memory does not hold the I/O write that followed its victim write", v));
  end
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  env.finish();
endtask

// Figure: atomics from every core to its own LLC-resident lines
task t_atomic_distinct();
  int window = 6000;
  int finished;
  int done0;
  int done1;
  int reads0;
  longint t_end;
  real rate;
  start();

  // Every line goes into the LLC through a dirty writeback
  finished = 0;
  for (int c = 0; c < VH_CORE_N; c++) begin
    fork
      automatic int core = c;
      begin
        for (int k = 0; k < 4; k++) begin
          line_t l = env.line_at(core * 4 + k, 45);
          vh_tb_txn t = nd[core].read_unique(l);
          env.wait_done(t);
          nd[core].write_local(l);
          t = nd[core].evict_line(l, WB_DIRTY);
        end
        finished++;
      end
    join_none
  end
  while (finished < VH_CORE_N) @(posedge env.vif.clk);
  settle();

  // Every core keeps one atomic per line in flight
  reads0 = env.mem.rd_total;
  done0  = 0;
  foreach (nd[n]) done0 += nd[n].done_count;
  t_end = env.now + window;
  while (env.now < t_end) begin
    for (int c = 0; c < VH_CORE_N; c++)
    for (int k = 0; k < 4; k++) begin
      line_t l = env.line_at(c * 4 + k, 45);
      if (!nd[c].busy(l)) begin
        vh_tb_txn t;
        env.chk.home_begin(l);
        t = nd[c].atomic(
            VH_REQ_ATOM_ADD,
            addr_of(
                l
            ) | 48'(8 * env.rng.range(
                0, 7
            )),
            3'd3,
            64'(env.rng.range(
                1, 1000
            )),
            0
        );
        t.home_write = 1;
      end
    end
    @(posedge env.vif.clk);
  end
  done1 = 0;
  foreach (nd[n]) done1 += nd[n].done_count;
  rate = real'(done1 - done0) / real'(window);
  expect_that(env.mem.rd_total == reads0, $sformatf(
              "%0d memory reads for atomics on LLC-resident lines", env.mem.rd_total - reads0));
  $display("FIGURE atomic_distinct_throughput %0.3f operations/cycle", rate);
  env.finish();
endtask

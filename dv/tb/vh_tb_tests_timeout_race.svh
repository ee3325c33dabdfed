// Snoop answers and SNP credit against the tracker timeout, included in vh_tb_tests

// Counts of the classes a round watches
typedef struct {
  int timeouts;
  int rsp_strays;
  int dat_strays;
} race_counts_t;

task race_counts(output race_counts_t c);
  read_count(VH_EV_TRK_TIMEOUT, c.timeouts);
  read_count(VH_EV_RSP_STRAY, c.rsp_strays);
  read_count(VH_EV_DAT_STRAY, c.dat_strays);
endtask

// The owner holds back its SnpResp and SnpData until `delay` cycles after the snoop reached it
task release_owner_after(int owner, int delay);
  longint snooped;
  while (nd[owner].held_snp.size() == 0) @(posedge env.vif.clk);
  snooped = env.now;
  while (env.now < snooped + delay) @(posedge env.vif.clk);
  nd[owner].release_rsp();
  nd[owner].release_data();
endtask

// Rounds alternate between a CleanShared of a line the owner holds in M and a ReadUnique of a
// line the owner holds in SD beside one sharer, so that both snoops ask for data home. The
// owner answers 55 to 135 cycles after its snoop against 2 ticks of 64 cycles. A round either
// takes all three flits without TRK_TIMEOUT, or logs the timeout, drops the SnpResp and every
// SnpData beat not yet taken as strays and ends as the timeout table gives for a silent owner.
task t_answer_race_snoop();
  int rounds = race_rounds(60);
  int taken = 0;
  int closed = 0;
  start();
  set_timeout(64, 2);
  for (int k = 0; k < rounds; k++) begin
    bit unique_read = k % 2 == 1;
    line_t x = env.line_at(720 + k % 40, 50 + k / 40);
    int owner = k % 16;
    int sharer = 16 + k % 8;
    int requester = 24 + k % 8;
    int delay = env.rng.range(55, 135);
    ldata_t owned;
    ldata_t mem_data;
    lpsn_t mem_psn;
    race_counts_t earlier;
    race_counts_t later;
    vh_tb_txn t;
    bit was_closed;
    bit ok;
    int poisoned;
    string what;
    string found;

    own_dirty(owner, x);
    if (unique_read) read_expect(sharer, x, VH_ST_SC, owner, "sharer beside the dirty owner");
    owned = nd[owner].lines[x].data;
    settle();
    env.cycles(env.rng.range(0, 63));
    race_counts(earlier);

    nd[owner].hold_rsp_next  = 1;
    nd[owner].hold_data_next = 1;
    if (unique_read) begin
      t = nd[requester].read_unique(x);
      t.timeout_ok = 1;
    end else begin
      t = nd[32].clean_shared(x);
      t.expect_err = 1;
    end
    release_owner_after(owner, delay);
    env.wait_done(t);
    env.cycles(300);
    settle();
    race_counts(later);
    was_closed = later.timeouts != earlier.timeouts;
    found = $sformatf(
        "%0d TRK_TIMEOUT, %0d RSP_STRAY, %0d DAT_STRAY",
        later.timeouts - earlier.timeouts,
        later.rsp_strays - earlier.rsp_strays,
        later.dat_strays - earlier.dat_strays
    );

    // Outcome of the request
    if (unique_read) begin
      what = $sformatf("ReadUnique round %0d, owner's answer %0d cycles after the snoop", k, delay);
      found = {
        found,
        $sformatf(
            ", CompData %s psn %b %s",
            st_name(
                t.resp
            ),
            t.psn,
            t.data == owned ? "with the owner's data" : t.data == '0 ? "zero" : "with other data"
        )
      };
      if (was_closed) ok = t.resp == VH_ST_UD && t.psn == 8'hff && t.data == '0;
      else ok = t.resp == VH_ST_UD && t.psn == 0 && t.data == owned;
    end else begin
      what =
          $sformatf("CleanShared round %0d, owner's answer %0d cycles after the snoop", k, delay);
      env.mem.peek(x, mem_data, mem_psn);
      found = {
        found,
        $sformatf(
            ", Comp err %0d, memory psn %b %s",
            t.err,
            mem_psn,
            mem_data == owned ? "with the owner's data" : "with other data"
        )
      };
      if (was_closed) begin
        // A beat taken before the timeout may reach memory, and a late one is poisoned
        poisoned = 0;
        ok = t.err == VH_ERR_DERR;
        for (int b = 0; b < 2; b++)
        if (mem_psn[b*4+:4] == 4'hf) poisoned++;
        else if (mem_psn[b*4+:4] != 0 || mem_data[b*256+:256] != owned[b*256+:256]) ok = 0;
        ok &= poisoned > 0 && poisoned >= later.dat_strays - earlier.dat_strays;
      end else ok = t.err == VH_ERR_OK && mem_psn == 0 && mem_data == owned;
    end

    // A timeout leaves the SnpResp and at least the last beat late
    if (was_closed) begin
      closed++;
      ok &= later.timeouts - earlier.timeouts == 1 && later.rsp_strays - earlier.rsp_strays == 1 &&
          later.dat_strays - earlier.dat_strays inside {1, 2};
    end else begin
      taken++;
      ok &= later.rsp_strays == earlier.rsp_strays && later.dat_strays == earlier.dat_strays;
    end
    expect_that(ok, {what, ": ", found});

    // Free the line for good, so the round leaves nothing behind
    if (unique_read) release_line(requester, x);
    else if (nd[owner].state(x) != VH_ST_I) writeback(owner, x, WB_EVICT);
    settle();
  end
  $display("answer_race_snoop: %0d rounds, %0d taken, %0d closed by the timeout", rounds, taken,
           closed);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// SNP credit held by the mesh
// ---------------------------------------------------------------------------

// The mesh returns SNP credit one at a time, so the slice holds at most one
task snoop_credit_single();
  env.mesh.limit[OUT_SNP] = 0;
  start();
  env.mesh.limit[OUT_SNP] = 1;
  env.mesh.owed[OUT_SNP].push_back(env.now);
endtask

// Cores a and b share x, read from memory by a and forwarded to b
task share_pair(int a, int b, line_t x);
  own_clean(a, x);
  read_expect(b, x, VH_ST_SC, a, "second sharer");
  settle();
endtask

// A forwarding read spends the credit, and the mesh keeps it until the test gives it back
task snoop_credit_spend(line_t y);
  env.mesh.hold_until[OUT_SNP] = env.now + 1_000_000;
  own_clean(20, y);
  read_expect(21, y, VH_ST_SC, 20, "forwarding read that takes the SNP credit");
  settle();
  expect_that(env.mesh.held[OUT_SNP] == 0,
              "the slice kept an SNP credit after the forwarding read");
endtask

task expect_snooped_once(int n, line_t x, int seen, string what);
  int got = nd[n].snp_seen[VH_SNP_UNIQUE[2:0]] - seen;
  expect_that(got == 1, $sformatf("%s: core %0d got %0d SnpUnique, expected 1", what, n, got));
  expect_that(nd[n].state(x) == VH_ST_I, $sformatf(
              "%s: core %0d still holds line %h in %s", what, n, x, st_name(nd[n].state(x))));
endtask

// A ReadUnique must snoop two sharers while the slice holds no SNP credit for 300 to 800
// cycles. Its SnpResp wait opens only once the last snoop is picked for the SNP egress
// register, so the credit hold alone must not time the tracker out.
task t_snoop_credit_hold();
  int rounds = race_rounds(4);
  snoop_credit_single();
  set_timeout(64, 2);
  for (int r = 0; r < rounds; r++) begin
    line_t x = env.line_at(740 + r, 60);
    int a = 2 * r % 16;
    int b = a + 1;
    int requester = 8 + r % 8;
    int hold = env.rng.range(300, 800);
    int seen_a;
    int seen_b;
    race_counts_t earlier;
    race_counts_t later;
    vh_tb_txn t;
    string what = $sformatf("ReadUnique round %0d with SNP credit held %0d cycles", r, hold);

    share_pair(a, b, x);
    snoop_credit_spend(env.line_at(760 + r, 60));
    seen_a = nd[a].snp_seen[VH_SNP_UNIQUE[2:0]];
    seen_b = nd[b].snp_seen[VH_SNP_UNIQUE[2:0]];
    race_counts(earlier);

    t = nd[requester].read_unique(x);
    while (t.t_wire < 0 || env.now < t.t_wire + hold) @(posedge env.vif.clk);
    expect_that(!t.done, {what, ": completed while the slice held no SNP credit"});
    env.mesh.hold_until[OUT_SNP] = env.now;
    env.wait_done(t);
    env.cycles(300);
    settle();
    race_counts(later);

    expect_that(later.timeouts == earlier.timeouts && later.rsp_strays == earlier.rsp_strays,
                $sformatf(
                "%s: %0d TRK_TIMEOUT and %0d RSP_STRAY",
                what,
                later.timeouts - earlier.timeouts,
                later.rsp_strays - earlier.rsp_strays
                ));
    expect_snooped_once(a, x, seen_a, what);
    expect_snooped_once(b, x, seen_b, what);
    expect_that(is_unique(t.resp) && t.psn == 0, $sformatf(
                "%s: granted %s with poison %b", what, st_name(t.resp), t.psn));
    release_line(requester, x);
    settle();
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Cores 0, 1 and 3 share x, and the slice has one SNP credit, which the first snoop of core
// 2's ReadUnique takes. That core holds back its answer until after the ReadUnique completes,
// and the mesh keeps the credit for 1,500 cycles, so one snoop waits in egress and the last
// one behind it. The timeout aborts the job once, and waiting for the last snoop to be picked
// must not time the tracker out again. An aborted job ends when its last snoop is picked for
// the SNP egress register, which can be long before it leaves, so the mesh also keeps the only
// DAT credit until both other sharers have answered. Otherwise core 2 would take the line UC
// while a sharer still holds it SC.
task t_snoop_credit_hold_abort();
  line_t x = env.line_at(750, 61);
  int sharers[$] = '{0, 1, 3};
  int seen[$];
  int late = -1;
  int prior;
  int now_count;
  longint first_at;
  vh_tb_txn t;
  env.mesh.limit[OUT_DAT] = 1;
  snoop_credit_single();
  share_pair(0, 1, x);
  read_expect(3, x, VH_ST_SC, 0, "third sharer");
  settle();
  foreach (sharers[k]) seen.push_back(nd[sharers[k]].snp_seen[VH_SNP_UNIQUE[2:0]]);
  timeouts_now(prior);
  set_timeout(64, 2);

  // Whichever core is snooped first answers late, and the others at once
  foreach (sharers[k]) nd[sharers[k]].hold_rsp_next = 1;
  env.mesh.hold_until[OUT_SNP] = env.now + 1_000_000;
  env.mesh.hold_until[OUT_DAT] = env.now + 1_000_000;
  t = nd[2].read_unique(x);
  while (late < 0) begin
    @(posedge env.vif.clk);
    foreach (sharers[k]) if (nd[sharers[k]].held_snp.size() > 0) late = k;
  end
  first_at = env.now;
  foreach (sharers[k]) if (k != late) nd[sharers[k]].hold_rsp_next = 0;

  while (env.now < first_at + 1500) @(posedge env.vif.clk);
  read_count(VH_EV_TRK_TIMEOUT, now_count);
  $display("snoop_credit_hold_abort: core %0d silent, %0d TRK_TIMEOUT before the credit returned",
           sharers[late], now_count - prior);
  env.mesh.hold_until[OUT_SNP] = env.now;
  foreach (sharers[k])
    if (k != late)
      while (nd[sharers[k]].snp_seen[VH_SNP_UNIQUE[2:0]] == seen[k]) @(posedge env.vif.clk);
  env.cycles(20);
  env.mesh.hold_until[OUT_DAT] = env.now;
  env.wait_done(t);
  env.cycles(200);
  nd[sharers[late]].release_rsp();
  env.cycles(300);
  settle();

  read_count(VH_EV_TRK_TIMEOUT, now_count);
  expect_that(now_count == prior + 1, $sformatf(
              "aborted job whose last snoops waited 1,500 cycles for SNP credit: %0d TRK_TIMEOUT records, expected 1",
              now_count - prior
              ));
  foreach (sharers[k]) expect_snooped_once(sharers[k], x, seen[k], "sharer of the ReadUnique");
  expect_that(is_unique(t.resp) && t.psn == 0, $sformatf(
              "ReadUnique after the aborted job granted %s with poison %b", st_name(t.resp), t.psn
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// CleanShared writes that fail twice over
// ---------------------------------------------------------------------------

// Core 0 holds x in M and answers the SnpCleanShared only after the tracker timeout, so the
// slice writes x to memory with every chunk poisoned, and that write gets SLVERR. The Comp
// carries DERR, the line goes into the LLC dirty and poisoned, and core 0 stays listed. Core 0
// keeps its clean copy (odd seed) or drops it, after which core 5 reads the line (even seed).
task t_clean_shared_timeout_berr();
  line_t x = env.line_at(770, 62);
  int seed = 1;
  bit dropped;
  int prior;
  ldata_t owned;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  dropped = seed % 2 == 0;
  start();
  env.chk.llc_holder = 1;
  own_dirty(0, x);
  owned = nd[0].lines[x].data;
  settle();
  timeouts_now(prior);
  set_timeout(64, 2);
  env.mem.berr_once = 1;
  env.mem.berr[x] = 1;

  nd[0].hold_rsp_next = 1;
  nd[0].hold_data_next = 1;
  t = nd[33].clean_shared(x);
  t.expect_err = 1;
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "CleanShared whose owner holds back its answer");
  nd[0].release_rsp();
  nd[0].release_data();
  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared with a silent owner and a failed write completed with err %0d", t.err));
  wait_berr_of(x, 1, "poisoned write of the silent owner's line");
  wait_restored(x, "failed write of a silent owner's line");
  settle();

  // The ReadShared snoops core 0 first, which answers I, and then gets the LLC's line
  if (dropped) begin
    vh_tb_txn rs;
    nd[0].silent_drop(x);
    env.chk.home_begin(x);
    rs = nd[5].read_shared(x);
    rs.allow_ud = 1;
    env.wait_done(rs);
    expect_that(rs.psn == 8'hff, $sformatf(
                "ReadShared after the failed write of line %h has poison %b", x, rs.psn));
    env.chk.home_end(x, rs.data, 8'hff, rs.t_issue);
  end
  read_owner_or_poison(34, x, owned, 0, "CleanShared of a silent owner, write failed");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// I/O agent 36 owes WrData and sends CleanShared z, which core 9 holds in M. The
// SnpCleanShared reaches core 9 only after agent 36 is fenced, core 9 sends its data home and
// keeps the line UC, and the memory write gets SLVERR. The CleanShared must still recall core
// 9 and end with DERR and htid 0. Core 9 answers the recall with its clean line (odd seed) or
// writes the line before it (even seed), and the LLC then holds the line poisoned or the newer
// data.
task t_clean_shared_fenced_berr();
  line_t z = env.line_at(780, 63);
  int seed = 1;
  bit newer;
  int prior;
  int recalls;
  int agents[$] = '{36};
  ldata_t owned;
  vh_tb_txn t;
  void'($value$plusargs("seed=%d", seed));
  newer = seed % 2 == 0;
  start();
  env.chk.llc_holder = 1;
  set_fence_limit(FENCE_FLOOR);
  own_dirty(9, z);
  owned = nd[9].lines[z].data;
  settle();

  timeouts_now(prior);
  set_timeout(64, 2);
  owe_write_data(36, env.line_at(781, 63));
  wait_timeout_after(prior);
  expect_count(VH_EV_TRK_TIMEOUT, prior + 1, "write whose data never came");
  set_timeout(4096, 15);
  env.mem.berr_once = 1;
  env.mem.berr[z] = 1;
  recalls = nd[9].snp_seen[VH_SNP_UNIQUE[2:0]];

  hold_snoops(9);
  t = nd[36].clean_shared(z);
  t.expect_err = 1;
  while (nd[9].snpq.size() == 0) @(posedge env.vif.clk);
  wait_fenced_all(agents, "agent owing WrData");
  free_snoops(9);
  wait_state(9, z, VH_ST_UC, "owner after the SnpCleanShared");
  if (newer) begin
    nd[9].write_local(z);
    owned = nd[9].lines[z].data;
  end
  env.wait_done(t);
  nd[36].release_wrdata();
  wait_berr_of(z, 1, "write of the owner's data");
  settle();

  expect_that(t.err == VH_ERR_DERR && t.htid == 0, $sformatf(
              "CleanShared of a fenced agent completed with err %0d and htid %h", t.err, t.htid));
  expect_that(nd[9].snp_seen[VH_SNP_UNIQUE[2:0]] == recalls + 1, $sformatf(
              "core 9 got %0d SnpUnique after its write failed, expected the recall",
              nd[9].snp_seen[VH_SNP_UNIQUE[2:0]] - recalls
              ));
  expect_that(nd[9].state(z) == VH_ST_I, $sformatf(
              "core 9 holds line %h in %s after the recall", z, st_name(nd[9].state(z))));
  wait_restored(z, "failed write of a fenced CleanShared", newer);
  read_owner_or_poison(33, z, owned, !newer, "CleanShared of a fenced agent, write failed");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

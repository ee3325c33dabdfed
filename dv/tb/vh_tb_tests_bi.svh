// Back-invalidation timeout tests, included in vh_tb_tests

// Dirty data comes home from the owner of a back-invalidated line while a sharer never
// answers, and the line must still reach memory with the owner's data
task t_bi_timeout_dirty_home();
  int tick = 64;
  int limit = 2;
  int bound = (limit + 1) * tick + 1000;
  int set = 950;
  ldata_t owner_data[line_t];
  line_t x;
  vh_tb_txn t;
  int pushed = 0;
  bit in_llc;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));

  // Every line of the SF set held SD by core 1 and SC by core 2
  nd[1].l2_ways = 1000;
  nd[2].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, 20 + w);
    own_dirty(1, l);
    read_expect(2, l, VH_ST_SC, 1, "read of a line held dirty by core 1");
    expect_that(
        nd[1].state(l) == VH_ST_SD, $sformatf(
        "core 1 holds line %h in %s after forwarding it, expected SD", l, st_name(nd[1].state(l))));
    owner_data[l] = nd[1].lines[l].data;
  end
  settle();

  // A new line in the full set evicts one of them. Core 2 keeps its copy and never answers.
  nd[2].lose_bi_next = 1;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[2].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[2].lost_bi.line;
  env.wait_done(t);
  while (env.now < nd[2].lost_bi_at + bound) @(posedge env.vif.clk);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation not answered by core 2");
  expect_that(nd[1].state(x) == VH_ST_I, $sformatf(
              "core 1 still holds line %h after its back-invalidation", x));
  expect_that(nd[2].state(x) == VH_ST_SC, $sformatf(
              "core 2 holds line %h in %s, expected the SC copy it kept", x, st_name(nd[2].state(x))
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // Core 0 takes the line unique and drops it, taking any dirty data home
  t = nd[0].read_unique(x);
  env.wait_done(t);
  expect_that(nd[2].state(x) == VH_ST_I, $sformatf(
              "core 2 holds line %h in %s after a ReadUnique by core 0", x, st_name(nd[2].state(x))
              ));
  writeback(0, x, WB_EVICT);
  settle();

  // Dirty lines through the LLC set until the line has left the LLC
  in_llc = env.arrays.llt_way(x) >= 0;
  while (in_llc && pushed < 128) begin
    line_t f = env.line_at(set, 100 + pushed);
    own_dirty(4, f);
    writeback(4, f, WB_DIRTY);
    pushed++;
    in_llc = env.arrays.llt_way(x) >= 0;
  end
  settle();
  in_llc = env.arrays.llt_way(x) >= 0;
  expect_that(!in_llc, $sformatf(
              "line %h still in the LLC after %0d dirty lines through its set", x, pushed));

  // Memory holds what core 1 wrote
  t = nd[5].read_shared(x);
  env.wait_done(t);
  expect_that(t.data == owner_data[x] && t.psn == '0, $sformatf(
              "line %h read back from memory does not hold core 1's data (psn %b)", x, t.psn));
  env.finish();
endtask

// Uses of entries while a back-invalidation is answered late
// ---------------------------------------------------------------------------

// Reads a new line of a full SF set and returns the htid of the back-invalidation it starts,
// once that job has been answered and its entry has had time to free
task bi_use(int reader, line_t l, output bit [8:0] htid);
  int seen[VH_CORE_N];
  bit found = 0;
  vh_tb_txn t;
  htid = '0;
  for (int n = 0; n < VH_CORE_N; n++) seen[n] = nd[n].bi_seen.size();
  t = nd[reader].read_shared(l);
  env.wait_done(t);
  for (int k = 0; k < 2000 && !found; k++) begin
    for (int n = 0; n < VH_CORE_N; n++)
    if (!found && nd[n].bi_seen.size() > seen[n]) begin
      htid  = nd[n].bi_seen[seen[n]].htid;
      found = 1;
    end
    if (!found) @(posedge env.vif.clk);
  end
  expect_that(found, $sformatf("read of line %h in a full set started no back-invalidation", l));
  settle();
  env.cycles(100);
endtask

// Core 0 answers a back-invalidation only after its job timed out. By then the entry has had
// three more uses, and its fourth snoops core 0 about another line. The late SnpResp carries the
// htid that the fourth use would carry with the same generation, so the entry must take another
// generation or another entry, and core 0 must stay listed for the second line.
task t_bi_late_answer_reuse();
  int tick = 512;
  int limit = 6;
  int set_a = 520;
  int set_b = 521;
  int set_d = 522;
  line_t held[$];
  line_t a0 = env.line_at(set_a, 20);
  snp_t late;
  snp_t fourth;
  bit [8:0] htid[3];
  int snoops;
  vh_tb_txn t;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));

  // Set A: core 0 alone holds line A0, cores 1 and 2 share the other fifteen, so a miss evicts
  // A0. Set B: core 3 holds every line. Set D: core 0 holds every line.
  nd[0].l2_ways = 1000;
  nd[1].l2_ways = 1000;
  nd[2].l2_ways = 1000;
  for (int w = 1; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set_a, 20 + w);
    own_clean(1, l);
    read_expect(2, l, VH_ST_SC, 1, "read of a line core 1 holds");
  end
  own_clean(0, a0);
  fill_sf_set(3, set_b, 20, 0, held);
  held.delete();
  fill_sf_set(0, set_d, 20, 0, held);

  // The first use: core 0 keeps the snoop of A0 and the job times out
  nd[0].lose_bi_next = 1;
  t = nd[9].read_shared(env.line_at(set_a, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  late = nd[0].lost_bi;
  expect_that(late.line == a0, $sformatf("set A evicted line %h, expected %h", late.line, a0));
  env.wait_done(t);
  while (env.now < nd[0].lost_bi_at + limit * tick + 200) @(posedge env.vif.clk);
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation kept by core 0");
  settle();
  env.cycles(100);

  // The reinstall of A0 has evicted core 9's line with the entry's next generation. Two more
  // answered uses bring the entry back to the generation of the late job.
  bi_use(10, env.line_at(set_b, 60), htid[0]);
  bi_use(11, env.line_at(set_b, 61), htid[1]);
  for (int k = 0; k < 2; k++)
    expect_that(htid[k][2:0] == late.htid[2:0] && htid[k][7:6] == late.htid[7:6] + 2'(k + 2),
                $sformatf(
                "use %0d after the late job had htid %h, late job %h", k + 2, htid[k], late.htid));

  // The fourth use snoops core 0 about a line of set D, and core 0 keeps that snoop too
  nd[0].lose_bi_next = 1;
  t = nd[12].read_shared(env.line_at(set_d, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  fourth = nd[0].lost_bi;
  env.wait_done(t);
  expect_that(fourth.htid != late.htid, $sformatf(
              "back-invalidation of line %h reuses htid %h while core 0 still owes its answer",
              fourth.line,
              late.htid
              ));
  // The generation stays owed for the limit once more after the job ended
  expect_that(env.now + 100 < nd[0].bi_seen_at[0] + 2 * (limit - 1) * tick,
              "the uses took longer than the test assumes");

  // Core 0 answers the first snoop now. It must count as a stray and leave core 0 listed for
  // the line of the fourth use, which it still holds.
  nd[0].serve_snoop(late);
  env.cycles(200);
  expect_that(nd[0].state(fourth.line) != VH_ST_I, "core 0 no longer holds the fourth line");
  snoops = snoops_of(0);
  t = nd[13].read_unique(fourth.line);
  env.wait_done(t);
  expect_that(snoops_of(0) > snoops && nd[0].state(fourth.line) == VH_ST_I, $sformatf(
              "ReadUnique of line %h did not invalidate core 0, which still held it", fourth.line));

  // Core 0 answers the second snoop as well, which is a stray by now
  nd[0].serve_snoop(fourth);
  settle();
  expect_count(VH_EV_RSP_STRAY, 2, "two late answers to back-invalidations");
  expect_count(VH_EV_BI_TIMEOUT, 2, "two back-invalidations kept by core 0");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// The sharer of a line whose victim write fails upgrades, is granted UD and writes the line.
// The SF then evicts the line, the core keeps the back-invalidation unanswered, and the B
// error comes while the entry waits. The restore must wait for the entry, whose timeout puts
// the core back as owner, and then yield to it, so the LLC never holds the failed line dirty
// beside the core's copy.
task t_berr_restore_bi_owner();
  int set = 674;
  int reader = 20;
  int tick = 256;
  line_t v;
  longint due;
  ldata_t d;
  vh_tb_txn t;
  vh_tb_txn ts[$];
  snp_t lost;
  int n;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  sc_victim_berr(set, reader, 1500, v, due);

  t = nd[reader].upgrade(v);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, "Upgrade while the victim write is queued");
  nd[reader].write_local(v);
  d = nd[reader].lines[v].data;

  // A second holder on every other line of the set, so a miss evicts the upgraded one
  for (int k = 0; k < VH_WAY_N; k++) begin
    line_t l = env.line_at(set, 30 + k);
    if (l != v) ts.push_back(nd[21].read_shared(l));
  end
  env.wait_all(ts);
  nd[reader].lose_bi_next = 1;
  t = nd[22].read_shared(env.line_at(set, 60));
  while (nd[reader].lose_bi_next > 0) @(posedge env.vif.clk);
  lost = nd[reader].lost_bi;
  env.wait_done(t);
  expect_that(lost.line == v, $sformatf("SF evicted line %h, expected %h", lost.line, v));
  expect_that(env.mem.berr_seen == 0, "B response came before the back-invalidation started");

  // B response while the entry waits for the silent core, then its timeout
  while (env.mem.berr_seen == 0) @(posedge env.vif.clk);
  env.cycles(300);
  expect_that(env.now < nd[reader].lost_bi_at + 14 * tick, "B response came after the timeout");
  do begin
    env.cycles(200);
    read_count(VH_EV_BI_TIMEOUT, n);
  end while (n == 0 && env.now < nd[reader].lost_bi_at + 20 * tick);
  env.cycles(300);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation kept by the owner");
  expect_that(env.arrays.llt_way(v) < 0 || !env.arrays.llc_dirty(v), $sformatf(
              "line %h dirty in the LLC beside core %0d, which holds it %s",
              v,
              reader,
              st_name(
                  nd[reader].state(v)
              )
              ));
  expect_that(nd[reader].state(v) == VH_ST_UD, $sformatf(
              "core %0d holds line %h %s, expected UD", reader, v, st_name(nd[reader].state(v))));

  // The core is the owner again, so a read is forwarded its data
  t = nd[23].read_shared(v);
  env.wait_done(t);
  expect_that(t.data == d && t.psn == '0, $sformatf(
              "line %h read after the restore: psn %b, %s data, expected the owner's",
              v,
              t.psn,
              t.data == d ? "the owner's" : "other"
              ));
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  expect_count(VH_EV_UNCONTAINED, 1, "victim write with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A back-invalidation whose snoop waits for SNP credit. The mesh gives the slice one SNP
// credit, a forwarding read spends it, and its return is held for 600 cycles while a miss
// in a full SF set back-invalidates a line of core 0. The entry's timer counts from the job
// start and keeps counting during the wait. Core 0 answers at once in the first round, well
// within the timeout, and 600 cycles after the snoop in the second, which is past the timeout
// counted from the job start but not from the snoop.
task t_bi_snoop_credit_wait();
  int tick = 64;
  int limit = 15;
  int hold = 600;
  int set = 860;
  line_t held[$];
  line_t fwd[2];
  vh_tb_txn t;
  int seen;
  int timeouts;
  int strays;
  longint trigger_at;
  longint snoop_at;
  env.mesh.limit[OUT_SNP] = 0;
  start();
  env.mesh.limit[OUT_SNP] = 1;
  env.mesh.owed[OUT_SNP].push_back(env.now);
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set(0, set, 20, 0, held);
  for (int r = 0; r < 2; r++) begin
    fwd[r] = env.line_at(set + 1 + r, 20);
    own_clean(1, fwd[r]);
  end
  settle();

  for (int r = 0; r < 2; r++) begin
    read_count(VH_EV_BI_TIMEOUT, timeouts);
    read_count(VH_EV_RSP_STRAY, strays);
    nd[0].snp_delay_min = (r == 0) ? 0 : hold;
    nd[0].snp_delay_max = (r == 0) ? 4 : hold;

    // The forwarding snoop takes the only credit, which then stays with the mesh
    env.mesh.hold_until[OUT_SNP] = env.now + hold;
    t = nd[2].read_shared(fwd[r]);
    env.wait_done(t);
    expect_that(env.mesh.held[OUT_SNP] == 0, "the forwarding read left the slice an SNP credit");

    seen = nd[0].bi_seen.size();
    trigger_at = env.now;
    t = nd[9].read_shared(env.line_at(set, 60 + r));
    env.wait_done(t);
    while (nd[0].bi_seen.size() == seen) @(posedge env.vif.clk);
    snoop_at = nd[0].bi_seen_at[seen];
    expect_that(snoop_at >= env.mesh.hold_until[OUT_SNP], $sformatf(
                "back-invalidation snoop left %0d cycles before the SNP credit came back",
                env.mesh.hold_until[OUT_SNP] - snoop_at
                ));
    env.note($sformatf("round %0d: miss sent in cycle %0d, back-invalidation snoop in %0d", r,
                       trigger_at, snoop_at));

    // Both runs of the timer are over
    while (env.now < snoop_at + hold + 2 * limit * tick + 200) @(posedge env.vif.clk);
    expect_count(VH_EV_BI_TIMEOUT, timeouts + r, $sformatf(
                 "back-invalidation answered %0d cycles after its snoop, which waited %0d cycles for SNP credit",
                 (r == 0) ? 0 : hold,
                 snoop_at - trigger_at
                 ));
    expect_count(VH_EV_RSP_STRAY, strays + r, "back-invalidation answered after its timeout");
  end
  nd[0].snp_delay_min = 0;
  nd[0].snp_delay_max = 4;
  env.mesh.limit[OUT_SNP] = VH_EGR_CRD_MAX;
  for (int k = 1; k < VH_EGR_CRD_MAX; k++) env.mesh.owed[OUT_SNP].push_back(env.now);
  settle();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

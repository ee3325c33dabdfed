// Back-invalidation timeouts, reinstalls and answers the ingress drops, included in
// vh_tb_tests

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

// Core 0 answers a back-invalidation only after its job and the data run that follows have
// timed out. By then the entry has been used until its next generation is the owed one, and
// the next use snoops core 0 about another line. That use must take another generation or
// another entry, and core 0 must stay listed for the second line.
task t_bi_late_answer_reuse();
  int tick = 512;
  int limit = 6;
  int set_a = 520;
  int set_b = 521;
  int set_d = 522;
  line_t held[$];
  line_t a0 = env.line_at(set_a, 20);
  snp_t late;
  snp_t owing_use;
  bit [8:0] htid;
  bit came_round = 0;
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

  // The first use: core 0 keeps the snoop of A0, and the job and its data run time out
  nd[0].lose_bi_next = 1;
  t = nd[9].read_shared(env.line_at(set_a, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  late = nd[0].lost_bi;
  expect_that(late.line == a0, $sformatf("set A evicted line %h, expected %h", late.line, a0));
  env.wait_done(t);
  while (env.now < nd[0].lost_bi_at + 2 * limit * tick + 400) @(posedge env.vif.clk);
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation kept by core 0");
  settle();
  env.cycles(100);

  // Answered uses of set B until the late entry has carried the generation before the owed
  // one. A free entry always has a generation that nobody owes, so none of them may carry
  // the late htid.
  for (int k = 0; k < 6 && !came_round; k++) begin
    bi_use(14 + k, env.line_at(set_b, 60 + k), htid);
    expect_that(
        htid != late.htid, $sformatf(
        "answered back-invalidation %0d of set B carries htid %h, which core 0 still owes", k, htid
        ));
    came_round = htid[2:0] == late.htid[2:0] && htid[7:6] == late.htid[7:6] - 2'd1;
  end
  expect_that(
      came_round, $sformatf(
      "entry %0d never came round to the generation before htid %h", late.htid[2:0], late.htid));

  // The next use snoops core 0 about a line of set D, and core 0 keeps that snoop too
  nd[0].lose_bi_next = 1;
  t = nd[12].read_shared(env.line_at(set_d, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  owing_use = nd[0].lost_bi;
  env.wait_done(t);
  expect_that(owing_use.htid != late.htid, $sformatf(
              "back-invalidation of line %h reuses htid %h while core 0 still owes its answer",
              owing_use.line,
              late.htid
              ));
  // Core 0 answers the first snoop now. It must count as a stray and leave core 0 listed for
  // the line of the next use, which it still holds. The ReadUnique waits for both runs of
  // that job.
  nd[0].serve_snoop(late);
  env.cycles(200);
  expect_that(nd[0].state(owing_use.line) != VH_ST_I,
              "core 0 no longer holds the line of the next use");
  snoops = snoops_of(0);
  t = nd[13].read_unique(owing_use.line);
  env.wait_done(t);
  expect_that(snoops_of(0) > snoops && nd[0].state(owing_use.line) == VH_ST_I, $sformatf(
              "ReadUnique of line %h did not invalidate core 0, which still held it", owing_use.line
              ));

  // Core 0 answers the second snoop as well, which is a stray by now
  nd[0].serve_snoop(owing_use);
  settle();
  expect_count(VH_EV_RSP_STRAY, 2, "two late answers to back-invalidations");
  expect_count(VH_EV_BI_TIMEOUT, 2, "two back-invalidations kept by core 0");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// The sharer of a line whose victim write fails upgrades, is granted UD and writes the line.
// The SF then evicts the line, the core keeps the back-invalidation unanswered, and the B
// error comes while the entry waits. The restore must wait for the entry and then yield to it.
// Nothing comes in the data run, so the entry fills the line into the LLC dirty with every
// chunk poisoned and puts the core back as owner in UD. The failed line's own data must never
// show beside the core's copy.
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

  // The fill comes at the end of the data run, one more BI_TIMEOUT after the job ends
  while (env.now < nd[reader].lost_bi_at + 2 * (VH_RST_BI_TIMEOUT + 1) * tick + 300)
    @(posedge env.vif.clk);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation kept by the owner");
  expect_that(env.arrays.llc_dirty(v) && env.arrays.llc_poison(v) == '1, $sformatf(
              "line %h is %s in the LLC with poison %b after the data run of its silent owner, expected dirty with every chunk poisoned",
              v,
              env.arrays.llt_way(
                  v
              ) < 0 ? "missing" : env.arrays.llc_dirty(
                  v
              ) ? "dirty" : "clean",
              env.arrays.llc_poison(
                  v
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
  expect_count(VH_EV_UNCONTAINED, 2, "victim write with a B error and a poisoned fill");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Every line of an SF set held SD by the higher core and SC by the lower one
task fill_sf_set_shared(int low, int high, int set, ref line_t held[$]);
  nd[low].l2_ways  = 1000;
  nd[high].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, 20 + w);
    held.push_back(l);
    own_dirty(high, l);
    read_expect(low, l, VH_ST_SC, high, "read of a line held dirty");
    expect_that(nd[high].state(l) == VH_ST_SD, $sformatf(
                "core %0d holds line %h in %s after forwarding it, expected SD",
                high,
                l,
                st_name(
                    nd[high].state(l)
                )
                ));
  end
  settle();
endtask

// Both holders of one line of a full SF set ignore its back-invalidation, which then
// times out and puts them back
task lose_bi_of_both(int low, int high, int set, int tick, int limit, output line_t x);
  vh_tb_txn t;
  nd[low].lose_bi_next = 1;
  nd[high].lose_bi_next = 1;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[low].lose_bi_next > 0 || nd[high].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[high].lost_bi.line;
  expect_that(nd[low].lost_bi.line == x, $sformatf(
              "cores %0d and %0d lost back-invalidations of different lines", low, high));
  env.wait_done(t);
  while (env.now < nd[high].lost_bi_at + (limit + 1) * tick + 1000) @(posedge env.vif.clk);
  settle();
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation answered by neither holder");
  expect_that(nd[high].state(x) == VH_ST_SD && nd[low].state(x) == VH_ST_SC, $sformatf(
              "line %h held %s and %s after the lost back-invalidation, expected SD and SC",
              x,
              st_name(
                  nd[high].state(x)
              ),
              st_name(
                  nd[low].state(x)
              )
              ));
endtask

// A core sends its dirty data for a back-invalidation, but its SnpResp carries an undefined
// state and is dropped. The data is the only copy of the line and must reach home.
task t_bi_data_uncounted_resp();
  int tick = 64;
  int limit = 2;
  int set = 970;
  line_t held[$];
  line_t x;
  ldata_t owner_data;
  vh_tb_txn t;
  bit [31:0] count;
  bit logged = 0;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set(1, set, 20, 1, held);
  clear_log();

  // The next snoop core 1 serves is the back-invalidation of one of its lines
  nd[1].bad_state_next = 3'd5;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[1].bad_state_next != 0) @(posedge env.vif.clk);
  x = nd[1].bi_seen[nd[1].bi_seen.size()-1].line;
  owner_data = env.chk.current(x);
  env.wait_done(t);
  while (!env.mesh.idle()) @(posedge env.vif.clk);
  env.cycles(20);

  // The job ends by its timeout, then the data waits no longer
  env.cycles(2 * (limit + 1) * tick + 1000);
  settle();
  expect_count(VH_EV_RSP_STRAY, 1, "back-invalidation SnpResp with state 5");
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation whose SnpResp was dropped");
  expect_count(VH_EV_UNCONTAINED, 0, "back-invalidation data that arrived in full");
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] w0;
    bit [31:0] w3;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), w0);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), w3);
    if (w0[4:0] == VH_EV_RSP_STRAY && w0[14:8] == 7'd1 && w3[12:10] == 3'd5
        && w3[8:0] == nd[1].bad_state_htid)
      logged = 1;
  end
  expect_that(logged, $sformatf(
              "no RSP_STRAY record from node 1 with resp 5 and htid %h", nd[1].bad_state_htid));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The data is home: read it, then push it to memory and look there
  t = nd[4].read_shared(x);
  env.wait_done(t);
  expect_that(t.data == owner_data && t.psn == '0, $sformatf(
              "line %h after its back-invalidation data came home without a SnpResp: psn %b, data %s",
              x,
              t.psn,
              t.data == owner_data ? "core 1's" : "not core 1's"
              ));
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  settle();
  expect_that(env.mem.data.exists(x) && env.mem.data[x] == owner_data && env.mem.psn[x] == '0,
              $sformatf("memory does not hold core 1's data for line %h after CleanShared", x));
  env.finish();
endtask

// A dirty core answers a back-invalidation with only the first SnpData beat and a SnpResp
// in state 6, which the ingress drops. No SnpResp promised data, so the timeout closes the
// line buffer, and the line goes into the LLC dirty with chunks 4 to 7 poisoned. That
// poison is logged UNCONTAINED once, after the entry's BI_TIMEOUT record.
task t_bi_half_data_uncounted_resp();
  int tick = 64;
  int limit = 2;
  int set = 668;
  line_t held[$];
  line_t x;
  snp_t s;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  bit [31:0] count;
  int timeout_at;
  int uncontained_at;
  int uncontained_node;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set(1, set, 20, 1, held);
  clear_log();

  nd[1].bad_state_next = 3'd6;
  nd[1].snp_data_left = 1;
  nd[1].snp_data_mask = 2'b01;
  t = nd[3].read_shared(env.line_at(set, 60));
  while (nd[1].bad_state_next != 0) @(posedge env.vif.clk);
  s = nd[1].bi_seen[nd[1].bi_seen.size()-1];
  x = s.line;
  expect_that(s.htid == nd[1].bad_state_htid && nd[1].cut_count == 1 && nd[1].cut_line == x,
              $sformatf("core 1 did not cut its back-invalidation data of line %h", x));
  d = nd[1].cut_data;
  p = nd[1].cut_psn | 8'hf0;
  env.wait_done(t);
  while (!env.mesh.idle()) @(posedge env.vif.clk);
  env.cycles(20);

  env.cycles(2 * (limit + 1) * tick + 1000);
  settle();
  env.chk.home_end(x, d, p, env.now);
  expect_count(VH_EV_RSP_STRAY, 1, "back-invalidation SnpResp with state 6");
  expect_count(VH_EV_BI_TIMEOUT, 1, "back-invalidation whose SnpResp was dropped");
  expect_count(VH_EV_DAT_STRAY, 0, "first SnpData beat, sent before the close");
  expect_log(VH_EV_BI_TIMEOUT, 32'(addr_of(x)), {13'h0, s.htid[2:0]}, 16'h0007,
             "back-invalidation whose SnpResp was dropped");
  expect_that(env.arrays.llt_way(x) >= 0 && env.arrays.llc_dirty(x), $sformatf(
              "line %h not dirty in the LLC after half its back-invalidation data came home", x));
  expect_count(VH_EV_UNCONTAINED, 1, "poison filled into half a back-invalidation line");
  expect_log(VH_EV_UNCONTAINED, 32'(addr_of(x)), {13'h0, s.htid[2:0]}, 16'h0007,
             "poison filled into half a back-invalidation line");

  // Its UNCONTAINED record follows the BI_TIMEOUT record and names no node
  timeout_at = -1;
  uncontained_at = -1;
  uncontained_node = -1;
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    bit [31:0] info;
    bit [31:0] addr;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), info);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), addr);
    if (addr != 32'(addr_of(x))) continue;
    if (info[4:0] == VH_EV_BI_TIMEOUT && timeout_at < 0) timeout_at = i;
    if (info[4:0] == VH_EV_UNCONTAINED && uncontained_at < 0) begin
      uncontained_at   = i;
      uncontained_node = int'(info[14:8]);
    end
  end
  expect_that(timeout_at >= 0 && uncontained_at > timeout_at, $sformatf(
              "line %h logged BI_TIMEOUT at entry %0d and UNCONTAINED at entry %0d",
              x,
              timeout_at,
              uncontained_at
              ));
  expect_that(uncontained_node <= 0, $sformatf(
              "UNCONTAINED record of line %h names node %0d", x, uncontained_node));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The first half is core 1's, the second half poisoned, in the LLC and then in memory
  t = nd[4].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == p && t.data[255:0] == d[255:0], $sformatf(
              "line %h after half its back-invalidation data: psn %b, expected %b%s",
              x,
              t.psn,
              p,
              t.data[255:0] == d[255:0] ? "" : ", first half not core 1's"
              ));
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  settle();
  expect_that(env.mem.psn.exists(x) && env.mem.psn[x] == p && env.mem.data[x][255:0] == d[255:0],
              $sformatf("memory does not hold line %h as it came home after CleanShared", x));
  env.finish();
endtask

// Two silent holders, the higher one dirty. The reinstall must not name the clean core as
// owner, or a later ReadUnique is forwarded its clean copy and the dirty LLC copy is lost.
task t_bi_reinstall_dirty_high();
  int tick = 64;
  int limit = 2;
  int set = 972;
  line_t held[$];
  line_t x;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set_shared(1, 2, set, held);
  lose_bi_of_both(1, 2, set, tick, limit, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  // The dirty copy goes home, then a third core takes the line unique
  writeback(2, x, WB_DIRTY);
  settle();
  t = nd[5].read_unique(x);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, "ReadUnique after the dirty holder wrote the line back");
  expect_that(nd[1].state(x) == VH_ST_I, "clean holder kept its copy over a ReadUnique");

  // The line leaves core 5 and is read back from wherever it went
  writeback(5, x, WB_EVICT);
  settle();
  t = nd[6].read_shared(x);
  env.wait_done(t);
  env.finish();
endtask

// An SD copy beside a clean LLC copy, reached through the reinstall of two silent holders
// and a clean writeback by the lower one. The dirty core's data must survive every later
// access: an I/O read, an Upgrade by the dirty core and a read after it leaves.
task t_sd_beside_clean_llc();
  int tick = 64;
  int limit = 2;
  int set = 974;
  line_t held[$];
  line_t x;
  vh_tb_txn t;
  bit reached;
  string state;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set_shared(1, 2, set, held);
  lose_bi_of_both(1, 2, set, tick, limit, x);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  writeback(1, x, WB_CLEAN);
  settle();
  reached = env.arrays.llt_way(x) >= 0 && !env.arrays.llc_dirty(x) && nd[2].state(x) == VH_ST_SD;
  state = reached ? "is SD in core 2 beside a clean LLC copy" :
      "has no clean LLC copy beside core 2's SD copy";
  $display("sd_beside_clean_llc: line %h %s", x, state);

  readback_nosnp(33, x);
  t = nd[2].upgrade(x);
  env.wait_done(t);
  expect_that(nd[2].state(x) == VH_ST_UD, $sformatf(
              "core 2 holding line %h dirty was granted %s by its Upgrade", x, st_name(t.resp)));
  nd[2].write_local(x);
  writeback(2, x, WB_DIRTY);
  settle();
  t = nd[7].read_shared(x);
  env.wait_done(t);
  env.finish();
endtask

// A back-invalidation whose snoop waits for SNP credit. The mesh gives the slice one SNP
// credit, a forwarding read spends it, and its return is held for 600 cycles while a miss
// in a full SF set back-invalidates a line of core 0. The entry's timer counts from the job
// start and keeps counting during the wait. Core 0 answers at once in the first round, well
// within the timeout, and 600 cycles after the snoop in the second, which is past the timeout
// counted from the job start but not from the snoop. Core 0 owns the line, so the entry
// waits one more timer run for it, and that late answer is taken rather than logged as a
// stray.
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
    env.note(
        $sformatf(
        "round %0d: miss sent in cycle %0d, back-invalidation snoop in %0d", r, trigger_at, snoop_at
        ));

    // Both runs of the timer are over
    while (env.now < snoop_at + hold + 2 * limit * tick + 200) @(posedge env.vif.clk);
    expect_count(VH_EV_BI_TIMEOUT, timeouts + r, $sformatf(
                 "back-invalidation answered %0d cycles after its snoop, which waited %0d cycles for SNP credit",
                 (r == 0) ? 0 : hold,
                 snoop_at - trigger_at
                 ));
    expect_count(VH_EV_RSP_STRAY, strays, "owner answering in the data run after its timeout");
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

// Owners that answer a back-invalidation in its data run or never, included in vh_tb_tests

// Core 0 holds every line of an SF set, and a read of a 17th line back-invalidates one of
// them. Core 0 keeps that snoop, so the job times out and the entry waits one more run for
// the owner's data.
task lose_owner_bi(int set, bit dirty, int tick, int limit, output snp_t lost,
                   output ldata_t owner);
  line_t held[$];
  vh_tb_txn t;
  int prior;
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  fill_sf_set(0, set, 20, dirty, held);
  settle();
  read_count(VH_EV_BI_TIMEOUT, prior);

  nd[0].lose_bi_next = 1;
  t = nd[2].read_shared(env.line_at(set, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  lost  = nd[0].lost_bi;
  owner = nd[0].lines[lost.line].data;
  env.wait_done(t);
  wait_bi_timeout_after(prior, 4 * limit * tick, "back-invalidation of a silent owner");
endtask

// Lines of the set other than x back-invalidated from the given cycle on. While no request
// of the set misses in the SF, only a reinstall of x can have evicted them.
function int bi_victims_since(int set, line_t x, longint from);
  bit seen[line_t];
  for (int c = 0; c < VH_CORE_N; c++)
  foreach (nd[c].bi_seen[k])
  if (nd[c].bi_seen_at[k] >= from && nd[c].bi_seen[k].line != x && env.arrays.set_of(
          nd[c].bi_seen[k].line
      ) == set)
    seen[nd[c].bi_seen[k].line] = 1;
  return seen.num();
endfunction

// Snoops of line x that reached the core since its snoop and back-invalidation counts were
// taken. A request may evict another line of a full set, which is no snoop of x.
function int snoops_since(int core, line_t x, int snoops, int evictions);
  int others = 0;
  for (int k = evictions; k < nd[core].bi_seen.size(); k++)
  if (nd[core].bi_seen[k].line != x) others++;
  return snoops_of(core) - snoops - others;
endfunction

// A ReadUnique of x from the prober snoops every core that the SF lists
task probe_listed(int core, int prober, line_t x, output bit listed);
  int snoops = snoops_of(core);
  int evictions = nd[core].bi_seen.size();
  vh_tb_txn t;
  t = nd[prober].read_unique(x);
  env.wait_done(t);
  settle();
  listed = snoops_since(core, x, snoops, evictions) > 0;
endtask

task expect_clean_records(int timeouts, int uncontained, string what);
  expect_count(VH_EV_BI_TIMEOUT, timeouts + 1, what);
  expect_count(VH_EV_UNCONTAINED, uncontained, what);
  expect_count(VH_EV_RSP_STRAY, 0, what);
  expect_count(VH_EV_DAT_STRAY, 0, what);
endtask

// Core 0 holds the line in UD and answers with its data halfway through the data run, while
// a ReadShared of core 4 waits for the line. The reader must get core 0's data unpoisoned,
// and only after that answer. The data run logs no second BI_TIMEOUT and nothing uncontained.
task t_bi_late_reader_waits();
  int tick = 128;
  int limit = 4;
  int timeouts;
  int uncontained;
  snp_t lost;
  ldata_t owner;
  vh_tb_txn t;
  longint answered_at;
  bit listed;
  start();
  read_count(VH_EV_BI_TIMEOUT, timeouts);
  read_count(VH_EV_UNCONTAINED, uncontained);
  lose_owner_bi(611, 1, tick, limit, lost, owner);

  env.cycles(20);
  t = nd[4].read_shared(lost.line);
  env.cycles(150);
  expect_that(
      !t.done, $sformatf(
      "ReadShared of line %h completed while its back-invalidation waited for the owner", lost.line
      ));
  answered_at = env.now;
  nd[0].serve_snoop(lost);
  env.wait_done(t);
  expect_that(t.t_done > answered_at, $sformatf(
              "ReadShared of line %h completed in cycle %0d, before core 0 answered in cycle %0d",
              lost.line,
              t.t_done,
              answered_at
              ));
  expect_that(t.psn == 0 && t.data == owner, $sformatf(
              "ReadShared of line %h after its owner answered in the data run: poison %b and %s",
              lost.line,
              t.psn,
              t.data == owner ? "the owner's data" : "data other than the owner's"
              ));
  env.cycles(2 * limit * tick);
  settle();
  expect_clean_records(timeouts, uncontained, "owner data taken in the data run");
  probe_listed(0, 5, lost.line, listed);
  expect_that(!listed, $sformatf(
              "ReadUnique of line %h snooped core 0, which had answered in the data run", lost.line
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// Core 0 holds the line in UC and answers in the data run with I and dhome clear. Nothing
// goes into the LLC, core 0 is not put back into the SF and is never fenced, and a later
// read gets memory's copy.
task t_bi_late_clean_answer();
  int tick = 64;
  int limit = 3;
  int timeouts;
  int uncontained;
  int snoops;
  int evictions;
  int victims;
  longint answered_at;
  snp_t lost;
  ldata_t owner;
  vh_tb_txn t;
  start();
  set_fence_limit(FENCE_FLOOR);
  read_count(VH_EV_BI_TIMEOUT, timeouts);
  read_count(VH_EV_UNCONTAINED, uncontained);
  lose_owner_bi(612, 0, tick, limit, lost, owner);

  env.cycles(20);
  answered_at = env.now;
  nd[0].serve_snoop(lost);
  env.cycles(2 * limit * tick);
  settle();
  expect_that(nd[0].state(lost.line) == VH_ST_I, "core 0 kept its clean line");
  expect_that(!env.arrays.llc_dirty(lost.line), $sformatf(
              "line %h dirty in the LLC with poison %b after its owner answered without data",
              lost.line,
              env.arrays.llc_poison(
                  lost.line
              )
              ));
  expect_clean_records(timeouts, uncontained, "owner that answered without data in the data run");

  env.cycles(fence_earliest(FENCE_FLOOR) + 2 * FENCE_TICK);
  expect_none_fenced("owner that answered without data in the data run");
  victims = bi_victims_since(612, lost.line, answered_at);
  expect_that(victims == 0, $sformatf(
              "%0d other lines of the set back-invalidated after the owner of line %h answered in the data run and left nobody to reinstall",
              victims,
              lost.line
              ));
  // The ReadUnique may evict another line of core 0 from the full set, so only a snoop
  // about this line counts
  snoops = snoops_of(0);
  evictions = nd[0].bi_seen.size();
  t = nd[5].read_unique(lost.line);
  env.wait_done(t);
  for (int k = evictions; k < nd[0].bi_seen.size(); k++)
    if (nd[0].bi_seen[k].line != lost.line) snoops++;
  expect_that(
      snoops_of(0) == snoops, $sformatf(
      "ReadUnique of line %h snooped core 0, which had answered its back-invalidation", lost.line));
  expect_that(t.psn == 0 && t.data == owner, $sformatf(
              "ReadUnique of line %h after a clean owner answered late: poison %b and %s",
              lost.line,
              t.psn,
              t.data == owner ? "memory's data" : "data other than memory's"
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// Core 0 holds the line in UD and never answers. After the data run the line is in the LLC
// dirty with every chunk poisoned, logged UNCONTAINED once, and core 0 is owner again, so a
// ReadUnique of core 5 snoops it, gets core 0's data and drops the poisoned LLC copy.
task t_bi_silent_owner_fill();
  int tick = 64;
  int limit = 3;
  int timeouts;
  int uncontained;
  int snoops;
  snp_t lost;
  ldata_t owner;
  vh_tb_txn t;
  start();
  env.chk.llc_holder = 1;
  read_count(VH_EV_BI_TIMEOUT, timeouts);
  read_count(VH_EV_UNCONTAINED, uncontained);
  lose_owner_bi(613, 1, tick, limit, lost, owner);

  env.cycles(2 * limit * tick + 200);
  settle();
  expect_that(env.arrays.llc_dirty(lost.line) && env.arrays.llc_poison(lost.line) == '1, $sformatf(
              "line %h is %s in the LLC with poison %b after a data run with nothing, expected dirty and every chunk poisoned",
              lost.line,
              env.arrays.llt_way(
                  lost.line
              ) < 0 ? "missing" : "clean or dirty",
              env.arrays.llc_poison(
                  lost.line
              )
              ));
  expect_count(VH_EV_BI_TIMEOUT, timeouts + 1, "silent owner, one timeout for the job");
  expect_count(VH_EV_UNCONTAINED, uncontained + 1, "poisoned fill of a silent owner's line");
  expect_that(nd[0].state(lost.line) == VH_ST_UD, $sformatf(
              "core 0 holds line %h in %s, expected UD", lost.line, st_name(nd[0].state(lost.line))
              ));

  snoops = snoops_of(0);
  t = nd[5].read_unique(lost.line);
  env.wait_done(t);
  expect_that(snoops_of(0) > snoops, $sformatf(
              "ReadUnique of line %h did not snoop core 0, the silent owner", lost.line));
  expect_that(t.psn == 0 && t.data == owner, $sformatf(
              "ReadUnique of line %h from the silent owner: poison %b and %s",
              lost.line,
              t.psn,
              t.data == owner ? "the owner's data" : "data other than the owner's"
              ));
  settle();
  env.cycles(1000);
  expect_that(!env.arrays.llc_dirty(lost.line), $sformatf(
              "line %h still dirty in the LLC with poison %b after a ReadUnique",
              lost.line,
              env.arrays.llc_poison(
                  lost.line
              )
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// Core 22 owns x in UC beside core 14, which is still listed after a late answer. Every other
// line of the set has three sharers, so a miss evicts x. Core 22 answers the
// back-invalidation at once with I and dhome clear, and core 14 keeps it past the timeout and
// answers later. Core 22 owes no data, so nothing goes into the LLC and no core is fenced.
task t_bi_clean_owner_late_sharer();
  int set = 614;
  int tick = 64;
  int limit = 3;
  int timeouts;
  int uncontained;
  line_t x = env.line_at(set, 20);
  vh_tb_txn t;
  vh_tb_txn ts[$];
  start();
  set_fence_limit(FENCE_FLOOR);
  clean_owner_beside_late_sharer(x, 10, 14, 18, 22);
  expect_that(nd[22].state(x) == VH_ST_UC, $sformatf(
              "core 22 holds line %h in %s, expected UC", x, st_name(nd[22].state(x))));

  // The other lines come later, so x is also the least recently used
  for (int n = 1; n < 4; n++) nd[n].l2_ways = 1000;
  for (int w = 1; w < VH_WAY_N; w++) begin
    line_t l = env.line_at(set, 20 + w);
    own_clean(1, l);
    read_expect(2, l, VH_ST_SC, 1, "second reader of a clean line");
    read_expect(3, l, VH_ST_SC, -1, "third reader of a clean line");
  end
  settle();

  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(limit));
  read_count(VH_EV_BI_TIMEOUT, timeouts);
  read_count(VH_EV_UNCONTAINED, uncontained);
  nd[14].hold_bi_line  = x;
  nd[14].hold_bi_valid = 1;
  for (int k = 0; k < VH_WAY_N && nd[14].hold_bi_valid; k++) begin
    t = nd[23].read_shared(env.line_at(set, 60 + k));
    env.wait_done(t);
    env.cycles(10);
  end
  expect_that(!nd[14].hold_bi_valid, $sformatf("line %h never back-invalidated", x));
  if (nd[14].hold_bi_valid) begin
    nd[14].hold_bi_valid = 0;
    env.finish();
    return;
  end
  wait_bi_timeout_after(timeouts, 4 * limit * tick, "back-invalidation with a late sharer");
  expect_that(nd[22].state(x) == VH_ST_I, "core 22 kept its clean line");
  env.cycles(100);
  nd[14].serve_snoop(nd[14].lost_bi);
  env.cycles(2 * limit * tick);
  settle();
  expect_that(!env.arrays.llc_dirty(x), $sformatf(
              "line %h dirty in the LLC with poison %b after its owner answered without data",
              x,
              env.arrays.llc_poison(
                  x
              )
              ));
  expect_count(VH_EV_BI_TIMEOUT, timeouts + 1, "back-invalidation with a late sharer");
  expect_count(VH_EV_UNCONTAINED, uncontained, "owner that answered without data");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));

  env.cycles(fence_earliest(FENCE_FLOOR) + 2 * FENCE_TICK);
  expect_none_fenced("owner that answered without data beside a late sharer");
  ts.push_back(nd[22].read_shared(env.line_at(set + 1, 96)));
  ts.push_back(nd[14].read_shared(env.line_at(set + 2, 96)));
  env.wait_all(ts);
  env.finish();
endtask

// Failed memory writes: CleanShared owners that answer the recall in every way, reads held
// behind failed writes, and several failing lines at once, included in vh_tb_tests

// What the owner that a CleanShared left in UC does once the write of its data has failed
typedef enum int {
  OW_ANSWER,
  OW_LATE,
  OW_STRAY,
  OW_KEEP,
  OW_EVICT,
  OW_WRITE,
  OW_WRITE_EVICT,
  OW_STRAY_LONG,
  OW_N
} owner_e;

// When another core reads the line: only after the CleanShared, once the owner is in UC
// (queued behind the CleanShared), or right after the Comp, while the restore may run
typedef enum int {
  RD_AFTER,
  RD_BEFORE,
  RD_AT_COMP,
  RD_N
} read_at_e;

// Reads held behind a failed victim write
typedef enum int {
  HR_SHARED,
  HR_UNIQUE,
  HR_EXCL_LOAD,
  HR_PREFETCH,
  HR_NOSNP,
  HR_N
} held_e;

int cases_done;

function string owner_name(owner_e how);
  case (how)
    OW_ANSWER: return "answering I";
    OW_LATE: return "answering I late";
    OW_STRAY: return "answering after the timeout";
    OW_KEEP: return "answering UC";
    OW_EVICT: return "writing back its clean copy";
    OW_WRITE: return "writing the line";
    OW_STRAY_LONG: return "answering 300 cycles after the timeout";
    default: return "writing the line and writing it back";
  endcase
endfunction

function string read_at_name(read_at_e when);
  case (when)
    RD_BEFORE: return "before the B error";
    RD_AT_COMP: return "at the Comp";
    default: return "after the restore";
  endcase
endfunction

function string held_name(held_e kind);
  case (kind)
    HR_SHARED: return "ReadShared";
    HR_UNIQUE: return "ReadUnique";
    HR_EXCL_LOAD: return "ExclLoad";
    HR_PREFETCH: return "PrefetchRead";
    default: return "ReadNoSnp";
  endcase
endfunction

// Shared helpers
// ---------------------------------------------------------------------------

// A read of a line whose write failed, which must carry every poison bit and may not be
// granted UC. The checker is told of the poisoned version once the read has been judged.
task read_poisoned(int n, line_t line, bit nosnp, string what, output vh_tb_txn t);
  env.chk.home_begin(line);
  t = nosnp ? nd[n].read_nosnp(addr_of(line), VH_SIZE_LINE) : nd[n].read_shared(line);
  t.allow_ud = 1;
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("%s of line %h has poison %b", what, line, t.psn));
  expect_that(t.resp != VH_ST_UC, $sformatf("%s of line %h granted UC", what, line));
  env.chk.home_end(line, t.data, 8'hff, t.t_issue);
endtask

// The restore pass puts the failed line into the LLC dirty, every chunk poisoned, or with
// the data that came home from the owner and no poison
task wait_restored(line_t line, string what, bit newer = 0);
  longint limit = env.now + 3000;
  int way;
  while (!env.arrays.llc_dirty(line) && env.now < limit) @(posedge env.vif.clk);
  // The tag can be written ahead of the data beats
  env.cycles(50);
  way = env.arrays.llt_way(line);
  expect_that(env.arrays.llc_dirty(line), $sformatf(
              "%s: line %h %s after the failed write",
              what,
              line,
              way < 0 ? "not in the LLC" : "clean in the LLC"
              ));
  if (!newer)
    expect_that(env.arrays.llc_poison(line) == 8'hff, $sformatf(
                "%s: line %h restored with poison %b", what, line, env.arrays.llc_poison(line)));
  else
    expect_that(
        env.arrays.llc_poison(line) == 8'h00, $sformatf(
        "%s: newer line %h put into the LLC with poison %b", what, line, env.arrays.llc_poison(line)
        ));
endtask

task wait_berr_of(line_t line, int count, string what);
  longint limit = env.now + 5000;
  while ((!env.mem.berr_count.exists(
      line
  ) || env.mem.berr_count[line] < count) && env.now < limit)
    @(posedge env.vif.clk);
  expect_that(env.mem.berr_count.exists(line) && env.mem.berr_count[line] >= count, $sformatf(
              "%s: no B error for line %h", what, line));
endtask

// A read of the line after the failed write, poisoned, or newest and unpoisoned when a
// newer copy came home. With kept set, a core that kept its clean copy through the recall
// is still listed, so until the restore a read can be forwarded its data.
task check_failed_read(vh_tb_txn t, bit newer, ldata_t newest, string what, bit kept = 0);
  bit bad = 0;
  if (t.declined) return;
  for (int c = 0; c < 8; c++)
    if (!t.psn[c] && !(kept && t.data[c*64+:64] == newest[c*64+:64])) bad = 1;
  if (newer)
    expect_that(t.psn == 8'h00 && t.data == newest, $sformatf(
                "%s of line %h: poison %b and %s data, expected the owner's newer line",
                what,
                t.line,
                t.psn,
                t.data == newest ? "the newer" : "other"
                ));
  else
    expect_that(!bad, $sformatf(
                "%s of line %h has poison %b%s",
                what,
                t.line,
                t.psn,
                kept ? " and data other than the kept copy in an unpoisoned chunk" : ""
                ));
  if (t.opc != VH_REQ_RD_NOSNP)
    expect_that(t.resp != VH_ST_UC, $sformatf(
                "%s of line %h granted UC beside the failed write", what, t.line));
endtask

// A reader gives up what it got: a dirty copy is written back, a clean one dropped
task release_line(int n, line_t line);
  while (nd[n].busy(line)) @(posedge env.vif.clk);
  if (is_dirty(nd[n].state(line))) writeback(n, line, WB_DIRTY);
  else if (nd[n].state(line) != VH_ST_I) nd[n].silent_drop(line);
endtask

// CleanShared with a failing write
// ---------------------------------------------------------------------------

// Core owner holds line x dirty. I/O node io sends CleanShared, the owner keeps the line UC
// and the memory write of its data fails. The owner then takes the recall as given by how.
// Core reader reads the line at the time given by when, and core reader + 1 and node io read
// it at the end. Every read must see the line poisoned, or the owner's newer line when it
// wrote it, and the restore must put that into the LLC dirty.
task cs_case(line_t x, int owner, int io, int reader, owner_e how, read_at_e when, bit late_b);
  string what = $sformatf(
      "CleanShared of line %h, owner %0d %s, read %s", x, owner, owner_name(how), read_at_name(when)
  );
  bit newer = how == OW_WRITE || how == OW_WRITE_EVICT;
  bit hold = how != OW_WRITE;
  int recalls = nd[owner].snp_seen[VH_SNP_UNIQUE];
  ldata_t d = nd[owner].lines[x].data;
  snp_t s;
  vh_tb_txn t;
  vh_tb_txn r;
  vh_tb_txn w;
  if (late_b) what = {what, ", B after the timeout"};

  if (!newer) env.chk.home_begin(x);
  t = nd[io].clean_shared(x);
  t.expect_err = 1;
  wait_state(owner, x, VH_ST_UC, what);
  if (newer) begin
    nd[owner].write_local(x);
    d = nd[owner].lines[x].data;
  end
  if (hold) hold_snoops(owner);
  if (when == RD_BEFORE) begin
    r = nd[reader].read_shared(x);
    r.allow_ud = 1;
  end

  // The recall, held until the owner acts
  if (hold) begin
    wait_snoop_held(owner, s);
    expect_that(
        s.opc == VH_SNP_UNIQUE && s.line == x, $sformatf(
        "%s: owner got snoop %0d for line %h, expected the recall SnpUnique", what, s.opc, s.line));
    case (how)
      OW_LATE: env.cycles(200);
      OW_STRAY, OW_STRAY_LONG: begin
        env.wait_done(t);
        // Listed as a sharer only once the timeout ends the recall
        nd[owner].set_line_state(x, VH_ST_SC);
        if (how == OW_STRAY_LONG) begin
          if (when == RD_AT_COMP) begin
            r = nd[reader].read_shared(x);
            r.allow_ud = 1;
          end
          env.cycles(300);
        end
      end
      OW_KEEP: nd[owner].keep_next = 1;
      OW_EVICT: begin
        w = nd[owner].evict_line(x, env.rng.chance(50) ? WB_CLEAN : WB_EVICT);
        env.cycles(20);
      end
      OW_WRITE_EVICT: begin
        w = nd[owner].evict_line(x, WB_DIRTY);
        env.cycles(20);
      end
      default: ;
    endcase
    free_snoops(owner);
  end

  env.wait_done(t);
  expect_that(t.err == VH_ERR_DERR, $sformatf("%s: Comp err %0d, expected DERR", what, t.err));
  if (when == RD_AT_COMP && r == null) begin
    env.cycles(env.rng.range(0, 8));
    r = nd[reader].read_shared(x);
    r.allow_ud = 1;
  end
  if (w != null) env.wait_done(w);
  wait_berr_of(x, 1, what);
  if (r != null) begin
    env.wait_done(r);
    check_failed_read(r, newer, d, {what, ", ReadShared"}, how == OW_KEEP);
  end
  env.cycles(300);
  expect_that(nd[owner].snp_seen[VH_SNP_UNIQUE] == recalls + 1, $sformatf(
              "%s: owner saw %0d SnpUnique, expected the one recall",
              what,
              nd[owner].snp_seen[VH_SNP_UNIQUE] - recalls
              ));
  if (how == OW_KEEP)
    expect_that(nd[owner].state(x) == VH_ST_SC, $sformatf(
                "%s: owner holds line %h %s", what, x, st_name(nd[owner].state(x))));
  else
    expect_that(nd[owner].state(x) == VH_ST_I, $sformatf(
                "%s: owner holds line %h %s after the recall", what, x, st_name(nd[owner].state(x))
                ));

  // A held read granted UC takes the line as UD, otherwise the LLC holds it
  if (r != null && r.resp == VH_ST_UD && !newer)
    expect_that(env.arrays.llt_way(x) < 0, $sformatf(
                "%s: line %h put back into the LLC beside the UD reader", what, x));
  else wait_restored(x, what, newer);

  r = nd[reader+1].read_shared(x);
  r.allow_ud = 1;
  env.wait_done(r);
  check_failed_read(r, newer, d, {what, ", later ReadShared"});
  r = nd[io].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(r);
  check_failed_read(r, newer, d, {what, ", later ReadNoSnp"});
  if (!newer) env.chk.home_end(x, d, 8'hff, t.t_issue);

  release_line(owner, x);
  release_line(reader, x);
  release_line(reader + 1, x);
  $display("%s: done at cycle %0d", what, env.now);
  cases_done++;
endtask

// Victim write with a held read
// ---------------------------------------------------------------------------

// Sixteen dirty lines fill an LLC set, and core pusher writes back a seventeenth, whose fill
// pushes one of them out, and the write of that victim fails. Returns the victim, which the
// checker then takes as poisoned.
task push_victim(int set, int tag, int pusher, output line_t v);
  line_t  l = env.line_at(set, tag + VH_WAY_N);
  longint limit;
  v = l;
  for (int k = 0; k <= VH_WAY_N; k++) env.mem.berr[env.line_at(set, tag+k)] = 1;
  own_dirty(pusher, l);
  writeback(pusher, l, WB_DIRTY);
  limit = env.now + 2000;
  while (v == l && env.now < limit) begin
    @(posedge env.vif.clk);
    for (int k = 0; k < VH_WAY_N; k++)
    if (env.arrays.llt_way(env.line_at(set, tag + k)) < 0) v = env.line_at(set, tag + k);
  end
  expect_that(v != l, $sformatf("no victim left LLC set %0d", set));
  // Only the victim fails, so that the restore and later writebacks push out good writes
  for (int k = 0; k <= VH_WAY_N; k++)
    if (env.line_at(set, tag + k) != v) env.mem.berr.delete(env.line_at(set, tag + k));
  env.chk.home_end(v, env.chk.current(v), 8'hff, env.now);
endtask

function vh_tb_txn held_read(int n, int io, line_t v, held_e kind);
  vh_tb_txn t;
  case (kind)
    HR_SHARED: t = nd[n].read_shared(v);
    HR_UNIQUE: t = nd[n].read_unique(v);
    HR_EXCL_LOAD: t = nd[n].request(VH_REQ_EXCL_LOAD, addr_of(v), VH_SIZE_LINE);
    HR_PREFETCH: t = nd[n].prefetch(v);
    default: t = nd[io].read_nosnp(addr_of(v), VH_SIZE_LINE);
  endcase
  t.allow_ud = 1;
  return t;
endfunction

// A held read of a victim line sent early cycles before its failed write's B response.
// Alone on the line, a read that would be granted UC becomes the dirty owner with UD, and
// the LLC is left alone. A ReadNoSnp leaves the line to the restore. Later reads see
// poison either way.
task victim_case(int set, int tag, int pusher, int reader, int io, held_e kind, int early,
                 int during);
  line_t v;
  string what;
  bit owned;
  vh_tb_txn t;
  vh_tb_txn r;
  longint limit;
  push_victim(set, tag, pusher, v);
  what = $sformatf("%s of victim line %h %0d cycles before the B error", held_name(kind), v, early);
  limit = env.now + 2000;
  while (b_due(v) < 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(b_due(v) > env.now + early, $sformatf(
              "%s: B error due at %0d, now %0d", what, b_due(v), env.now));
  while (env.now < b_due(v) - early) @(posedge env.vif.clk);
  t = held_read(reader, io, v, kind);

  // A second core reads while the restore may run
  wait_berr_of(v, 1, what);
  env.cycles(during);
  r = nd[reader+2].read_shared(v);
  r.allow_ud = 1;
  env.wait_done(t);
  env.wait_done(r);
  expect_that(t.psn == 8'hff || t.declined, $sformatf("%s: poison %b", what, t.psn));
  if (!t.declined && kind != HR_NOSNP) expect_grant(t, VH_ST_UD, what);
  if (!t.declined && kind == HR_NOSNP) expect_grant(t, VH_ST_I, what);
  check_failed_read(r, 0, '0, $sformatf("%s, ReadShared %0d cycles after the B error", what, during
                    ));

  // The LLC holds the line unless a held read took it
  env.cycles(300);
  owned = is_dirty(nd[reader].state(v)) || is_dirty(nd[reader+2].state(v));
  if (owned)
    expect_that(env.arrays.llt_way(v) < 0, $sformatf(
                "%s: line %h put back into the LLC beside a dirty reader", what, v));
  else wait_restored(v, what);

  read_poisoned(reader + 1, v, 0, {what, ", later ReadShared"}, r);
  read_poisoned(io, v, 1, {what, ", later ReadNoSnp"}, r);
  release_line(reader, v);
  release_line(reader + 1, v);
  release_line(reader + 2, v);
  cases_done++;
endtask

// Directed tests
// ---------------------------------------------------------------------------

// One CleanShared round per owner behavior, each on its own line. The seed picks when a
// second core reads the line (seed modulo 3) and whether the B error comes before the
// tracker timeout of 385 to 512 cycles (seeds 1 to 3) or long after it (seeds 4 to 6). Odd
// seeds answer SLVERR and even seeds DECERR.
task t_berr_clean_shared_owner();
  int seed = 1;
  read_at_e when;
  bit late_b;
  void'($value$plusargs("seed=%d", seed));
  when   = read_at_e'(seed % 3);
  late_b = seed > 3;
  start();
  env.chk.llc_holder = 1;
  set_timeout(128, 4);
  env.mem.berr_once  = 1;
  env.mem.berr_code  = (seed % 2) ? 2'b10 : 2'b11;
  env.mem.wr_lat_min = late_b ? 900 : 150;
  env.mem.wr_lat_max = env.mem.wr_lat_min;
  for (int k = 0; k < OW_N; k++) begin
    line_t x = env.line_at(620 + k, 40);
    own_dirty(8, x);
    env.mem.berr[x] = 1;
    cs_case(x, 8, 32 + k % 8, 9, owner_e'(k), when, late_b);
    settle();
  end
  expect_count(VH_EV_AXI_BERR, OW_N, "CleanShared writes with a B error");
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// A read of every kind held behind a failed victim write, sent from 5 to 244 cycles before
// the B error, and a ReadShared of another core sent from 0 to 20 cycles after it, while the
// restore may run. Odd seeds answer SLVERR and even seeds DECERR.
task t_berr_held_read_kinds();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  start();
  env.chk.llc_holder = 1;
  env.mem.berr_once  = 1;
  env.mem.berr_code  = (seed % 2) ? 2'b10 : 2'b11;
  env.mem.wr_lat_min = 300;
  env.mem.wr_lat_max = 300;
  for (int k = 0; k < 2 * HR_N; k++) begin
    int set = 640 + k;
    fill_llc_set(set, 30);
    victim_case(set, 30, 20, 21 + k % 4, 32 + k % 8, held_e'(k % HR_N),
                (k < HR_N) ? 5 + 4 * k : 100 + 16 * k, 4 * (k % 6));
    settle();
  end
  expect_count(VH_EV_AXI_BERR, 2 * HR_N, "victim writes with a B error");
  restore_memory_latency();
  env.finish();
endtask

// Several failing lines at once: in every round two to four CleanShareds, each with its own
// owner behavior and read time, and on half the rounds a victim write with a held read, all
// with one write latency, so that their B errors come close together. The round draws the
// latency, below or above the tracker timeout, and SLVERR or DECERR.
task t_berr_lines_random();
  int rounds = 6;
  start();
  env.chk.llc_holder = 1;
  env.watchdog = env.watchdog + 200000;
  set_timeout(128, 4);
  env.mem.berr_once = 1;
  for (int round = 0; round < rounds; round++) begin
    int cases = env.rng.range(2, 4);
    bit victim = env.rng.chance(50);
    bit late_b = env.rng.chance(30);
    int base = 500 + 8 * round;
    int started;
    int early;
    int during;
    held_e kind;
    line_t xs[$];
    owner_e hows[$];
    read_at_e whens[$];

    env.mem.berr_code  = env.rng.chance(50) ? 2'b10 : 2'b11;
    env.mem.wr_lat_min = late_b ? 900 : env.rng.range(100, 300);
    env.mem.wr_lat_max = env.mem.wr_lat_min;
    for (int i = 0; i < cases; i++) begin
      xs.push_back(env.line_at(base + i, 40));
      hows.push_back(owner_e'(env.rng.range(0, OW_N - 1)));
      whens.push_back(read_at_e'(env.rng.range(0, RD_N - 1)));
      own_dirty(8 + 3 * i, xs[i]);
      env.mem.berr[xs[i]] = 1;
    end
    if (victim) fill_llc_set(base + 6, 30);
    settle();
    $display("berr_lines_random: round %0d, %0d CleanShareds, victim %0d, write latency %0d",
             round, cases, victim, env.mem.wr_lat_min);

    cases_done = 0;
    started = 0;
    for (int i = 0; i < cases; i++) begin
      fork
        automatic int c = i;
        automatic line_t x = xs[i];
        automatic owner_e how = hows[i];
        automatic read_at_e when = whens[i];
        cs_case(x, 8 + 3 * c, 32 + c, 9 + 3 * c, how, when, late_b);
      join_none
      started++;
    end
    if (victim) begin
      kind   = held_e'(env.rng.range(0, HR_N - 1));
      early  = env.rng.range(5, (env.mem.wr_lat_min > 360) ? 300 : env.mem.wr_lat_min - 60);
      during = env.rng.range(0, 20);
      fork
        victim_case(base + 6, 30, 20, 21, 36, kind, early, during);
      join_none
      started++;
    end
    while (cases_done < started) @(posedge env.vif.clk);
    settle();
  end
  restore_memory_latency();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

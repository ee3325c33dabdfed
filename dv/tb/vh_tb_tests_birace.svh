// Late back-invalidation answers around the data run while the set is busy, included in
// vh_tb_tests

typedef enum int {
  BIRACE_ALONE,
  BIRACE_SHARER,
  BIRACE_WBPEND
} birace_kind_e;

typedef struct {
  longint at;
  int ch;
  int node;
  bit [3:0] opc;
  bit [8:0] htid;
  line_t line;
} birace_flit_t;

// Snoops out, and SnpResps and SnpData in, as seen at the ports
birace_flit_t birace_seen[$];
bit birace_watching;
// Rounds that broke a rule, kept so that one run gives the whole figure
int birace_bad;
int birace_tick;
int birace_phase;
string birace_bad_list;

task birace_watch();
  snp_t s;
  rsp_t r;
  dat_t d;
  birace_flit_t f;
  while (birace_watching) begin
    @(negedge env.vif.clk);
    #2;
    if (!env.vif.rst_n) continue;
    f.at = env.now;
    if (env.vif.snp_out_valid) begin
      s = snp_unpack(env.vif.snp_out_flit);
      f.ch = CH_SNP;
      f.node = int'(s.tgt);
      f.opc = s.opc;
      f.htid = s.htid;
      f.line = s.line;
      birace_seen.push_back(f);
    end
    if (env.vif.rsp_in_valid) begin
      r = rsp_unpack(env.vif.rsp_in_flit);
      if (r.opc == VH_RSP_SNP_RESP) begin
        f.ch   = CH_RSP;
        f.node = int'(r.src);
        f.opc  = r.opc;
        f.htid = r.htid;
        f.line = '0;
        birace_seen.push_back(f);
      end
    end
    if (env.vif.dat_in_valid) begin
      d = dat_unpack(fbits_t'(env.vif.dat_in_flit));
      if (d.opc == VH_DAT_SNP_DATA) begin
        f.ch   = CH_DAT;
        f.node = int'(d.src);
        f.opc  = 4'(d.opc);
        f.htid = d.htid;
        f.line = '0;
        birace_seen.push_back(f);
      end
    end
  end
endtask

// Tracker snoops of line x to a node, every snoop but the back-invalidation
function int birace_snoops(int node, line_t x);
  int n = 0;
  foreach (birace_seen[i])
  if (birace_seen[i].ch == CH_SNP && birace_seen[i].node == node && birace_seen[i].line == x &&
      birace_seen[i].opc != VH_SNP_CLEAN_INVALID)
    n++;
  return n;
endfunction

// A SnpResp at the port can be counted a few cycles later than a beat that reaches the port
// with it, so an answer this close to the end of the data run may go either way
localparam int BIRACE_SLACK = 4;

// First SnpResp or SnpData beat of the node with the HTID, or -1
function longint birace_answer_at(int ch, int node, bit [8:0] htid);
  foreach (birace_seen[i])
  if (birace_seen[i].ch == ch && birace_seen[i].node == node && birace_seen[i].htid == htid)
    return birace_seen[i].at;
  return -1;
endfunction

// Last SnpResp or SnpData beat of the node with the HTID, or -1
function longint birace_last_at(int ch, int node, bit [8:0] htid);
  for (int i = birace_seen.size() - 1; i >= 0; i--)
  if (birace_seen[i].ch == ch && birace_seen[i].node == node && birace_seen[i].htid == htid)
    return birace_seen[i].at;
  return -1;
endfunction

// Cycle of the beat of the node with the HTID, or -1
function longint birace_beat_at(int node, bit [8:0] htid, int beat);
  int seen = 0;
  foreach (birace_seen[i])
  if (birace_seen[i].ch == CH_DAT && birace_seen[i].node == node && birace_seen[i].htid == htid)
  begin
    if (seen == beat) return birace_seen[i].at;
    seen++;
  end
  return -1;
endfunction

// Lines of the set other than x back-invalidated before the cut, which only a reinstall of x
// can have evicted here
function int birace_victims(int set, line_t x, longint cut, output longint first);
  bit seen[line_t];
  first = -1;
  foreach (birace_seen[i])
  if (birace_seen[i].ch == CH_SNP && birace_seen[i].opc == VH_SNP_CLEAN_INVALID &&
      birace_seen[i].at < cut && birace_seen[i].line != x &&
      env.arrays.set_of(
          birace_seen[i].line
      ) == set && !seen.exists(
          birace_seen[i].line
      )) begin
    seen[birace_seen[i].line] = 1;
    if (first < 0) first = birace_seen[i].at;
  end
  return seen.num();
endfunction

task birace_counts(output int counts[4]);
  read_count(VH_EV_BI_TIMEOUT, counts[0]);
  read_count(VH_EV_UNCONTAINED, counts[1]);
  read_count(VH_EV_RSP_STRAY, counts[2]);
  read_count(VH_EV_DAT_STRAY, counts[3]);
endtask

function void birace_judge(bit ok, string what);
  if (ok) return;
  birace_bad++;
  birace_bad_list = {birace_bad_list, "\n  ", what};
  $display("bi_race: FAIL %s", what);
endfunction

// I/O reads of lines of the set that no core holds. They take no SF way and snoop nobody,
// but keep passes of the set going through the directory pipeline.
task birace_stream(int set, longint stop_at);
  int k = 0;
  while (env.now < stop_at) begin
    int agent = 32 + k % 8;
    if (nd[agent].outstanding() < 2)
      void'(nd[agent].read_nosnp(addr_of(env.line_at(set, 200 + k % 48)), VH_SIZE_LINE));
    k++;
    @(posedge env.vif.clk);
  end
endtask

// Sixteen lines of one SF set written by the owner, and read by the sharers, so that the
// owner holds them SD and the sharers SC
task birace_fill_shared(int owner, int sharers[$], int set);
  vh_tb_txn ts[$];
  nd[owner].l2_ways = 1000;
  for (int w = 0; w < VH_WAY_N; w++) ts.push_back(nd[owner].read_unique(env.line_at(set, 20 + w)));
  env.wait_all(ts);
  for (int w = 0; w < VH_WAY_N; w++) nd[owner].write_local(env.line_at(set, 20 + w));
  foreach (sharers[k]) begin
    ts.delete();
    nd[sharers[k]].l2_ways = 1000;
    for (int w = 0; w < VH_WAY_N; w++)
    ts.push_back(nd[sharers[k]].read_shared(env.line_at(set, 20 + w)));
    env.wait_all(ts);
  end
  settle();
endtask

task birace_fill(int owner, int sharer, int set);
  int sharers[$];
  if (sharer >= 0) sharers.push_back(sharer);
  birace_fill_shared(owner, sharers, set);
endtask

// A miss of a 17th line back-invalidates one line of the set, and the cores in keep hold
// their SnpCleanInvalid back
task birace_evict(int set, int miss, int keep[$], output line_t x);
  vh_tb_txn t;
  bit waiting = 1;
  foreach (keep[i]) nd[keep[i]].lose_bi_next = 1;
  t = nd[miss].read_shared(env.line_at(set, 60));
  while (waiting) begin
    @(posedge env.vif.clk);
    waiting = 0;
    foreach (keep[i]) if (nd[keep[i]].lose_bi_next > 0) waiting = 1;
  end
  x = nd[keep[0]].lost_bi.line;
  foreach (keep[i])
    expect_that(nd[keep[i]].lost_bi.line == x, $sformatf(
                "cores %0d and %0d kept back-invalidations of different lines", keep[0], keep[i]));
  env.wait_done(t);
endtask

// Core o holds x SD and core s SC. Both keep the back-invalidation past its timeout, so the
// entry waits in its data run for o. Core o answers with its data 8 cycles after the timeout
// is counted, and s answers I without data at the given offset from it, but never before the
// count. The run takes an answer of s that comes before o's data completes it, and s is then
// neither a stray nor put back. An answer after the run is a stray, and s goes back into the
// SF, which evicts another line of the full set. Core r then takes x unique.
task birace_sharer_round(int round, int offset);
  int owner = round % 8;
  int sharer = 8 + round % 8;
  int miss = 16 + round % 8;
  int taker = 24 + round % 8;
  int set = 400 + round;
  int keep[$];
  int earlier[4];
  int later[4];
  int victims;
  int strays;
  longint victim_at;
  longint owner_at;
  longint sharer_at;
  longint close_at;
  longint answer_at;
  longint cut;
  line_t x;
  ldata_t d;
  vh_tb_txn t;
  bit in_run;
  bit after_run;
  bit after_victim;
  bit sharer_listed;
  bit owner_listed;
  string what;

  birace_fill(owner, sharer, set);
  birace_counts(earlier);
  pay_align();
  env.cycles(birace_phase);
  birace_seen.delete();
  keep.push_back(owner);
  keep.push_back(sharer);
  birace_evict(set, miss, keep, x);
  d = nd[owner].lines[x].data;
  wait_bi_timeout_after(earlier[0], 2000, "back-invalidation kept by its owner and sharer");

  answer_at = env.now + 8;
  if (offset < -7) offset = -7;
  fork
    birace_stream(set, answer_at + (offset > 0 ? offset : 0) + 80);
  join_none
  if (offset < 0) begin
    pay_wait_until(answer_at + offset);
    nd[sharer].serve_snoop(nd[sharer].lost_bi);
  end
  pay_wait_until(answer_at);
  nd[owner].serve_snoop(nd[owner].lost_bi);
  if (offset >= 0) begin
    pay_wait_until(answer_at + offset);
    nd[sharer].serve_snoop(nd[sharer].lost_bi);
  end
  pay_wait_until(answer_at + (offset > 0 ? offset : 0) + 80);
  settle();
  birace_counts(later);

  cut = env.now;
  t   = nd[taker].read_unique(x);
  env.wait_done(t);
  settle();

  owner_at = birace_answer_at(CH_RSP, owner, nd[owner].lost_bi.htid);
  sharer_at = birace_answer_at(CH_RSP, sharer, nd[sharer].lost_bi.htid);
  close_at = birace_last_at(CH_DAT, owner, nd[owner].lost_bi.htid);
  victims = birace_victims(set, x, cut, victim_at);
  strays = later[2] - earlier[2];
  in_run = close_at >= 0 && sharer_at >= 0 && sharer_at < close_at - BIRACE_SLACK;
  after_run = close_at >= 0 && sharer_at > close_at + BIRACE_SLACK;
  after_victim = victim_at >= 0 && sharer_at > victim_at;
  sharer_listed = birace_snoops(sharer, x) > 0;
  owner_listed = birace_snoops(owner, x) > 0;
  what = $sformatf(
      "sharer offset %0d, round %0d (line %h, owner %0d, sharer %0d): sharer SnpResp %0d cycles after the owner's data",
      offset,
      round,
      x,
      owner,
      sharer,
      sharer_at - close_at
  );
  $display(
      "bi_race: %s, %0d reinstall victims%s, sharer %s, owner %s, %0d SnpResp strays, data %s (cycle %0d)",
      what, victims, victim_at >= 0 ? $sformatf(" (first %0d after the sharer)",
                                                victim_at - sharer_at) : "",
      sharer_listed ? "snooped" : "not snooped", owner_listed ? "snooped" : "not snooped", strays,
      t.psn == 0 && t.data == d ? "the owner's" : "other", env.now);

  birace_judge(owner_at >= 0 && sharer_at >= 0 && close_at >= 0, {
               what, ": an answer never reached the port"});
  birace_judge(!in_run || !sharer_listed, {
               what, ": the sharer answered in the data run and was put back into the SF"});
  birace_judge(!after_run || strays == 1, {
               what, ": the sharer answered after the data run and was not counted RSP_STRAY"});
  birace_judge(!(after_run || after_victim) || sharer_listed, {
               what, ": the sharer answered after the data run and was left out of the SF"});
  birace_judge(strays <= 1 && (!sharer_listed || strays == 1), $sformatf(
               "%s: RSP_STRAY moved by %0d and the sharer was %s",
               what,
               strays,
               sharer_listed ? "put back" : "left out of the SF"
               ));
  birace_judge(!owner_listed, {what, ": the owner answered in the data run and was put back"});
  birace_judge(victims == (sharer_listed || owner_listed ? 1 : 0), $sformatf(
               "%s: %0d victims for a reinstall of %s",
               what,
               victims,
               sharer_listed || owner_listed ? "one core" : "nobody"
               ));
  birace_judge(t.psn == 0 && t.data == d, $sformatf(
               "%s: ReadUnique got poison %b and %s",
               what,
               t.psn,
               t.data == d ? "the owner's data" : "data other than the owner's"
               ));
  birace_judge(later[0] == earlier[0] + 1 && later[1] == earlier[1] && later[3] == earlier[3],
               $sformatf(
               "%s: BI_TIMEOUT, UNCONTAINED and DAT_STRAY moved by %0d, %0d and %0d, expected 1, 0 and 0",
               what,
               later[0] - earlier[0],
               later[1] - earlier[1],
               later[3] - earlier[3]
               ));
endtask

// The owner alone (BIRACE_ALONE), beside a sharer that answers only after the check
// (BIRACE_SHARER), or with a WriteBackDirty of x sent while it keeps the snoop (BIRACE_WBPEND),
// answers the back-invalidation the given delay after its SnpCleanInvalid. Near the end of
// the data run its SnpResp and beats can each fall on either side of the close. A beat taken
// is the owner's data and a late one a stray that leaves its half poisoned, and a SnpResp
// taken keeps the owner out of the SF while a stray one puts it back. A ReadShared reads the
// line, and a ReadUnique of the miss core then snoops every core still listed.
task birace_end_round(birace_kind_e kind, int round, int delay, output bit closed);
  int owner = round % 8;
  int sharer = kind == BIRACE_SHARER ? 8 + round % 8 : -1;
  int miss = 16 + round % 8;
  int taker = 24 + round % 8;
  int set = 500 + 100 * int'(kind) + round % 100;
  int keep[$];
  int earlier[4];
  int later[4];
  int unlisted;
  int owner_rsp;
  int owner_dat;
  int sharer_rsp;
  int victims;
  int poisoned = 0;
  int expect_victims;
  int wbpend;
  longint victim_at;
  longint answer_at;
  longint cut;
  line_t x;
  ldata_t d;
  vh_tb_txn t;
  vh_tb_txn wb;
  vh_tb_txn probe;
  bit beats_ok = 1;
  bit owner_listed;
  bit wb_first;
  string what;

  birace_fill(owner, sharer, set);
  birace_counts(earlier);
  read_count(VH_EV_WB_UNLISTED, unlisted);
  pay_align();
  env.cycles(birace_phase);
  birace_seen.delete();
  keep.push_back(owner);
  if (sharer >= 0) keep.push_back(sharer);
  birace_evict(set, miss, keep, x);
  d = nd[owner].lines[x].data;
  if (kind == BIRACE_WBPEND) wb = nd[owner].evict_line(x, WB_DIRTY);

  answer_at = nd[owner].lost_bi_at + delay;
  pay_wait_until(answer_at - 40);
  fork
    birace_stream(set, answer_at + 100);
  join_none
  pay_wait_until(answer_at);
  wbpend   = nd[owner].wbpend_sent;
  wb_first = kind == BIRACE_WBPEND && wb.done;
  nd[owner].serve_snoop(nd[owner].lost_bi);
  pay_wait_until(answer_at + 100);
  if (kind == BIRACE_WBPEND) env.wait_done(wb);
  settle();
  birace_counts(later);
  // The sharer answers only after the probe, so every stray until then is the owner's
  owner_rsp = later[2] - earlier[2];
  owner_dat = later[3] - earlier[3];

  cut = env.now;
  env.chk.home_begin(x);
  t = nd[taker].read_shared(x);
  env.wait_done(t);
  env.chk.home_end(x, t.data, t.psn, t.t_issue);
  settle();
  probe = nd[miss].read_unique(x);
  env.wait_done(probe);
  settle();
  if (sharer >= 0) begin
    nd[sharer].serve_snoop(nd[sharer].lost_bi);
    settle();
    read_count(VH_EV_RSP_STRAY, sharer_rsp);
    sharer_rsp -= later[2];
  end

  closed = later[1] != earlier[1];
  for (int b = 0; b < 2; b++)
    if (t.psn[b*4+:4] == 4'hf) poisoned++;
    else if (t.psn[b*4+:4] != 0 || t.data[b*256+:256] != d[b*256+:256]) beats_ok = 0;
  victims = birace_victims(set, x, cut, victim_at);
  owner_listed = birace_snoops(owner, x) > 0;
  expect_victims = owner_rsp > 0 || sharer >= 0 ? 1 : 0;
  what = $sformatf(
      "%s, owner answer %0d cycles after its snoop, round %0d (line %h, owner %0d)",
      kind == BIRACE_ALONE ? "owner alone" :
                   kind == BIRACE_SHARER ? "owner beside a silent sharer" :
                   "owner writing the line back",
      delay,
      round,
      x,
      owner
  );
  $display(
      "bi_race: %s, %s, SnpResp %s, %0d beats strays, %0d reinstall victims, owner %s, ReadShared poison %b (cycle %0d)",
      what, closed ? "closed" : "taken", owner_rsp > 0 ? "a stray" : "taken", owner_dat, victims,
      owner_listed ? "snooped" : "not snooped", t.psn, env.now);

  birace_judge(kind != BIRACE_WBPEND || wb_first || nd[owner].wbpend_sent == wbpend + 1, {
               what, ": the owner answered without wbpend"});
  // A writeback that goes ahead once the reinstall has put its writer back brings the owner's
  // line after the poisoned fill, and the answer then finds no copy and sends no data
  if (wb_first)
    birace_judge(t.psn == 0 && t.data == d && later[1] - earlier[1] == 1 && owner_dat == 0,
                 $sformatf(
                 "%s: writeback before the answer, then ReadShared poison %b and %s, UNCONTAINED moved by %0d and %0d DAT_STRAY",
                 what,
                 t.psn,
                 t.data == d ? "the owner's data" : "other data",
                 later[1] - earlier[1],
                 owner_dat
                 ));
  else begin
    birace_judge(beats_ok && owner_dat == poisoned, $sformatf(
                 "%s: ReadShared got poison %b with %s in its whole halves, and %0d DAT_STRAY",
                 what,
                 t.psn,
                 beats_ok ? "the owner's data" : "other data",
                 owner_dat
                 ));
    birace_judge(later[1] - earlier[1] == (poisoned > 0 ? 1 : 0), $sformatf(
                 "%s: UNCONTAINED moved by %0d with %0d poisoned halves",
                 what,
                 later[1] - earlier[1],
                 poisoned
                 ));
  end
  birace_judge(later[0] == earlier[0] + 1, $sformatf(
               "%s: BI_TIMEOUT moved by %0d, expected 1", what, later[0] - earlier[0]));
  birace_judge(owner_rsp <= 1, $sformatf("%s: RSP_STRAY moved by %0d", what, owner_rsp));
  // An owner put back as owner gets the ReadShared's SnpSharedFwd, and one put back as a
  // sharer, because its data came home, the ReadUnique's SnpUnique. A writeback takes its
  // writer out of the SF whether the reinstall put it back or not.
  if (kind != BIRACE_WBPEND)
    birace_judge(owner_listed == (owner_rsp > 0), {
                 what,
                 owner_rsp > 0 ? ": the owner's SnpResp was a stray and the owner was not put back" :
                     ": the owner's SnpResp was taken and the owner was put back"
                 });
  birace_judge(victims == expect_victims, $sformatf(
               "%s: %0d victims for a reinstall, expected %0d", what, victims, expect_victims));
  if (sharer >= 0) begin
    birace_judge(
        sharer_rsp == 1, $sformatf(
        "%s: RSP_STRAY moved by %0d for the sharer's answer after the ReadShared", what, sharer_rsp
        ));
  end
  if (kind == BIRACE_WBPEND) begin
    read_count(VH_EV_WB_UNLISTED, later[0]);
    birace_judge(later[0] == unlisted, $sformatf(
                 "%s: WB_UNLISTED moved by %0d after a wbpend answer", what, later[0] - unlisted));
  end
endtask

// The phase moves the miss against the prescaler, which sets where in the monitor's window
// the job's timeout fires
task birace_start();
  birace_tick  = 64;
  birace_phase = 0;
  void'($value$plusargs("tick=%d", birace_tick));
  void'($value$plusargs("phase=%d", birace_phase));
  pay_start(birace_tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd4);
  birace_bad = 0;
  birace_bad_list = "";
  birace_watching = 1;
  fork
    birace_watch();
  join_none
endtask

// No node owes anything once the rounds are over, so none may be fenced a fence limit later
task birace_finish(string name);
  int timeouts;
  env.cycles(fence_earliest(FENCE_FLOOR) + 2 * FENCE_TICK);
  expect_none_fenced({name, ", a fence limit after the last round"});
  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  expect_that(timeouts == 0, $sformatf("%s: %0d tracker timeouts", name, timeouts));
  expect_that(birace_bad == 0, $sformatf(
              "%s: %0d rounds broke a rule:%s", name, birace_bad, birace_bad_list));
  birace_watching = 0;
  pay_finish();
endtask

task t_bi_race_sharer_run();
  int low = -7;
  int high = 24;
  int round = 0;
  void'($value$plusargs("from=%d", low));
  void'($value$plusargs("to=%d", high));
  birace_start();
  for (int offset = low; offset <= high; offset++) birace_sharer_round(round++, offset);
  birace_finish("bi_race_sharer_run");
endtask

// A search finds the shortest delay that the data run closes, and the sweep runs from 8 below
// it to 24 above it, past the reinstall
task t_bi_race_end(birace_kind_e kind, string name);
  int low;
  int high;
  int round = 0;
  int below = 8;
  int above = 24;
  int taken = 0;
  int closed_count = 0;
  bit closed;
  void'($value$plusargs("below=%d", below));
  void'($value$plusargs("above=%d", above));
  birace_start();
  low  = 4 * birace_tick + 44;
  high = 10 * birace_tick;
  birace_end_round(kind, round++, low, closed);
  expect_that(!closed, $sformatf("%s: the data run closed before %0d cycles", name, low));
  birace_end_round(kind, round++, high, closed);
  expect_that(closed, $sformatf("%s: the data run still open at %0d cycles", name, high));
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    birace_end_round(kind, round++, middle, closed);
    if (closed) high = middle;
    else low = middle;
  end
  for (int delay = high - below; delay <= high + above; delay++) begin
    birace_end_round(kind, round++, delay, closed);
    if (closed) closed_count++;
    else taken++;
  end
  $display("bi_race: %s, data run closes from %0d cycles, %0d rounds taken and %0d closed", name,
           high, taken, closed_count);
  birace_finish(name);
endtask

// Core o holds x SD beside cores s and u in SC, and all three keep the back-invalidation past
// its timeout. In the data run s answers the delay less the spread after o's snoop, o the
// delay with its data, and u the delay plus the spread, all with I. A ReadUnique of the miss
// core then snoops every core still listed. The run closes after every beat of o that it took
// and no later than the first one it missed, which is when o's data completes it. The close
// on the run's own timer moves by a few cycles from round to round, so only these bounds are
// used. An answer more than the slack before the close must have been taken and one more than
// the slack after it must be a stray. Whichever way an answer goes, it goes as a whole, so the
// RSP_STRAY count equals the number of cores put back, and a reinstall of nobody evicts
// nothing.
task birace_spread_round(int round, int delay, int spread, output bit closed);
  int owner = round % 8;
  int miss = 16 + round % 8;
  int set = 800 + round % 200;
  int cores[3];
  int offsets[3];
  int sharers[$];
  int keep[$];
  int earlier[4];
  int later[4];
  int strays;
  int listed = 0;
  int poisoned = 0;
  int victims;
  longint victim_at;
  longint base;
  longint taken_until = -1;
  longint missed_from = -1;
  longint close_lo;
  longint close_hi;
  longint cut;
  line_t x;
  ldata_t d;
  vh_tb_txn t;
  bit beats_ok = 1;
  string what;
  string answers;

  cores   = '{8 + round % 8, owner, 24 + round % 8};
  offsets = '{-spread, 0, spread};
  sharers.push_back(cores[0]);
  sharers.push_back(cores[2]);
  birace_fill_shared(owner, sharers, set);
  birace_counts(earlier);
  pay_align();
  env.cycles(birace_phase);
  birace_seen.delete();
  foreach (cores[k]) keep.push_back(cores[k]);
  birace_evict(set, miss, keep, x);
  d = nd[owner].lines[x].data;
  base = nd[owner].lost_bi_at;

  pay_wait_until(base + delay - spread - 40);
  fork
    birace_stream(set, base + delay + spread + 100);
  join_none
  for (int k = 0; k < 3; k++) begin
    pay_wait_until(base + delay + offsets[k]);
    nd[cores[k]].serve_snoop(nd[cores[k]].lost_bi);
  end
  pay_wait_until(base + delay + spread + 100);
  settle();
  birace_counts(later);

  cut = env.now;
  env.chk.home_begin(x);
  t = nd[miss].read_unique(x);
  env.wait_done(t);
  env.chk.home_end(x, t.data, t.psn, t.t_issue);
  settle();

  // Beats that made the run and beats that missed it
  for (int b = 0; b < 2; b++) begin
    longint at = birace_beat_at(owner, nd[owner].lost_bi.htid, b);
    if (at >= 0) at -= base;
    if (t.psn[b*4+:4] == 4'hf) begin
      poisoned++;
      if (at >= 0 && (missed_from < 0 || at < missed_from)) missed_from = at;
    end else begin
      if (t.psn[b*4+:4] != 0 || t.data[b*256+:256] != d[b*256+:256]) beats_ok = 0;
      if (at > taken_until) taken_until = at;
    end
  end
  closed = later[1] != earlier[1];
  close_lo = taken_until;
  close_hi = poisoned == 0 ? taken_until : missed_from;

  strays = later[2] - earlier[2];
  victims = birace_victims(set, x, cut, victim_at);
  what = $sformatf(
      "delay %0d, spread %0d, round %0d (line %h, owner %0d, sharers %0d and %0d)",
      delay,
      spread,
      round,
      x,
      owner,
      cores[0],
      cores[2]
  );
  for (int k = 0; k < 3; k++) begin
    longint at = birace_answer_at(CH_RSP, cores[k], nd[cores[k]].lost_bi.htid);
    bit on_list = birace_snoops(cores[k], x) > 0;
    string who = $sformatf("%s core %0d", k == 1 ? "owner" : "sharer", cores[k]);
    if (on_list) listed++;
    answers = {
      answers, $sformatf(", %s at %0d %s", who, at - base, on_list ? "put back" : "left out")
    };
    birace_judge(at >= 0, $sformatf("%s: the SnpResp of %s never reached the port", what, who));
    if (at < 0) continue;
    at -= base;
    birace_judge(close_lo < 0 || at >= close_lo - BIRACE_SLACK || !on_list, $sformatf(
                 "%s: %s answered %0d cycles after its snoop, in the data run, and was put back",
                 what,
                 who,
                 at
                 ));
    birace_judge(close_hi < 0 || at <= close_hi + BIRACE_SLACK || on_list, $sformatf(
                 "%s: %s answered %0d cycles after its snoop, after the data run, and was left out of the SF",
                 what,
                 who,
                 at
                 ));
  end
  $display(
      "bi_race: %s, run closes %0d to %0d%s, %0d SnpResp and %0d beats strays, %0d reinstall victims (cycle %0d)",
      what, close_lo, close_hi, answers, strays, later[3] - earlier[3], victims, env.now);

  birace_judge(
      listed <= strays && strays <= 3, $sformatf(
      "%s: RSP_STRAY moved by %0d with %0d of the three cores put back", what, strays, listed));
  birace_judge(victims == (listed > 0 ? 1 : 0), $sformatf(
               "%s: %0d victims for a reinstall of %0d cores", what, victims, listed));
  birace_judge(beats_ok && later[3] - earlier[3] == poisoned, $sformatf(
               "%s: ReadUnique got poison %b with %s in its whole halves, and %0d DAT_STRAY",
               what,
               t.psn,
               beats_ok ? "the owner's data" : "other data",
               later[3] - earlier[3]
               ));
  birace_judge(later[0] == earlier[0] + 1 && later[1] - earlier[1] == (poisoned > 0 ? 1 : 0),
               $sformatf(
               "%s: BI_TIMEOUT and UNCONTAINED moved by %0d and %0d with %0d poisoned halves",
               what,
               later[0] - earlier[0],
               later[1] - earlier[1],
               poisoned
               ));
endtask

// A search finds a delay from which the run's own timer closes it before the owner's data,
// and the sweep then walks the delay from the first firing to past the close, in steps of 8
// through the run and one cycle at a time from 16 below that delay to 24 above it
task t_bi_race_spread();
  int spread = 6;
  int step = 8;
  int below = 16;
  int above = 24;
  int round = 0;
  int low;
  int high;
  int first;
  int taken = 0;
  int closed_count = 0;
  bit closed;
  void'($value$plusargs("spread=%d", spread));
  void'($value$plusargs("step=%d", step));
  birace_start();
  low   = 4 * birace_tick + 44 + spread;
  high  = 10 * birace_tick;
  first = low;
  birace_spread_round(round++, low, spread, closed);
  expect_that(!closed, $sformatf("bi_race_spread: the data run closed before %0d cycles", low));
  birace_spread_round(round++, high, spread, closed);
  expect_that(closed, $sformatf("bi_race_spread: the data run still open at %0d cycles", high));
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    birace_spread_round(round++, middle, spread, closed);
    if (closed) high = middle;
    else low = middle;
  end

  for (int delay = first; delay <= high + above; delay += (delay < high - below ? step : 1)) begin
    birace_spread_round(round++, delay, spread, closed);
    if (closed) closed_count++;
    else taken++;
  end
  $display(
      "bi_race: bi_race_spread, data run closes from about %0d cycles, %0d rounds taken and %0d closed",
      high, taken, closed_count);
  birace_finish("bi_race_spread");
endtask

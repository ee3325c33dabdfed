// Late answers swept across their timeout, included in vh_tb_tests

// Every round starts at the same prescaler phase and holds one answer back for a given delay,
// so the timeout falls at the same distance from the answer in every round. A search finds the
// shortest delay that the timeout closes, and the sweep then runs every delay from 12 below it
// to 24 above it. The node that answered late must never be fenced, because its late answer
// pays what it owes.

typedef enum int {
  PAY_WRITE,
  PAY_ATOMIC,
  PAY_SNP_DATA,
  PAY_SNP_RESP,
  PAY_OWNER_RESP,
  PAY_BI,
  PAY_BI_RUN,
  PAY_BI_DATA
} pay_kind_e;

localparam int PAY_BELOW = 12;
localparam int PAY_ABOVE = 24;

// Node that answers late in a round
function int pay_node(pay_kind_e kind, int round);
  int agents[7] = '{32, 34, 35, 36, 37, 38, 39};
  case (kind)
    PAY_WRITE, PAY_ATOMIC: return agents[round%7];
    PAY_BI, PAY_BI_RUN, PAY_BI_DATA: return round % 16;
    default: return 8 + round % 16;
  endcase
endfunction

function string pay_name(pay_kind_e kind);
  case (kind)
    PAY_WRITE: return "WriteNoSnpFull WrData";
    PAY_ATOMIC: return "atomic WrData";
    PAY_SNP_DATA: return "SnpData of a SnpOnce";
    PAY_SNP_RESP: return "SnpResp of a SnpUnique";
    PAY_OWNER_RESP: return "SnpResp of a clean owner";
    PAY_BI: return "back-invalidation SnpResp and SnpData";
    PAY_BI_RUN: return "SnpResp and SnpData at the end of a data run";
    default: return "back-invalidation SnpData after a timely SnpResp";
  endcase
endfunction

function ldata_t pay_random_line();
  ldata_t d;
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  return d;
endfunction

task pay_align();
  while (env.now % 64 != 0) @(posedge env.vif.clk);
endtask

task pay_wait_until(longint at);
  while (env.now < at) @(posedge env.vif.clk);
endtask

// Timeouts of the kind's wait, and stray SnpResps and DAT beats, as the slice counts them
task pay_counts(pay_kind_e kind, output int timeouts, output int strays);
  int rsp;
  int dat;
  case (kind)
    PAY_BI: read_count(VH_EV_BI_TIMEOUT, timeouts);
    PAY_BI_RUN: read_count(VH_EV_UNCONTAINED, timeouts);
    default: read_count(VH_EV_TRK_TIMEOUT, timeouts);
  endcase
  read_count(VH_EV_RSP_STRAY, rsp);
  read_count(VH_EV_DAT_STRAY, dat);
  strays = rsp + dat;
endtask

// Read-back through agent 33, which the checker then takes as the line's value
task pay_readback(line_t x, output vh_tb_txn rb);
  rb = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(rb);
  env.chk.home_end(x, rb.data, rb.psn, rb.t_issue);
endtask

task pay_write(int round, int delay, string what, output bit closed);
  int agent = pay_node(PAY_WRITE, round);
  line_t x = env.line_at(700 + round % 64, 110 + round / 64);
  ldata_t d = pay_random_line();
  vh_tb_txn t;
  vh_tb_txn rb;
  int t0;
  int t1;
  int s0;
  int s1;
  int dropped = 0;
  bit kept = 1;
  pay_counts(PAY_WRITE, t0, s0);
  pay_align();
  env.chk.home_begin(x);
  nd[agent].hold_wrdata_next = 1;
  t = nd[agent].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  while (nd[agent].held_wrdata.size() < 2) @(posedge env.vif.clk);
  pay_wait_until(env.now + delay);
  nd[agent].release_wrdata();
  env.wait_done(t);
  env.cycles(300);
  settle();
  pay_readback(x, rb);
  pay_counts(PAY_WRITE, t1, s1);
  closed = t1 != t0;

  // A timeout between the two beats keeps the first and poisons the second
  for (int b = 0; b < 2; b++)
    if (rb.psn[b*4+:4] == 4'hf) dropped++;
    else if (rb.psn[b*4+:4] != 0 || rb.data[b*256+:256] != d[b*256+:256]) kept = 0;
  if (!closed)
    expect_that(rb.psn == 0 && rb.data == d && s1 == s0, $sformatf(
                "%s: no TRK_TIMEOUT, yet the line reads poison %b and %0d beats were strays",
                what,
                rb.psn,
                s1 - s0
                ));
  else
    expect_that(dropped > 0 && kept && s1 - s0 == dropped, $sformatf(
                "%s: TRK_TIMEOUT logged, yet the line reads poison %b and %0d beats were strays",
                what,
                rb.psn,
                s1 - s0
                ));
endtask

task pay_atomic(int round, int delay, string what, output bit closed);
  int agent = pay_node(PAY_ATOMIC, round);
  line_t x = env.line_at(780 + round % 64, 110 + round / 64);
  ldata_t old = env.chk.current(x);
  lpsn_t old_psn = env.chk.current_psn(x);
  ldata_t sum = old;
  vh_tb_txn t;
  vh_tb_txn rb;
  int t0;
  int t1;
  int s0;
  int s1;
  sum[63:0] = old[63:0] + 64'd1;
  pay_counts(PAY_ATOMIC, t0, s0);
  pay_align();
  env.chk.home_begin(x);
  nd[agent].hold_wrdata_next = 1;
  t = nd[agent].atomic(VH_REQ_ATOM_ADD, addr_of(x), 3'd3, 64'd1, 64'd0);
  t.timeout_ok = 1;
  while (nd[agent].held_wrdata.size() < 1) @(posedge env.vif.clk);
  pay_wait_until(env.now + delay);
  nd[agent].release_wrdata();
  env.wait_done(t);
  env.cycles(300);
  settle();
  pay_readback(x, rb);
  pay_counts(PAY_ATOMIC, t1, s1);
  closed = t1 != t0;
  if (!closed)
    expect_that(t.psn == 0 && rb.psn == old_psn && rb.data == sum && s1 == s0, $sformatf(
                "%s: no TRK_TIMEOUT, yet CompData poison %b, the line %s and %0d beats were strays",
                what,
                t.psn,
                rb.data == sum ? "holds the sum" : "does not hold the sum",
                s1 - s0
                ));
  else
    expect_that(t.psn == 8'h0f && rb.psn == old_psn && rb.data == old && s1 - s0 == 1, $sformatf(
                "%s: TRK_TIMEOUT logged, yet CompData poison %b, the line %s and %0d beats were strays",
                what,
                t.psn,
                rb.data == old ? "unchanged" : "changed",
                s1 - s0
                ));
endtask

// Core o holds x in UD and answers the SnpOnce of a ReadNoSnp at once with dhome set, but its
// SnpData comes late
task pay_snp_data(int round, int delay, string what, output bit closed);
  int owner = pay_node(PAY_SNP_DATA, round);
  line_t x = env.line_at(860 + round % 64, 110 + round / 64);
  ldata_t d;
  vh_tb_txn t;
  int t0;
  int t1;
  int s0;
  int s1;
  own_dirty(owner, x);
  d = nd[owner].lines[x].data;
  settle();
  pay_counts(PAY_SNP_DATA, t0, s0);
  pay_align();
  nd[owner].hold_data_next = 1;
  t = nd[32].read_nosnp(addr_of(x), VH_SIZE_LINE);
  t.timeout_ok = 1;
  while (nd[owner].held_dat.size() < 2) @(posedge env.vif.clk);
  pay_wait_until(env.now + delay);
  nd[owner].release_data();
  env.wait_done(t);
  env.cycles(300);
  settle();
  pay_counts(PAY_SNP_DATA, t1, s1);
  closed = t1 != t0;
  if (!closed)
    expect_that(
        t.psn == 0 && t.data == d && s1 == s0, $sformatf(
        "%s: no TRK_TIMEOUT, yet CompData poison %b and %0d beats were strays", what, t.psn, s1 - s0
        ));
  else
    expect_that(t.psn == 8'hff && s1 - s0 == 2, $sformatf(
                "%s: TRK_TIMEOUT logged, yet CompData poison %b and %0d beats were strays",
                what,
                t.psn,
                s1 - s0
                ));
endtask

// Cores s and l share x, and an I/O agent writes the whole line. Core s answers its SnpUnique
// at once and core l late.
task pay_snp_resp(int round, int delay, string what, output bit closed);
  int late = pay_node(PAY_SNP_RESP, round);
  int sharer = 24 + round % 8;
  line_t x = env.line_at(940 + round % 64, 110 + round / 64);
  ldata_t d = pay_random_line();
  vh_tb_txn t;
  int t0;
  int t1;
  int s0;
  int s1;
  own_clean(sharer, x);
  read_expect(late, x, VH_ST_SC, sharer, "second reader of a clean line");
  settle();
  pay_counts(PAY_SNP_RESP, t0, s0);
  pay_align();
  nd[late].hold_rsp_next = 1;
  env.chk.home_begin(x);
  t = nd[34+round%6].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  while (nd[late].held_rsp.size() == 0) @(posedge env.vif.clk);
  pay_wait_until(env.now + delay);
  nd[late].release_rsp();
  env.wait_done(t);
  env.cycles(300);
  settle();
  env.chk.home_end(x, d, '0, t.t_issue);
  pay_counts(PAY_SNP_RESP, t1, s1);
  closed = t1 != t0;
  expect_that(s1 - s0 == int'(closed), $sformatf(
              "%s: TRK_TIMEOUT %s, and %0d SnpResps were strays",
              what,
              closed ? "logged" : "not logged",
              s1 - s0
              ));
endtask

// Core l holds x in UC and answers the SnpUnique of an I/O write late, with I and dhome clear.
// A silent owner counts as owing its data as well, and the late answer pays both.
task pay_owner_resp(int round, int delay, string what, output bit closed);
  int late = pay_node(PAY_OWNER_RESP, round);
  line_t x = env.line_at(640 + round % 48, 110 + round / 48);
  ldata_t d = pay_random_line();
  vh_tb_txn t;
  int t0;
  int t1;
  int s0;
  int s1;
  own_clean(late, x);
  settle();
  pay_counts(PAY_OWNER_RESP, t0, s0);
  pay_align();
  nd[late].hold_rsp_next = 1;
  env.chk.home_begin(x);
  t = nd[34+round%6].write_nosnp(addr_of(x), VH_SIZE_LINE, d, '1);
  while (nd[late].held_rsp.size() == 0) @(posedge env.vif.clk);
  pay_wait_until(env.now + delay);
  nd[late].release_rsp();
  env.wait_done(t);
  env.cycles(300);
  settle();
  env.chk.home_end(x, d, '0, t.t_issue);
  pay_counts(PAY_OWNER_RESP, t1, s1);
  closed = t1 != t0;
  expect_that(s1 - s0 == int'(closed), $sformatf(
              "%s: TRK_TIMEOUT %s, and %0d SnpResps were strays",
              what,
              closed ? "logged" : "not logged",
              s1 - s0
              ));
endtask

// Core c holds the 16 lines of a set in UD, and a read of a 17th line back-invalidates one of
// them. Core c answers with its data after the delay. For PAY_BI the answer falls in the job
// or in the entry's data run, and either way the line must read core c's data. For PAY_BI_RUN
// it falls in the data run or after it, when the line is filled with poison. For PAY_BI_DATA
// the SnpResp comes at once with dhome set and only the beats are late, across the end of the
// data run. A SnpResp taken in the job or the run leaves core c out of the SF, so no other line
// of the full set is evicted and the reads of the line do not snoop it. A stray one puts core
// c back, which evicts one other line, and a ReadUnique of another core then snoops it.
task pay_bi(pay_kind_e kind, int round, int delay, string what, output bit closed);
  int core = pay_node(kind, round);
  int set = 300 + round;
  line_t held[$];
  line_t x;
  ldata_t d;
  vh_tb_txn t;
  vh_tb_txn rb;
  int earlier[3];
  int later[3];
  int rsp;
  int dat;
  int poisoned = 0;
  int victims;
  int snoops;
  int evictions;
  longint bi_at;
  bit beats_ok = 1;
  bit listed;
  dat_t beat;
  fill_sf_set(core, set, 20, 1, held);
  read_count(kind == PAY_BI ? VH_EV_BI_TIMEOUT : VH_EV_UNCONTAINED, earlier[0]);
  read_count(VH_EV_RSP_STRAY, earlier[1]);
  read_count(VH_EV_DAT_STRAY, earlier[2]);
  pay_align();
  if (kind == PAY_BI_DATA) begin
    nd[core].hold_data_next = 1;
    t = nd[16+round%16].read_shared(env.line_at(set, 60));
    while (nd[core].held_dat.size() < 2) @(posedge env.vif.clk);
    x = nd[core].bi_seen[$].line;
    bi_at = nd[core].bi_seen_at[$];
    for (int b = 0; b < 2; b++) begin
      beat = dat_unpack(nd[core].held_dat[b]);
      d[b*256+:256] = beat.data;
    end
    pay_wait_until(env.now + delay);
    nd[core].release_data();
  end else begin
    nd[core].lose_bi_next = 1;
    t = nd[16+round%16].read_shared(env.line_at(set, 60));
    while (nd[core].lose_bi_next > 0) @(posedge env.vif.clk);
    x = nd[core].lost_bi.line;
    bi_at = nd[core].lost_bi_at;
    d = nd[core].lines[x].data;
    pay_wait_until(nd[core].lost_bi_at + delay);
    nd[core].serve_snoop(nd[core].lost_bi);
  end
  env.wait_done(t);
  env.cycles(600);
  settle();
  snoops = snoops_of(core);
  evictions = nd[core].bi_seen.size();
  env.chk.home_begin(x);
  pay_readback(x, rb);
  read_count(kind == PAY_BI ? VH_EV_BI_TIMEOUT : VH_EV_UNCONTAINED, later[0]);
  read_count(VH_EV_RSP_STRAY, later[1]);
  read_count(VH_EV_DAT_STRAY, later[2]);
  victims = bi_victims_since(set, x, bi_at);
  t = nd[16+(round+1)%16].read_unique(x);
  env.wait_done(t);
  settle();
  listed = snoops_since(core, x, snoops, evictions) > 0;
  closed = later[0] != earlier[0];
  rsp = later[1] - earlier[1];
  dat = later[2] - earlier[2];
  for (int b = 0; b < 2; b++)
    if (rb.psn[b*4+:4] == 4'hf) poisoned++;
    else if (rb.psn[b*4+:4] != 0 || rb.data[b*256+:256] != d[b*256+:256]) beats_ok = 0;

  // The SnpResp and the beats travel on two channels, so near the end of the job or of the
  // data run the SnpResp may fall on the other side of it than the beats
  // A beat that misses the end of the data run poisons its half, and the other half is taken
  if (!closed && kind != PAY_BI)
    expect_that(beats_ok && dat == poisoned && rsp == 0, $sformatf(
                "%s: UNCONTAINED not counted, yet the line reads poison %b, with %0d SnpResp and %0d beats strays",
                what,
                rb.psn,
                rsp,
                dat
                ));
  else if (!closed)
    expect_that(rb.psn == 0 && rb.data == d && rsp == 0 && dat == 0, $sformatf(
                "%s: %s not counted, yet the line reads poison %b and %s, with %0d SnpResp and %0d beats strays",
                what,
                kind == PAY_BI ? "BI_TIMEOUT" : "UNCONTAINED",
                rb.psn,
                rb.data == d ? "the core's data" : "other data",
                rsp,
                dat
                ));
  else if (kind == PAY_BI)
    expect_that(rb.psn == 0 && rb.data == d && rsp <= 1 && dat == 0, $sformatf(
                "%s: BI_TIMEOUT counted, yet the line reads poison %b and %s, with %0d SnpResp and %0d beats strays",
                what,
                rb.psn,
                rb.data == d ? "the core's data" : "other data",
                rsp,
                dat
                ));
  else
    expect_that(
        later[0] - earlier[0] == 1 && poisoned > 0 && beats_ok && dat == poisoned &&
        rsp <= (kind == PAY_BI_RUN ? 1 : 0),
        $sformatf(
        "%s: UNCONTAINED counted %0d, yet the line reads poison %b, with %0d SnpResp and %0d beats strays",
        what,
        later[0] - earlier[0],
        rb.psn,
        rsp,
        dat
        ));
  expect_that(listed == (rsp == 1) && victims == rsp, $sformatf(
              "%s: %0d SnpResp strays, core %0d %s by the reads of line %h, and %0d other lines of the set back-invalidated",
              what,
              rsp,
              core,
              listed ? "snooped" : "not snooped",
              x,
              victims
              ));
endtask

// Delays of the late answers of each node so far
int pay_delays[int][$];

// A fenced node fails the test after a few cycles, in which the reference monitor can give its
// own verdict on the fence
task pay_expect_none_fenced(string what);
  bit [31:0] cores;
  bit [31:0] io;
  string list;
  env.reg_read(FENCE_CORES_REG, cores);
  env.reg_read(FENCE_IO_REG, io);
  if (cores == 0 && io == 0) return;
  foreach (pay_delays[n])
    if (n < VH_CORE_N ? cores[n] : io[n%VH_CORE_N]) begin
      list = {list, $sformatf(" node %0d answered", n)};
      foreach (pay_delays[n][k]) list = {list, $sformatf(" %0d", pay_delays[n][k])};
      list = {list, " cycles late,"};
    end
  $display("late_pay: %s: FENCE_CORES reads %h and FENCE_IO %h, and%s with every answer sent",
           what, cores, io, list);
  env.cycles(4);
  expect_that(0, $sformatf(
              "%s: FENCE_CORES reads %h and FENCE_IO %h, and%s with every answer sent",
              what,
              cores,
              io,
              list
              ));
endtask

task pay_round(pay_kind_e kind, int round, int delay, output bit closed);
  int node = pay_node(kind, round);
  string what = $sformatf(
      "%s round %0d from node %0d, %0d cycles late", pay_name(kind), round, node, delay
  );
  pay_expect_none_fenced({what, ", before the round"});
  pay_delays[node].push_back(delay);
  case (kind)
    PAY_WRITE: pay_write(round, delay, what, closed);
    PAY_ATOMIC: pay_atomic(round, delay, what, closed);
    PAY_SNP_DATA: pay_snp_data(round, delay, what, closed);
    PAY_SNP_RESP: pay_snp_resp(round, delay, what, closed);
    PAY_OWNER_RESP: pay_owner_resp(round, delay, what, closed);
    default: pay_bi(kind, round, delay, what, closed);
  endcase
  $display("late_pay: %s, %s (cycle %0d)", what, closed ? "closed" : "taken", env.now);
endtask

// Search [low, high] for the shortest delay that the timeout closes, then sweep around it.
// Every node has had a full fence limit to be fenced when the test looks at the fence registers.
task pay_sweep(pay_kind_e kind, int low, int high);
  int round = 0;
  int taken = 0;
  int closed_count = 0;
  int poisoned = 0;
  int uncontained;
  bit closed;
  read_count(VH_EV_UNCONTAINED, uncontained);
  pay_round(kind, round++, low, closed);
  expect_that(!closed, $sformatf(
              "%s: the timeout closed the wait at %0d cycles, the search start", pay_name(kind), low
              ));
  pay_round(kind, round++, high, closed);
  expect_that(closed, $sformatf(
              "%s: the wait was still open at %0d cycles, the search end", pay_name(kind), high));
  poisoned++;
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    pay_round(kind, round++, middle, closed);
    if (closed) high = middle;
    else low = middle;
    if (closed) poisoned++;
  end

  for (int delay = high - PAY_BELOW; delay <= high + PAY_ABOVE; delay++) begin
    pay_round(kind, round++, delay, closed);
    if (closed) closed_count++;
    else taken++;
  end
  $display("late_pay: %s, timeout from %0d cycles, %0d rounds taken and %0d closed in the sweep",
           pay_name(kind), high, taken, closed_count);
  expect_that(taken > 0 && closed_count > 0, $sformatf(
              "%s: the sweep around %0d cycles never crossed the timeout", pay_name(kind), high));

  // Only an answer past the data run leaves a poisoned line behind
  env.cycles(fence_earliest(FENCE_FLOOR) + 2 * FENCE_TICK);
  pay_expect_none_fenced({pay_name(kind), " sent late, after the last round"});
  if (kind != PAY_BI_RUN && kind != PAY_BI_DATA) poisoned = 0;
  else poisoned += closed_count;
  expect_count(VH_EV_UNCONTAINED, uncontained + poisoned, {pay_name(kind), " sent late"});
endtask

// Fixed snoop and memory latencies, so that a round runs the same way at every delay
task pay_start(int tick, int limit);
  start();
  set_fence_limit(FENCE_FLOOR);
  set_timeout(tick, limit);
  foreach (nd[n]) begin
    nd[n].snp_delay_min = 2;
    nd[n].snp_delay_max = 2;
  end
  env.mem.rd_lat_min = 20;
  env.mem.rd_lat_max = 20;
  env.mem.wr_lat_min = 20;
  env.mem.wr_lat_max = 20;
endtask

task pay_finish();
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

task t_late_pay_write();
  pay_start(64, 2);
  pay_sweep(PAY_WRITE, 40, 200);
  pay_finish();
endtask

task t_late_pay_atomic();
  pay_start(64, 2);
  pay_sweep(PAY_ATOMIC, 40, 240);
  pay_finish();
endtask

task t_late_pay_snp_data();
  pay_start(64, 2);
  pay_sweep(PAY_SNP_DATA, 40, 200);
  pay_finish();
endtask

task t_late_pay_snp_resp();
  pay_start(64, 2);
  pay_sweep(PAY_SNP_RESP, 30, 220);
  pay_finish();
endtask

// The answer at the end of the search range still falls inside the entry's data run
task t_late_pay_owner_resp();
  pay_start(64, 2);
  pay_sweep(PAY_OWNER_RESP, 30, 220);
  pay_finish();
endtask

task t_late_pay_bi();
  pay_start(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  pay_sweep(PAY_BI, 60, 240);
  pay_finish();
endtask

// The answer comes in the entry's data run or after it, when it is three strays and the line
// is filled with poison
task t_late_pay_bi_data();
  pay_start(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  pay_sweep(PAY_BI_DATA, 40, 400);
  pay_finish();
endtask

task t_late_pay_bi_run();
  pay_start(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  pay_sweep(PAY_BI_RUN, 200, 480);
  pay_finish();
endtask

// Core 0 holds the 16 lines of an SF set in UD, and a read of a 17th line back-invalidates
// one of them. Core 0 keeps that snoop and writes the line back. The snoop reaches it inside
// the entry's data run, and core 0 answers from its writeback buffer with I, wbpend, dhome and
// pdirty and both SnpData beats. The WriteBackDirty then finds core 0 unlisted, which is the
// race that the wbpend answer allows.
task t_bi_wbpend_data_run();
  int set = 566;
  line_t held[$];
  line_t x;
  ldata_t owner;
  vh_tb_txn t;
  vh_tb_txn wb;
  vh_tb_txn rb;
  int prior;
  int unlisted;
  int answers;
  start();
  set_timeout(64, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  fill_sf_set(0, set, 20, 1, held);
  read_count(VH_EV_BI_TIMEOUT, prior);
  read_count(VH_EV_WB_UNLISTED, unlisted);

  nd[0].lose_bi_next = 1;
  t = nd[2].read_shared(env.line_at(set, 60));
  while (nd[0].lose_bi_next > 0) @(posedge env.vif.clk);
  x = nd[0].lost_bi.line;
  owner = nd[0].lines[x].data;
  wb = nd[0].evict_line(x, WB_DIRTY);
  env.wait_done(t);
  wait_bi_timeout_after(prior, 2000, "back-invalidation of a core writing its line back");

  answers = nd[0].wbpend_sent;
  nd[0].serve_snoop(nd[0].lost_bi);
  expect_that(nd[0].wbpend_sent == answers + 1, "core 0 answered without wbpend");
  env.wait_done(wb);
  settle();

  // The log goes first, so that the reference monitor judges any WB_UNLISTED record itself
  env.read_ras_log();
  env.cycles(4);
  expect_count(VH_EV_WB_UNLISTED, unlisted,
               "WriteBackDirty after a wbpend answer taken in the data run");

  env.chk.home_begin(x);
  pay_readback(x, rb);
  expect_that(rb.psn == 0 && rb.data == owner, $sformatf(
              "ReadNoSnp of line %h after a wbpend answer in the data run: poison %b and %s",
              x,
              rb.psn,
              rb.data == owner ? "the owner's data" : "data other than the owner's"
              ));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

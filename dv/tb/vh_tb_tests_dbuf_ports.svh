// Line buffer write ports under load and the LLC-hit latency behind a data write-back,
// included in vh_tb_tests

// Memory returns seen at the AXI port, by line: the cycle of the last R beat, and the
// longest run of cycles in which an R beat was held by RREADY
line_t dbuf_ar_line[int];
longint dbuf_rlast_at[line_t];
int dbuf_r_held;
int dbuf_r_held_worst;
bit dbuf_watch;

task dbuf_watch_axi();
  dbuf_r_held = 0;
  dbuf_r_held_worst = 0;
  while (dbuf_watch) begin
    @(posedge env.vif.clk);
    if (env.vif.axi_arvalid && env.vif.axi_arready)
      dbuf_ar_line[int'(env.vif.axi_arid)] = env.vif.axi_araddr[47:6];
    if (env.vif.axi_rvalid && env.vif.axi_rready && env.vif.axi_rlast && dbuf_ar_line.exists(
            int'(env.vif.axi_rid)
        ))
      dbuf_rlast_at[dbuf_ar_line[int'(env.vif.axi_rid)]] = env.now;
    if (env.vif.axi_rvalid && !env.vif.axi_rready) dbuf_r_held++;
    else dbuf_r_held = 0;
    if (dbuf_r_held > dbuf_r_held_worst) dbuf_r_held_worst = dbuf_r_held;
  end
endtask

// A home write or atomic on a line that no core holds and the LLC misses, checked as the
// random traffic checks its own
function void dbuf_home_write(vh_tb_node n, line_t line, bit full);
  vh_tb_txn t;
  ldata_t d;
  ldata_t cur;
  lpsn_t p;
  lbe_t be = '0;
  bit [2:0] size = full ? VH_SIZE_LINE : 3'(env.rng.range(0, 5));
  int off = full ? 0 : env.rng.range(0, (64 >> size) - 1) << size;
  env.gen.locked[line] = 1;
  env.chk.home_begin(line);
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  t = n.write_nosnp(addr_of(line) | 48'(off), size, d, be);
  t.home_write = 1;
  cur = env.chk.current(line);
  p = env.chk.current_psn(line);
  for (int i = 0; i < 64; i++) if (be[i]) cur[i*8+:8] = d[i*8+:8];
  for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) p[c] = 0;
  t.expect_data = cur;
  t.expect_psn  = p;
endfunction

function vh_tb_txn dbuf_atomic(vh_tb_node n, line_t line);
  vh_tb_txn t;
  bit [2:0] size = env.rng.chance(50) ? 3'd3 : 3'd2;
  int off = env.rng.range(0, (64 >> size) - 1) << size;
  env.gen.locked[line] = 1;
  env.chk.home_begin(line);
  t = n.atomic(
      5'(VH_REQ_ATOM_ADD + env.rng.range(
          0, 6
      )),
      addr_of(
          line
      ) | 48'(off),
      size,
      env.rng.next(),
      env.rng.next()
  );
  t.home_write = 1;
  return t;
endfunction

// The next fresh line, which no core holds and the LLC misses
int dbuf_fresh_set;
int dbuf_fresh_tag;

function line_t dbuf_fresh();
  line_t l = env.line_at(dbuf_fresh_set, dbuf_fresh_tag);
  dbuf_fresh_set++;
  if (dbuf_fresh_set == 1024) begin
    dbuf_fresh_set = 256;
    dbuf_fresh_tag++;
  end
  return l;
endfunction

// Every kind of line buffer writer at once. Agents 32 and 33 run atomics and agents 34 and
// 35 partial writes on LLC-resident lines, so LLC data returns into the buffers, and agents
// 36 to 39 do the same on fresh lines that miss, so memory returns and ALU results wait for
// buffer ports. Cores 16 to 23 add atomics on LLC lines, cores 24 to 31 take LLC lines
// unique and write them back dirty, and agents 38 and 39 also send full writes, for inbound
// beats, while cores 0 to 15 keep four LLC-hit reads each in flight. A memory return waits for its buffer port at R with RREADY low, and every memory
// read here fills a buffer, so we hold the longest such wait to the 24 cycles that Line
// buffer writes allows a return at the head of its queue. We also report the spread from
// an atomic's last R beat to its CompData, where a waiting ALU result would show.
task t_dbuf_writer_mix();
  line_t pool[$];
  line_t own[$];
  int window = 8000;
  int finished;
  int atomics = 0;
  int writes = 0;
  int reads = 0;
  int writebacks = 0;
  longint worst = 0;
  longint total = 0;
  int missed = 0;
  longint stop;
  vh_tb_txn amo[$];
  void'($value$plusargs("cycles=%d", window));
  dbuf_fresh_set = 256;
  dbuf_fresh_tag = 60;
  start();
  for (int k = 0; k < 128; k++) pool.push_back(env.line_at(k, 40));
  for (int k = 0; k < 64; k++) own.push_back(env.line_at(128 + k, 40));
  foreach (nd[n]) nd[n].max_out = 4;
  env.mem.rd_lat_min = 10;
  env.mem.rd_lat_max = 60;

  // Warm-up: every pool line goes into the LLC dirty
  finished = 0;
  for (int c = 0; c < 16; c++) begin
    fork
      automatic int core = c;
      begin
        for (int k = core; k < pool.size() + own.size(); k += 16) begin
          line_t l = (k < pool.size()) ? pool[k] : own[k-pool.size()];
          vh_tb_txn t = nd[core].read_unique(l);
          env.wait_done(t);
          nd[core].write_local(l);
          t = nd[core].evict_line(l, WB_DIRTY);
          env.wait_done(t);
        end
        finished++;
      end
    join_none
  end
  while (finished < 16) @(posedge env.vif.clk);
  settle();

  dbuf_watch = 1;
  fork
    dbuf_watch_axi();
  join_none
  stop = env.now + window;

  // Dirty writebacks of LLC lines that each of these cores keeps to itself, so that no core
  // read goes to memory
  finished = 0;
  for (int c = 24; c < 32; c++) begin
    fork
      automatic int core = c;
      automatic int k = c - 24;
      begin
        while (env.now < stop) begin
          line_t l = own[k];
          vh_tb_txn t = nd[core].read_unique(l);
          env.wait_done(t);
          nd[core].write_local(l);
          t = nd[core].evict_line(l, WB_DIRTY);
          env.wait_done(t);
          writebacks++;
          k = (k + 8) % own.size();
        end
        finished++;
      end
    join_none
  end

  while (env.now < stop) begin
    for (int n = 16; n < 24; n++)
    if (nd[n].outstanding() < 4) begin
      line_t l = pool[env.rng.range(0, pool.size()-1)];
      if (env.gen.locked.exists(l)) continue;
      for (int c = 0; c < 24; c++) if (nd[c].busy(l)) l = '0;
      if (l == '0) continue;
      amo.push_back(dbuf_atomic(nd[n], l));
      atomics++;
    end
    for (int n = 0; n < 16; n++)
    while (nd[n].outstanding() < 4) begin
      line_t l = pool[env.rng.range(0, pool.size()-1)];
      if (nd[n].busy(l) || env.gen.locked.exists(l)) break;
      if (nd[n].state(l) != VH_ST_I) nd[n].silent_drop(l);
      void'(nd[n].read_shared(l));
      reads++;
    end
    for (int n = 32; n < 40; n++)
    if (nd[n].outstanding() < 4) begin
      line_t l;
      if (n < 36) begin
        l = pool[env.rng.range(0, pool.size()-1)];
        if (env.gen.locked.exists(l)) continue;
        for (int c = 0; c < 24; c++) if (nd[c].busy(l)) l = '0;
        if (l == '0) continue;
      end else l = dbuf_fresh();
      if (n % 4 < 2) begin
        amo.push_back(dbuf_atomic(nd[n], l));
        atomics++;
      end else begin
        dbuf_home_write(nd[n], l, n >= 38 && env.rng.chance(50));
        writes++;
      end
    end
    @(posedge env.vif.clk);
  end
  while (finished < 8) @(posedge env.vif.clk);
  env.drain();
  dbuf_watch = 0;

  foreach (amo[i]) begin
    longint spread;
    if (!dbuf_rlast_at.exists(amo[i].line)) continue;
    spread = amo[i].t_first_data - dbuf_rlast_at[amo[i].line];
    if (spread < 0) continue;
    total += spread;
    missed++;
    if (spread > worst) worst = spread;
  end
  $display(
      "dbuf_writer_mix: %0d atomics, %0d I/O writes, %0d dirty writebacks, %0d LLC-hit reads in %0d cycles",
      atomics, writes, writebacks, reads, window);
  $display(
      "FIGURE dbuf_atomic_rlast_to_data worst %0d cycles, mean %0d over %0d atomics that missed",
      worst, (missed > 0) ? total / missed : 0, missed);
  $display("FIGURE dbuf_r_held_by_rready worst %0d cycles bound <= 24", dbuf_r_held_worst);
  expect_that(dbuf_r_held_worst <= 24, $sformatf(
              "an R beat for a line buffer was held %0d cycles by RREADY", dbuf_r_held_worst));
  expect_that(atomics > 0 && writes > 0 && writebacks > 0,
              "no atomic, I/O write or writeback ran beside the LLC hits");
  env.finish();
endtask

// LLC-hit latency behind a data write-back
// ---------------------------------------------------------------------------

// Two LLC-hit reads of one set, the second `gap` cycles after the first, with or without a
// single-bit error in one beat of the first line. Returns both latencies, REQ flit in to
// first DAT flit out.
task llc_pair(int set, int gap, bit with_error, output longint lat_a, output longint lat_b);
  line_t a = env.line_at(set, 13);
  line_t b = env.line_at(set, 14);
  int reader = with_error ? 1 : 3;
  int way;
  vh_tb_txn ta;
  vh_tb_txn tb;
  own_dirty(0, a);
  writeback(0, a, WB_DIRTY);
  own_dirty(0, b);
  writeback(0, b, WB_DIRTY);
  settle();
  way = env.arrays.llt_way(a);
  expect_that(way >= 0, $sformatf("line %h not in the LLC", a));
  if (with_error && way >= 0)
    env.arrays.lld_flip(set, way, gap % 2, (gap / 2) % 4, (5 * gap + 3) % 64);
  env.cycles(50);

  ta = nd[reader].read_shared(a);
  env.cycles(gap);
  tb = nd[reader+1].read_shared(b);
  env.wait_done(ta);
  env.wait_done(tb);
  expect_grant(ta, VH_ST_SC, "first LLC-hit read of the pair");
  expect_grant(tb, VH_ST_SC, "second LLC-hit read of the pair");
  expect_that(ta.psn == 0 && tb.psn == 0, "LLC-hit read returned poison");
  lat_a = ta.t_first_data - env.req_time[reader*256+int'(ta.txnid)];
  lat_b = tb.t_first_data - env.req_time[(reader+1)*256+int'(tb.txnid)];
  settle();
endtask

// Line A carries a single-bit error in one beat, so its read queues a corrected write-back,
// and no demand read starts while that write-back waits. Line B, an LLC hit in the same
// set, is read 0 to 12 cycles after A. The same pair without the error, in a set of the same
// bank, gives the latency that the bank alone costs. The figures are the worst latency of
// B with and without the write-back, reported without a target.
task t_lat_llc_hit_behind_writeback();
  longint worst = 0;
  longint worst_plain = 0;
  longint worst_first = 0;
  int worst_gap = 0;
  start();
  for (int gap = 0; gap <= 12; gap++) begin
    longint lat_a;
    longint lat_b;
    longint plain_a;
    longint plain_b;
    llc_pair(900 + gap, gap, 1, lat_a, lat_b);
    llc_pair(952 + gap, gap, 0, plain_a, plain_b);
    env.note($sformatf(
             "gap %0d: read with the error %0d cycles, read behind it %0d, without the error %0d",
             gap,
             lat_a,
             lat_b,
             plain_b
             ));
    if (lat_a > worst_first) worst_first = lat_a;
    if (plain_b > worst_plain) worst_plain = plain_b;
    if (lat_b > worst) begin
      worst = lat_b;
      worst_gap = gap;
    end
  end
  expect_count(VH_EV_LLD_CE, 13, "one correctable beat per line A");
  $display(
      "FIGURE llc_hit_latency_behind_writeback %0d cycles (second read %0d cycles after the first), %0d without the error, read that finds the error %0d cycles",
      worst, worst_gap, worst_plain, worst_first);
  env.finish();
endtask

// Errors that meet in one unit and inputs that a unit drops, checked by their records, included
// in vh_tb_tests

typedef struct {
  bit [31:0] info;
  bit [31:0] addr_lo;
  bit [31:0] syn;
} log_rec_t;

// Log entries of the last read_log, kept here rather than passed by reference
log_rec_t records[$];
bit log_overflow;

task read_log();
  bit [31:0] count;
  records.delete();
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  log_overflow = count[8];
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    log_rec_t r;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), r.info);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), r.addr_lo);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), r.syn);
    records.push_back(r);
  end
endtask

// LLC data errors
// ---------------------------------------------------------------------------

// One LLC line with an uncorrectable chunk
typedef struct {
  line_t line;
  int set;
  int way;
  int beat;
  int chunk;
  bit dirty;
  bit [VH_CHUNK_CW-1:0] bad;
  int reads;
} bad_line_t;

bad_line_t bad_lines[$];

// Put a line into the LLC through core n, clean or dirty, and flip two bits of one chunk
task plant_bad_line(int n, line_t line, bit dirty, int beat, int chunk);
  bad_line_t b;
  b.line  = line;
  b.set   = env.arrays.set_of(line);
  b.dirty = dirty;
  b.beat  = beat;
  b.chunk = chunk;
  if (dirty) begin
    own_dirty(n, line);
    writeback(n, line, WB_DIRTY);
  end else begin
    own_clean(n, line);
    writeback(n, line, WB_CLEAN);
  end
  settle();
  b.way = env.arrays.llt_way(line);
  expect_that(b.way >= 0 && env.arrays.llc_dirty(line) == dirty, $sformatf(
              "backdoor: line %h not in the LLC %s", line, dirty ? "dirty" : "clean"));
  env.arrays.lld_flip(b.set, b.way, beat, chunk, 5);
  env.arrays.lld_flip(b.set, b.way, beat, chunk, 6);
  b.bad = env.arrays.lld_chunk(b.set, b.way, beat, chunk);

  // A dirty line keeps the chunk poisoned from now on, a clean one reads memory again
  if (dirty)
    env.chk.home_end(line, env.chk.current(line), env.chk.current_psn(line
                     ) | lpsn_t'(1 << (beat * 4 + chunk)), env.now);
  b.reads = rd_count(line);
  bad_lines.push_back(b);
endtask

// Each planted chunk logged exactly once with its set, way, beat and chunk
task expect_one_record_each(string what);
  read_log();
  foreach (bad_lines[k]) begin
    int found = 0;
    foreach (records[i])
    if (records[i].info[4:0] == 5'(VH_EV_LLD_UE) && records[i].addr_lo == 32'(bad_lines[k].set) << 11
        && records[i].syn[15:12] == 4'(bad_lines[k].way) && records[i].syn[10] == bad_lines[k].beat[0]
        && records[i].syn[9:8] == 2'(bad_lines[k].chunk))
      found++;
    expect_that(found == 1, $sformatf(
                "%s: %0d LLD_UE records for set %0d way %0d beat %0d chunk %0d, expected 1",
                what,
                found,
                bad_lines[k].set,
                bad_lines[k].way,
                bad_lines[k].beat,
                bad_lines[k].chunk
                ));
  end
endtask

// A dirty line holds its bad chunk poisoned with the data bits as read, and a clean one has
// left the LLC
task expect_outcome(string what);
  foreach (bad_lines[k]) begin
    bad_line_t b = bad_lines[k];
    if (b.dirty) begin
      bit [VH_CHUNK_CW-1:0] now = env.arrays.lld_chunk(b.set, b.way, b.beat, b.chunk);
      expect_that(env.arrays.llt_way(b.line) == b.way && env.arrays.llc_dirty(b.line), $sformatf(
                  "%s: dirty line %h left its way", what, b.line));
      expect_that(now[LLD_POISON_BIT] && now[63:0] == b.bad[63:0], $sformatf(
                  "%s: bad chunk of dirty line %h not rewritten poisoned (poison %0d, data %s)",
                  what,
                  b.line,
                  now[LLD_POISON_BIT],
                  now[63:0] == b.bad[63:0] ? "as read" : "changed"
                  ));
    end else
      expect_that(env.arrays.llt_way(b.line) < 0, $sformatf(
                  "%s: clean line %h with a bad chunk still in the LLC", what, b.line));
  end
endtask

// Dirty lines read back poisoned without a new count, clean lines come from memory
task read_back_bad_lines(string what);
  foreach (bad_lines[k]) begin
    bad_line_t b = bad_lines[k];
    int reads = rd_count(b.line);
    vh_tb_txn t = nd[20+k].read_shared(b.line);
    env.wait_done(t);
    if (b.dirty)
      expect_that(t.psn[b.beat*4+b.chunk], $sformatf(
                  "%s: read of dirty line %h has poison %b", what, b.line, t.psn));
    else
      expect_that(rd_count(b.line) == reads + 1 && t.psn == '0, $sformatf(
                  "%s: read of clean line %h did not come from memory unpoisoned", what, b.line));
  end
  settle();
endtask

// I/O reads of clean LLC lines in bank 3 keep the bank busy, so that scrub write-backs wait
line_t bank_lines[$];
vh_tb_txn bank_reads[$];
int bank_next;

task plant_bank_lines();
  bank_lines.delete();
  bank_reads.delete();
  bank_next = 0;
  for (int k = 0; k < 8; k++) begin
    line_t l = env.line_at(7 + 4 * k, 42);
    own_clean(8 + k, l);
    writeback(8 + k, l, WB_CLEAN);
    bank_lines.push_back(l);
  end
endtask

function void keep_bank_busy();
  for (int n = 32; n < VH_RQ_N; n++)
  while (nd[n].outstanding() < 2) begin
    bank_reads.push_back(nd[n].read_nosnp(addr_of(bank_lines[bank_next%8]), VH_SIZE_LINE));
    bank_next++;
  end
endfunction

// Two uncorrectable beats in LLC data reads close together, one read by the scrubber and one
// by a demand read, while other reads keep bank 3 busy. Each round starts from reset, so the
// scrubber reaches its set at about the same cycle after enable, and the demand read goes out
// at a different offset from that cycle.
task t_lld_ue_scrub_demand();
  int found_at[2][2];
  int rounds = 0;
  env.watchdog = 5_000_000;
  void'($value$plusargs("watchdog=%d", env.watchdog));

  // The cycle at which the scrubber counts the bad chunk, for a dirty and a clean line, with
  // bank 3 idle and busy
  for (int loaded = 0; loaded < 2; loaded++)
    for (int dirty = 0; dirty < 2; dirty++) begin
      bit [31:0] v;
      longint enabled_at;
      longint limit;
      start();
      bad_lines.delete();
      plant_bank_lines();
      plant_bad_line(0, env.line_at(3, 40), dirty[0], 1, 2);
      env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
      enabled_at = env.now;
      limit = env.now + 4000;
      do begin
        if (loaded) keep_bank_busy();
        env.reg_read(env.err_cnt_addr(VH_EV_LLD_UE), v);
      end while (v == 0 && env.now < limit);
      expect_that(v == 1, $sformatf("scrubber did not count the bad chunk in 4,000 cycles (%0d)", v
                  ));
      found_at[loaded][dirty] = int'(env.now - enabled_at);
      env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
      env.wait_all(bank_reads);
      $display(
          "lld_ue_scrub_demand: the scrubber counts the chunk of a %s line %0d cycles after enable%s",
          dirty ? "dirty" : "clean", found_at[loaded][dirty], loaded ? ", bank 3 busy" : "");
    end

  // Pairings: 0 to 4 put a scrubbed line in set 3 and a demand line in set 703 (bank 3) or
  // 702, dirty or clean, with bank 3 idle or busy. In 5 the demand read takes the scrubbed
  // line itself. In 6 the scrubber is off, and a second demand read follows the first.
  for (int pairing = 0; pairing < 7; pairing++)
    for (int offset = -40; offset <= 10; offset++) begin
      bit scrub_dirty = pairing != 4;
      bit demand_dirty = pairing != 3;
      bit loaded = pairing == 1;
      bit scrubbing = pairing != 6;
      int demand_set = (pairing == 2) ? 702 : 703;
      int ue;
      int demand;
      longint enabled_at;
      longint limit;
      vh_tb_txn t;
      vh_tb_txn first;
      string what;
      if (pairing == 6 && offset < 0) continue;
      what = $sformatf(
          "pairing %0d: %s line %s, %s line read in set %0d %0d cycles %s%s",
          pairing,
          scrub_dirty ? "dirty" : "clean",
          scrubbing ? "scrubbed" : "read",
          demand_dirty ? "dirty" : "clean",
          pairing == 5 ? 3 : demand_set,
          offset,
          scrubbing ? "from the count" : "after it",
          loaded ? ", bank 3 busy" : ""
      );
      start();
      bad_lines.delete();
      plant_bank_lines();
      plant_bad_line(0, env.line_at(3, 40), scrub_dirty, 1, 2);
      if (pairing != 5) plant_bad_line(1, env.line_at(demand_set, 41), demand_dirty, 0, 1);
      demand = bad_lines.size() - 1;
      clear_log();
      enabled_at = env.now;
      if (scrubbing) env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
      else begin
        first = nd[6].read_shared(bad_lines[0].line);
        enabled_at -= found_at[0][1];
      end
      t = null;
      while (t == null || !t.done) begin
        if (loaded && env.now >= enabled_at + found_at[1][scrub_dirty] - 80) keep_bank_busy();
        if (t == null && env.now >= enabled_at + found_at[loaded][scrub_dirty] + offset)
          t = nd[5].read_shared(bad_lines[demand].line);
        @(posedge env.vif.clk);
      end
      env.wait_all(bank_reads);
      if (!scrubbing) env.wait_done(first);

      // The scrubber stays on long enough for its drop pass of a clean line
      limit = env.now + 600;
      while (env.now < limit) @(posedge env.vif.clk);
      env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
      settle();
      if (bad_lines[demand].dirty)
        expect_that(t.psn[bad_lines[demand].beat*4+bad_lines[demand].chunk], $sformatf(
                    "%s: demand read has poison %b", what, t.psn));
      else begin
        expect_that(rd_count(bad_lines[demand].line) == bad_lines[demand].reads + 1 && t.psn == '0,
                    $sformatf(
                    "%s: demand read of the clean line did not come from memory unpoisoned", what));
        nd[5].silent_drop(bad_lines[demand].line);
      end

      // One count and one record for each bad chunk, however many reads met it
      read_count(VH_EV_LLD_UE, ue);
      expect_that(ue == bad_lines.size(), $sformatf(
                  "%s: LLD_UE counted %0d, expected %0d", what, ue, bad_lines.size()));
      expect_one_record_each(what);
      expect_outcome(what);
      read_back_bad_lines(what);
      read_count(VH_EV_LLD_UE, ue);
      expect_that(
          ue == bad_lines.size(), $sformatf(
          "%s: LLD_UE counted %0d after reading back, expected %0d", what, ue, bad_lines.size()));
      expect_count(VH_EV_LLD_CE, 0, what);
      rounds++;
    end

  // Two dirty ways of one set, both bad, read by one scrub pass
  begin
    bit [31:0] v;
    longint limit;
    string what = "two dirty bad ways in one scrubbed set";
    start();
    bad_lines.delete();
    plant_bad_line(0, env.line_at(3, 40), 1, 1, 2);
    plant_bad_line(1, env.line_at(3, 41), 1, 0, 3);
    clear_log();
    env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
    limit = env.now + 4000;
    do env.reg_read(env.err_cnt_addr(VH_EV_LLD_UE), v); while (v < 2 && env.now < limit);
    env.cycles(100);
    env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
    settle();
    expect_count(VH_EV_LLD_UE, 2, what);
    expect_one_record_each(what);
    expect_outcome(what);
    read_back_bad_lines(what);
    expect_count(VH_EV_LLD_UE, 2, {what, ", after reading back"});
    rounds++;
  end
  $display("lld_ue_scrub_demand: %0d rounds", rounds);
  env.finish();
endtask

// Memory beats dropped after a tracker timeout
// ---------------------------------------------------------------------------

// One request whose memory read answers after a given latency while the tracker timeout runs
// out around it. Kind 0 is a ReadShared miss, kind 1 the same with DAT credits held back so
// that its memory beats queue in the slice, kind 2 a partial I/O write that misses, and kind 3
// a ReadNoSnp. With err set, memory answers the read SLVERR on both beats.
task late_beat_round(int round, int kind, int lat, bit err, output int late_records);
  line_t x = env.line_at(600 + round % 300, 50 + round / 300);
  int n = (kind == 2 || kind == 3) ? 32 + round % 8 : round % VH_CORE_N;
  int reads;
  int late;
  int timeouts;
  int tracker = -1;
  int lost = 0;
  bit rlast_seen[2];
  bit [1:0] rresp = err ? env.mem.rerr_code : 2'b00;
  vh_tb_txn t;
  ldata_t d;
  ldata_t cur;
  lbe_t be = '0;
  vh_tb_txn filler[$];
  string what;
  what = $sformatf("round %0d (kind %0d, memory latency %0d%s)", round, kind, lat,
                   err ? ", SLVERR" : "");
  late_records = 0;
  clear_log();
  env.apb_write(env.err_cnt_addr(VH_EV_TRK_TIMEOUT), 32'h0);
  env.apb_write(env.err_cnt_addr(VH_EV_AXI_LATE), 32'h0);
  env.apb_write(env.err_cnt_addr(VH_EV_AXI_RERR), 32'h0);
  env.mem.rd_lat_min = lat;
  env.mem.rd_lat_max = lat;
  if (err) env.mem.rerr[x] = 1;
  reads = rd_count(x);

  // LLC hits use up the DAT credits that the slice holds
  if (kind == 1) begin
    env.mesh.hold_until[OUT_DAT] = env.now + 120;
    for (int i = 0; i < 8; i++)
    filler.push_back(nd[32+i].read_nosnp(addr_of(env.line_at(580 + i, 50)), VH_SIZE_LINE));
    env.cycles(40);
  end

  case (kind)
    2: begin
      // Two bytes of chunk 0, so that no chunk is covered completely
      for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
      be[1:0] = 2'b11;
      cur = env.chk.current(x);
      cur[15:0] = d[15:0];
      env.chk.home_begin(x);
      t = nd[n].write_nosnp(addr_of(x), 3'd1, d, be);
    end
    3: t = nd[n].read_nosnp(addr_of(x), VH_SIZE_LINE);
    default: t = nd[n].read_shared(x);
  endcase
  t.timeout_ok = 1;
  env.wait_done(t);
  env.wait_all(filler);
  while (!env.mem.idle()) @(posedge env.vif.clk);
  env.cycles(100);

  // Beats that never reached the requester or the line were dropped
  if (kind == 2) begin
    lpsn_t p = env.mem.psn.exists(x) ? env.mem.psn[x] : '0;
    env.chk.home_end(x, cur, p, t.t_issue);
    for (int b = 0; b < 2; b++) if (p[b*4+:4] == 4'hf && !err) lost++;
  end else begin
    for (int b = 0; b < 2; b++)
    if (!err && t.data[b*256+:256] == '0 && t.psn[b*4+:4] == 4'hf) lost++;
    if (kind != 3) nd[n].silent_drop(x);
  end
  env.mem.rerr.delete(x);

  read_count(VH_EV_TRK_TIMEOUT, timeouts);
  read_count(VH_EV_AXI_LATE, late);

  // A beat with SLVERR counts AXI_RERR whether it is used or dropped
  if (err && rd_count(x) == reads + 1) begin
    int rerr;
    read_count(VH_EV_AXI_RERR, rerr);
    expect_that(rerr == 2, $sformatf("%s: two SLVERR beats counted AXI_RERR %0d times", what, rerr
                ));
  end
  if (!err && rd_count(x) == reads + 1)
    expect_that(late == lost, $sformatf(
                "%s: %0d memory beats dropped, %0d counted AXI_LATE", what, lost, late));
  // While the zero CompData waits for DAT credit the CompAck wait can time out again
  expect_that(late == 0 || timeouts >= 1, $sformatf(
              "%s: %0d beats counted AXI_LATE without a tracker timeout", what, late));

  // One record per dropped beat, naming the read and the beat
  read_log();
  foreach (records[i])
    if (records[i].info[4:0] == 5'(VH_EV_TRK_TIMEOUT)) tracker = int'(records[i].syn[5:0]);
  foreach (records[i]) begin
    bit [15:0] info = records[i].syn[15:0];
    if (records[i].info[4:0] != 5'(VH_EV_AXI_LATE)) continue;
    late_records++;
    expect_that(
        tracker < 0 || int'(info[15:10]) == tracker, $sformatf(
        "%s: AXI_LATE record names tracker %0d, the timeout tracker %0d", what, info[15:10], tracker
        ));
    expect_that(info[3:2] == rresp, $sformatf(
                "%s: AXI_LATE record holds RRESP %0d, the beat had %0d", what, info[3:2], rresp));
    expect_that(!rlast_seen[info[1]], $sformatf(
                "%s: two AXI_LATE records with RLAST %0d", what, info[1]));
    rlast_seen[info[1]] = 1;
    // Every field is the beat's own, whether the memory interface or the line buffers drop it
    expect_that(records[i].addr_lo == 32'(addr_of(x
                )) && int'(info[9:4]) == env.mem.last_rid[x] && !info[0], $sformatf(
                "%s: AXI_LATE record with address %h, RID %0d, served %0d; the read had %h and %0d",
                what,
                records[i].addr_lo,
                info[9:4],
                info[0],
                32'(addr_of(
                    x
                )),
                env.mem.last_rid[x]
                ));
  end
  expect_that(late_records == late || (log_overflow && late_records < late), $sformatf(
              "%s: %0d beats counted AXI_LATE, %0d logged", what, late, late_records));
endtask

// Every kind of read swept across the tracker timeout, one request at a time
task late_beat_sweep(bit err);
  int round = 0;
  int logged = 0;
  int kinds = 'hf;
  // +kinds=<mask> runs some kinds alone, for a short reproduction
  void'($value$plusargs("kinds=%h", kinds));
  start();
  for (int i = 0; i < 8; i++) begin
    own_clean(i, env.line_at(580 + i, 50));
    writeback(i, env.line_at(580 + i, 50), WB_CLEAN);
  end
  set_timeout(16, 2);

  // Writes are answered at once, so that only the reads meet the timeout
  env.mem.wr_lat_min = 4;
  env.mem.wr_lat_max = 4;
  for (int lat = 0; lat <= 64; lat += 4)
    for (int kind = 0; kind < 4; kind++) begin
      int late_records;
      if (!kinds[kind]) continue;
      late_beat_round(round, kind, lat, err, late_records);
      logged += late_records;
      round++;
    end
  $display("%s: %0d rounds, %0d AXI_LATE records", env.test_name, round, logged);
  expect_that(logged > 0, "no memory beat was dropped in the sweep");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

task t_axi_late_detached();
  late_beat_sweep(0);
endtask

task t_axi_late_rresp();
  late_beat_sweep(1);
endtask

// Back-invalidation storm
// ---------------------------------------------------------------------------

localparam int PERF_SF_EVICTIONS = 9;

// Every miss in one full SF set evicts a line and back-invalidates its core. Cores 0 to 3 never
// answer a back-invalidation and cores 4 to 7 answer late, so their entries time out, and the
// reinstall of a silent core needs a way of the same full set. With shared set, each line is
// shared by a silent core and a late one, so a silent core owes only its SnpResp.
task bi_storm(bit smallest, bit shared = 0);
  int set = 500;
  int tick = 256;
  int per_reader = 6;
  int issued[VH_CORE_N];
  int next_tag = 100;
  int lost = 0;
  int bi_timeouts;
  bit [31:0] v;
  bit [31:0] evictions0;
  bit [31:0] evictions1;
  bit err;
  line_t held[$];
  int held_core[$];
  vh_tb_txn storm[$];
  vh_tb_txn t;
  longint began;
  longint worst = 0;
  void'($value$plusargs("tick=%d", tick));
  // The shared storm runs long enough for the buffer to come back to each entry and
  // generation while the silent cores still owe
  if (shared) per_reader = 24;
  void'($value$plusargs("per_reader=%d", per_reader));
  start();
  set_timeout(tick, 15);
  if (smallest) begin
    env.apb_write_resp(VH_REG_BI_TIMEOUT, 32'h0, 4'hf, v, err);
    expect_that(!err, "write of 0 to BI_TIMEOUT answered PSLVERR");
  end
  env.reg_read(VH_REG_BI_TIMEOUT, v);
  expect_that(smallest || v == 32'(VH_RST_BI_TIMEOUT), $sformatf("BI_TIMEOUT reads %0d", v));
  $display("%s: BI_TIMEOUT reads %0d, tick %0d cycles", env.test_name, v, tick);

  // Two lines of the set in each of cores 0 to 7, clean and unique, or four lines in each
  // pair of a silent and a late core, shared
  for (int k = 0; k < VH_WAY_N; k++) begin
    line_t l = env.line_at(set, 20 + k);
    int n = shared ? (k / 2) % 4 : k / 2;
    nd[n].l2_ways = 1000;
    if (shared) begin
      nd[n+4].l2_ways = 1000;
      share_pair(n, n + 4, l);
    end else begin
      own_clean(n, l);
    end
    held.push_back(l);
    held_core.push_back(n);
  end
  settle();
  for (int n = 0; n < 4; n++) nd[n].lose_bi_next = 1_000_000;
  for (int n = 4; n < 8; n++) begin
    nd[n].snp_delay_min = 20;
    nd[n].snp_delay_max = 120;
  end

  // Cores 8 to 31 read new lines of the set, two at a time each
  began = env.now;
  for (int n = 8; n < VH_CORE_N; n++) begin
    nd[n].l2_ways = 1000;
    issued[n] = 0;
  end
  forever begin
    bit more = 0;
    for (int n = 8; n < VH_CORE_N; n++) begin
      if (issued[n] < per_reader && nd[n].outstanding() < 2) begin
        storm.push_back(nd[n].read_shared(env.line_at(set, next_tag)));
        next_tag++;
        issued[n]++;
      end
      if (issued[n] < per_reader) more = 1;
    end
    if (!more) break;
    @(posedge env.vif.clk);
  end
  env.wait_all(storm);
  foreach (storm[i])
    if (storm[i].t_done - storm[i].t_wire > worst) worst = storm[i].t_done - storm[i].t_wire;
  for (int n = 0; n < 4; n++) lost += nd[n].bi_seen.size();
  $display(
      "%s: %0d reads done %0d cycles after the first, the longest took %0d, %0d back-invalidations to silent cores",
      env.test_name, storm.size(), env.now - began, worst, lost);
  settle();

  // Every core answers from here on, so the set stops cycling lines through the buffer. A
  // window of two timeouts with no SF eviction means it has settled.
  lost = 0;
  for (int n = 0; n < 4; n++) lost += nd[n].bi_seen.size();
  for (int n = 0; n < 8; n++) begin
    nd[n].lose_bi_next  = 0;
    nd[n].snp_delay_min = 0;
    nd[n].snp_delay_max = 4;
  end
  env.reg_read(12'(VH_REG_PERF_BASE + 4 * PERF_SF_EVICTIONS), evictions1);
  do begin
    evictions0 = evictions1;
    env.cycles(2 * (v == 0 ? 1 : int'(v)) * tick + 500);
    env.reg_read(12'(VH_REG_PERF_BASE + 4 * PERF_SF_EVICTIONS), evictions1);
  end while (evictions1 != evictions0 && env.now - began < 200000);
  expect_that(evictions1 == evictions0, $sformatf(
              "SF evictions still going on %0d cycles after the storm began", env.now - began));
  read_count(VH_EV_BI_TIMEOUT, bi_timeouts);
  expect_that(bi_timeouts >= lost, $sformatf(
              "ERR_CNT[BI_TIMEOUT] is %0d after %0d back-invalidations that were never answered",
              bi_timeouts,
              lost
              ));
  expect_count(VH_EV_TRK_TIMEOUT, 0, "back-invalidation storm");
  env.check_trackers_free();

  // A silent core that still holds its line is listed, so a ReadUnique invalidates it
  foreach (held[k]) begin
    int n = held_core[k];
    if (nd[n].state(held[k]) == VH_ST_I) continue;
    t = nd[8].read_unique(held[k]);
    env.wait_done(t);
    expect_that(nd[n].state(held[k]) == VH_ST_I, $sformatf(
                "core %0d still holds line %h after a ReadUnique of core 8", n, held[k]));
    writeback(8, held[k], WB_EVICT);
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

task t_bi_storm_min_timeout();
  bi_storm(1);
endtask

task t_bi_storm_silent_sharers();
  bi_storm(1, 1);
endtask

task t_bi_storm_reset_timeout();
  bi_storm(0);
endtask

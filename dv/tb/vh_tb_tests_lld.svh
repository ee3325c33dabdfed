// Grant order under every register setting, and LLC errors met by demand reads and LLC
// hits, included in vh_tb_tests

// Reads of the loaded classes, kept here rather than passed by reference
vh_tb_txn busy_reads[$];
int busy_next;

// Keep every node of the given classes at a depth of reads, each to a line of its own
function void keep_loaded(bit [3:0] classes, int depth);
  for (int n = 0; n < VH_RQ_N; n++) begin
    if (!classes[nd[n].qos]) continue;
    while (nd[n].outstanding() < depth) begin
      line_t l = env.line_at(busy_next % 1024, 200 + busy_next / 1024);
      busy_next++;
      if (n < VH_CORE_N) busy_reads.push_back(nd[n].read_shared(l));
      else busy_reads.push_back(nd[n].read_nosnp(addr_of(l), VH_SIZE_LINE));
    end
  end
endfunction

// QOS_AGING written 0 is stored as 1, so class 0 reads are granted while classes 1 to 3 keep
// every tracker busy and keep retrying
task t_qos_aging_zero();
  vh_tb_txn low[$];
  bit [31:0] v;
  bit err;
  int waiting = 0;
  longint low_at;
  longint low_done = -1;
  busy_reads.delete();
  busy_next = 0;
  start();

  env.apb_write_resp(VH_REG_QOS_AGING, 32'h0, 4'hf, v, err);
  expect_that(!err, "write of 0 to QOS_AGING answered PSLVERR");
  expect_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING after a write of 0");
  env.apb_write_resp(VH_REG_GRANT_RECLAIM, 32'h0, 4'hf, v, err);
  expect_that(!err, "write of 0 to GRANT_RECLAIM answered PSLVERR");
  expect_reg(VH_REG_GRANT_RECLAIM, 32'h100, "GRANT_RECLAIM after a write of 0");
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);

  // Class 0 has no share, so it lives on the pool of four that classes 1 to 3 also want
  env.apb_write(VH_REG_QOS_SHARE, 32'h1414_1400);
  foreach (nd[n]) begin
    nd[n].qos = (n < 4) ? 2'd0 : 2'(1 + n % 3);
    nd[n].l2_ways = 1000;
  end
  env.mem.rd_lat_min = 200;
  env.mem.rd_lat_max = 400;

  for (longint stop_at = env.now + 2000; env.now < stop_at;) begin
    keep_loaded(4'b1110, 4);
    @(posedge env.vif.clk);
  end
  low_at = env.now;
  for (int n = 0; n < 4; n++)
    for (int k = 0; k < 4; k++) begin
      line_t l = env.line_at(k * 4 + n, 190);
      low.push_back(nd[n].read_shared(l));
    end

  // The high classes stay topped up until class 0 is done or the limit passes
  while (env.now - low_at < 30000) begin
    bit busy = 0;
    foreach (low[i]) if (!low[i].done) busy = 1;
    if (!busy) begin
      low_done = env.now;
      break;
    end
    keep_loaded(4'b1110, 4);
    @(posedge env.vif.clk);
  end
  foreach (busy_reads[i]) if (busy_reads[i].wait_grant) waiting++;
  $display(
      "qos_aging_zero: class 0 done %0d cycles after it started, %0d reads of classes 1 to 3 issued, %0d of them waiting for a grant then",
      low_done < 0 ? -1 : low_done - low_at, busy_reads.size(), waiting);
  expect_that(low_done >= 0, $sformatf(
              "class 0 reads not done 30,000 cycles after they started, with classes 1 to 3 busy"));
  expect_that(waiting > 0, "classes 1 to 3 had no retried read waiting when class 0 finished");
  begin
    int retried = 0;
    foreach (low[i]) if (low[i].retries > 0) retried++;
    expect_that(retried > 0, "no class 0 read was retried, so class 0 never waited for a grant");
  end

  // Everything retried is granted once the load stops
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  for (longint stop_at = env.now + 60000; env.now < stop_at;) begin
    bit busy = 0;
    foreach (busy_reads[i]) if (!busy_reads[i].done) busy = 1;
    if (!busy) break;
    @(posedge env.vif.clk);
  end
  foreach (busy_reads[i])
    expect_that(busy_reads[i].done, $sformatf("%s never completed", busy_reads[i].describe()));
  foreach (nd[n])
    expect_that(
        nd[n].grant_count == nd[n].retry_count, $sformatf(
        "node %0d got %0d RetryAck and %0d PCrdGrant", n, nd[n].retry_count, nd[n].grant_count));
  expect_count(VH_EV_GRANT_RECLAIM, 0, "grant order with QOS_AGING at its floor");
  expect_count(VH_EV_LATE_GRANT, 0, "grant order with QOS_AGING at its floor");
  settle();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  env.finish();
endtask

// A demand read rewrites an uncorrectable chunk of a dirty LLC line poisoned, with good check
// bits, so later readers and memory see the poison and no further error
task t_lld_dirty_ue_read();
  int set = 44;
  line_t x = env.line_at(set, 31);
  int way;
  ldata_t d;
  lpsn_t p;
  vh_tb_txn t;
  bit [VH_CHUNK_CW-1:0] bad;
  bit [VH_CHUNK_CW-1:0] now;
  start();
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  way = env.arrays.llt_way(x);
  expect_that(way >= 0 && env.arrays.llc_dirty(x),
              "backdoor: written-back line not dirty in the LLC");

  env.arrays.lld_flip(set, way, 1, 2, 10);
  env.arrays.lld_flip(set, way, 1, 2, 11);
  bad = env.arrays.lld_chunk(set, way, 1, 2);
  clear_log();
  d = env.chk.current(x);
  p = env.chk.current_psn(x) | 8'h40;
  env.chk.home_end(x, d, p, env.now);

  t = nd[1].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == p, $sformatf(
              "first read of the bad chunk has poison %b, expected %b", t.psn, p));
  settle();
  now = env.arrays.lld_chunk(set, way, 1, 2);
  expect_that(now[LLD_POISON_BIT], "uncorrectable chunk of a dirty line not rewritten poisoned");
  expect_that(now[63:0] == bad[63:0], "rewritten chunk does not keep the data bits as read");
  expect_count(VH_EV_LLD_UE, 1, "first read of a dirty line with a bad chunk");
  expect_log(VH_EV_LLD_UE, 32'(set) << 11, {4'(way), 1'b0, 1'b1, 2'd2, 8'h0}, 16'hf700,
             "first read of a dirty line with a bad chunk");

  // The check bits are good again, so nothing more is counted
  t = nd[2].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == p, $sformatf("second read has poison %b, expected %b", t.psn, p));
  expect_count(VH_EV_LLD_UE, 1, "second read of the rewritten line");
  expect_count(VH_EV_LLD_CE, 0, "second read of the rewritten line");
  expect_that(env.arrays.llc_dirty(x), "rewritten line no longer dirty in the LLC");

  t = nd[32].clean_shared(x);
  env.wait_done(t);
  expect_that(env.mem.psn.exists(x) && env.mem.psn[x] == p, "poisoned chunk did not reach memory");
  env.finish();
endtask

// A clean LLC line with an uncorrectable chunk that the scrubber finds and a demand read then
// meets before the drop pass is counted and logged once
task t_lld_clean_ue_once();
  int set = 12;
  line_t lines[VH_WAY_N];
  line_t x;
  int way = VH_WAY_N;
  int logged = 0;
  int reads;
  bit [31:0] v;
  bit [31:0] count;
  vh_tb_txn t;
  longint limit;
  start();

  // A full set of clean lines, so the pass still has 15 ways to read after the bad one
  for (int k = 0; k < VH_WAY_N; k++) begin
    lines[k] = env.line_at(set, 60 + k);
    own_clean(k, lines[k]);
    writeback(k, lines[k], WB_CLEAN);
  end
  settle();
  foreach (lines[k]) begin
    int w = env.arrays.llt_way(lines[k]);
    expect_that(w >= 0, $sformatf("backdoor: line %h not in the LLC", lines[k]));
    if (w >= 0 && w < way) begin
      way = w;
      x   = lines[k];
    end
  end
  env.arrays.lld_flip(set, way, 0, 1, 3);
  env.arrays.lld_flip(set, way, 0, 1, 4);
  clear_log();

  // The demand read goes out as soon as the scrubber's event is counted
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
  limit = env.now + 5000;
  do begin
    env.reg_read(env.err_cnt_addr(VH_EV_LLD_UE), v);
  end while (v == 0 && env.now < limit);
  expect_that(v == 1, $sformatf("scrubber did not count the bad chunk in 5,000 cycles (%0d)", v));
  reads = rd_count(x);
  t = nd[20].read_shared(x);
  env.wait_done(t);
  settle();
  env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
  settle();
  expect_that(rd_count(x) == reads + 1, "read of the bad clean line did not go to memory");
  expect_that(env.arrays.llt_way(x) < 0, "clean line with an uncorrectable chunk still in the LLC");

  expect_count(VH_EV_LLD_UE, 1, "bad chunk found by the scrubber and then by a demand read");
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), v);
    if (v[4:0] == 5'(VH_EV_LLD_UE)) logged++;
  end
  expect_that(logged == 1, $sformatf("%0d LLD_UE records in the log, expected 1", logged));
  expect_log(VH_EV_LLD_UE, 32'(set) << 11, {4'(way), 1'b0, 1'b0, 2'd1, 8'h0}, 16'hf700,
             "bad chunk of a clean line");
  env.finish();
endtask

// QOS_AGING written 0 keeps 1, and every class is then served while class 3 alone would
// take every grant
task t_qos_aging_zero_load();
  bit [31:0] v;
  bit err;
  int depth[4] = '{6, 6, 6, 12};
  int issued = 0;
  int first[$];
  int bound = 20000;
  longint start_at;
  bit waiting;
  start();
  env.apb_write_resp(VH_REG_QOS_AGING, 32'h0, 4'hf, v, err);
  expect_that(!err, "write of 0 to QOS_AGING returned PSLVERR");
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.mem.rd_lat_min = 300;
  env.mem.rd_lat_max = 600;
  foreach (nd[n]) begin
    nd[n].qos = 2'(n % 4);
    nd[n].l2_ways = 1000;
  end
  load.delete();

  // The first six requests of every node below class 3 must finish while the load runs
  start_at = env.now;
  do begin
    for (int n = 0; n < VH_RQ_N; n++)
    while (nd[n].outstanding() < depth[n%4]) begin
      line_t l = env.line_at(issued % 1024, 200 + issued / 1024);
      vh_tb_txn t;
      if (n < VH_CORE_N) t = nd[n].read_shared(l);
      else t = nd[n].read_nosnp(addr_of(l), VH_SIZE_LINE);
      if (n % 4 != 3 && env.now == start_at) first.push_back(load.size());
      load.push_back(t);
      issued++;
    end
    @(posedge env.vif.clk);
    waiting = 0;
    foreach (first[i]) if (!load[first[i]].done) waiting = 1;
  end while (waiting && env.now - start_at < bound);

  foreach (first[i])
    expect_that(load[first[i]].done, $sformatf(
                "%s in class %0d not done %0d cycles after it was issued under class 3 load%s",
                load[first[i]].describe(),
                load[first[i]].qos,
                bound,
                load[first[i]].wait_grant ? ", still waiting for a grant" : ""
                ));
  report_classes("QOS_AGING 0");
  expect_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING after a write of 0");
  env.wait_all(load);
  foreach (nd[n])
    expect_that(
        nd[n].grant_count == nd[n].retry_count, $sformatf(
        "node %0d got %0d RetryAck and %0d PCrdGrant", n, nd[n].retry_count, nd[n].grant_count));
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  settle();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  env.finish();
endtask

// A demand read of a dirty LLC line with an uncorrectable chunk gets it poisoned, and the
// chunk is rewritten poisoned with good check bits, so a second read counts nothing more
task t_llc_dirty_ue_demand();
  line_t x = env.line_at(984, 40);
  int way;
  int set;
  lpsn_t p;
  vh_tb_txn t;
  start();
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  settle();
  way = env.arrays.llt_way(x);
  set = env.arrays.set_of(x);
  expect_that(way >= 0, "backdoor: written-back line not found in the LLC tags");
  env.arrays.lld_flip(set, way, 1, 1, 9);
  env.arrays.lld_flip(set, way, 1, 1, 10);
  clear_log();

  // Chunk 1 of beat 1 is chunk 5 of the line
  p = env.chk.current_psn(x) | 8'h20;
  env.chk.home_end(x, env.chk.current(x), p, env.now);
  t = nd[1].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == p, $sformatf("read of a dirty line with a bad chunk has poison %b", t.psn));
  settle();
  expect_count(VH_EV_LLD_UE, 1, "dirty LLC line with an uncorrectable chunk");
  expect_log(VH_EV_LLD_UE, 32'(set) << 11, {4'(way), 1'b0, 1'b1, 2'd1, 8'h0}, 16'hf700,
             "dirty LLC line with an uncorrectable chunk");
  expect_that(env.arrays.llt_way(x) == way && env.arrays.llc_dirty(x),
              "dirty LLC line with an uncorrectable chunk not kept dirty in its way");
  expect_that(env.arrays.lld_chunk(set, way, 1, 1) [LLD_POISON_BIT],
              "uncorrectable chunk not rewritten poisoned after a demand read");

  read_expect(2, x, VH_ST_SC, env.home_id, "second read of the rewritten line");
  expect_count(VH_EV_LLD_UE, 1, "second read of the rewritten line");
  expect_count(VH_EV_LLD_CE, 0, "second read of the rewritten line");
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  expect_that(env.mem.psn.exists(x) && env.mem.psn[x] == p, "poisoned chunk did not reach memory");
  env.finish();
endtask

// A clean LLC line with an uncorrectable chunk, found by the scrubber while a ReadUnique of
// it waits for a slow SnpResp and then reads the same chunk. The error is counted and
// logged once. Each round starts from reset, so the walk reaches the set at the same cycle
// after enable, and the read is sent at a different offset from that cycle.
task t_llc_clean_ue_once();
  int set = 2;
  int found_at = -1;
  int both = 0;
  line_t x = env.line_at(set, 40);
  for (int round = 0; round < 14; round++) begin
    int offset = (round == 0) ? 0 : -30 + 4 * (round - 1);
    int way;
    int ue;
    int logged;
    bit [31:0] hits0;
    bit [31:0] hits1;
    bit [31:0] v;
    longint enabled_at;
    longint ue_at = -1;
    longint deadline;
    bit reached;
    string note;
    vh_tb_txn t;
    start();
    own_clean(0, x);
    writeback(0, x, WB_CLEAN);
    read_expect(1, x, VH_ST_SC, env.home_id, "sharer setup from the LLC");
    settle();
    way = env.arrays.llt_way(x);
    expect_that(way >= 0, "backdoor: written-back line not found in the LLC tags");
    env.arrays.lld_flip(set, way, 0, 2, 3);
    env.arrays.lld_flip(set, way, 0, 2, 4);
    nd[1].snp_delay_min = 300;
    nd[1].snp_delay_max = 300;
    clear_log();
    env.reg_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_LLC_HIT), hits0);
    env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
    enabled_at = env.now;

    // Round 0 finds the cycle at which the scrubber counts the error
    t = null;
    deadline = env.now + 2000;
    while (env.now < deadline && (round == 0 ? ue_at < 0 : (t == null || !t.done))) begin
      if (round > 0 && t == null && env.now >= enabled_at + found_at + offset)
        t = nd[5].read_unique(x);
      if (ue_at < 0) begin
        env.reg_read(env.err_cnt_addr(VH_EV_LLD_UE), v);
        if (v != 0) ue_at = env.now;
      end else @(posedge env.vif.clk);
    end
    expect_that(ue_at >= 0, $sformatf("round %0d: uncorrectable chunk never counted", round));
    if (round == 0) begin
      found_at = int'(ue_at - enabled_at);
      $display("llc_clean_ue_once: the scrubber counts the error %0d cycles after enable",
               found_at);
    end else expect_that(t != null && t.done, $sformatf("round %0d: ReadUnique not done", round));
    env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0000);
    settle();
    env.reg_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_LLC_HIT), hits1);
    read_count(VH_EV_LLD_UE, ue);
    log_entries(VH_EV_LLD_UE, logged);

    // Counted before the read passed the directory, and the read still hit the line
    // The read's own data access waits for the slow SnpResp, so a count at the scrubber's
    // cycle is the scrubber's, and a hit at the directory means the read reached it too
    reached = round > 0 && hits1 != hits0 && ue_at <= enabled_at + found_at + 8;
    if (reached) both++;
    note = reached ? ", both saw the chunk" : "";
    expect_that(ue == 1 && logged == 1, $sformatf(
                "round %0d (read %0d cycles from the scrubber's count%s): LLD_UE counted %0d, logged %0d",
                round,
                offset,
                note,
                ue,
                logged
                ));
    nd[1].snp_delay_min = 0;
    nd[1].snp_delay_max = 4;
  end
  $display("llc_clean_ue_once: %0d rounds had the scrubber count the chunk before the read hit it",
           both);
  expect_that(both > 0, "no round had the scrubber and the read both reach the bad chunk");
  env.finish();
endtask

// The LLC-hit latency target holds with a single-bit error in the tag word of the hit way
// and in one chunk of the line. Each error is corrected, written back and counted, and the
// data reaches the requester unchanged.
task t_lat_llc_hit_ecc();
  longint worst = 0;
  int lines = 8;
  int llt_ce;
  start();
  clear_log();
  for (int k = 0; k < lines; k++) begin
    line_t x = env.line_at(1000 + k, 13);
    int set = 1000 + k;
    int way;
    int beat = k % 2;
    int chunk = (k / 2) % 4;
    bit [LLT_FIELD_W-1:0] tag_good;
    bit [VH_CHUNK_CW-1:0] chunk_good;
    vh_tb_txn t;
    longint lat;
    int prior;
    own_dirty(0, x);
    writeback(0, x, WB_DIRTY);
    settle();
    way = env.arrays.llt_way(x);
    expect_that(way >= 0, $sformatf("line %h not in the LLC", x));
    if (way < 0) continue;
    tag_good   = env.arrays.llt_field(set, way);
    chunk_good = env.arrays.lld_chunk(set, way, beat, chunk);
    env.arrays.llt_flip(set, way, (3 * k) % 27);
    env.arrays.lld_flip(set, way, beat, chunk, (7 * k + 5) % 64);
    env.cycles(50);
    prior = rd_count(x);
    t = nd[1+k].read_shared(x);
    env.wait_done(t);
    expect_grant(t, VH_ST_SC, "LLC-hit read with correctable errors");
    expect_src(t, env.home_id, "LLC-hit read with correctable errors");
    expect_that(rd_count(x) == prior, "LLC-hit read with correctable errors went to memory");
    expect_that(t.psn == 0, $sformatf("LLC-hit read with correctable errors has poison %b", t.psn));
    lat = t.t_first_data - env.req_time[(1+k)*256+int'(t.txnid)];
    env.note($sformatf("LLC-hit latency with correctable errors %0d", lat));
    if (lat > worst) worst = lat;
    env.cycles(50);
    expect_that(env.arrays.llt_field(set, way) == tag_good, $sformatf(
                "LLC tag of set %0d way %0d not written back corrected", set, way));
    expect_that(env.arrays.lld_chunk(set, way, beat, chunk) == chunk_good, $sformatf(
                "LLC data of set %0d way %0d beat %0d chunk %0d not written back corrected",
                set,
                way,
                beat,
                chunk
                ));
  end
  $display("FIGURE llc_hit_latency_ecc %0d cycles target <= 14", worst);
  expect_that(worst <= 14, $sformatf(
              "LLC-hit latency with correctable errors %0d cycles over the target of 14", worst));
  expect_count(VH_EV_LLD_CE, lines, "LLC data correctable errors, one bad beat per line");
  read_count(VH_EV_LLT_CE, llt_ce);
  expect_that(llt_ce == lines, $sformatf(
              "ERR_CNT[LLT_CE] is %0d for %0d tag words with one error each", llt_ce, lines));
  expect_count(VH_EV_LLD_UE, 0, "LLC data with single-bit errors");
  expect_count(VH_EV_LLT_UE, 0, "LLC tags with single-bit errors");
  expect_count(VH_EV_UNCONTAINED, 0, "single-bit errors");
  env.finish();
endtask

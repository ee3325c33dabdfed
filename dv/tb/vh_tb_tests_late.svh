// Late back-invalidation answers, B errors beside the back-invalidation buffer and SF tag
// copies, included in vh_tb_tests

// Late SnpResp on a reused back-invalidation entry
// ---------------------------------------------------------------------------

// Core 5 holds every line of one SF set and reads new lines of it, so that each miss
// back-invalidates one of its own lines. It holds back the answer to the first of them
// until that entry snoops it again with the same HTID (or has been used four more times),
// then sends the late SnpResp and leaves the newer snoop unanswered. The newer job must not
// take the late answer as its own, so every line core 5 still holds stays listed and a
// ReadUnique of another core invalidates it.
task t_bi_late_resp_reuse();
  int set = 845;
  int tick = 64;
  int holder = 5;
  int tag = 60;
  int misses = 0;
  int strays;
  line_t held[$];
  vh_tb_txn t;
  start();
  set_timeout(tick, 15);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'd3);
  fill_sf_set(holder, set, 20, 0, held);
  env.apb_write(env.err_cnt_addr(VH_EV_RSP_STRAY), 32'h0);

  // Misses of the holder's own set, one at a time
  nd[holder].late_bi_state = 1;
  while (nd[holder].late_bi_state != 3 && misses < 120) begin
    line_t l = env.line_at(set, tag);
    t = nd[holder].read_shared(l);
    held.push_back(l);
    tag++;
    misses++;
    env.wait_done(t);
    env.cycles(env.rng.range(0, 40));
  end
  expect_that(nd[holder].late_bi_state == 3, $sformatf(
              "entry %0d of the held back-invalidation did not snoop core %0d again in %0d misses",
              nd[holder].late_bi.htid[2:0],
              holder,
              misses
              ));
  $display(
      "bi_late_resp_reuse: late SnpResp for line %h with HTID %h, %0d cycles after its snoop, while HTID %h snoops line %h (%0d misses, %0d later uses of the entry)",
      nd[holder].late_bi.line, nd[holder].late_bi.htid,
      nd[holder].late_bi_at - nd[holder].bi_seen_at[0], nd[holder].lost_bi.htid,
      nd[holder].lost_bi.line, misses, nd[holder].late_bi_reuses);

  // Time for the newer job to time out and put the holder back
  while (env.now < nd[holder].lost_bi_at + 5 * tick + 500) @(posedge env.vif.clk);
  settle();
  read_count(VH_EV_RSP_STRAY, strays);
  $display("bi_late_resp_reuse: ERR_CNT[RSP_STRAY] %0d", strays);

  // Every line the holder still has must be listed
  foreach (held[k]) begin
    if (nd[holder].state(held[k]) == VH_ST_I) continue;
    t = nd[9].read_unique(held[k]);
    env.wait_done(t);
    expect_that(nd[holder].state(held[k]) == VH_ST_I, $sformatf(
                "core %0d still holds line %h after a ReadUnique of core 9%s",
                holder,
                held[k],
                held[k] == nd[holder].lost_bi.line ? ", the line of the newer snoop" : ""
                ));
    writeback(9, held[k], WB_EVICT);
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_BI_TIMEOUT, 32'(VH_RST_BI_TIMEOUT));
  env.finish();
endtask

// B error while the line is in the back-invalidation buffer
// ---------------------------------------------------------------------------

// The only sharer of a failed victim line upgrades to UD and writes the line before the B
// response. Its SF way is then evicted, and it answers the back-invalidation with its dirty
// data at the given offset from the B response, or never when lose is set. The B response
// thus arrives while the line and its newest data are in the back-invalidation buffer or
// still with the core. Reads afterwards must see that data or poison, and no core may hold
// the line dirty beside a dirty LLC copy. The one exception is a core that never answers. Its
// job and data run time out, the line goes into the LLC dirty with every chunk poisoned, and
// the core is owner again in UD.
task berr_bi_round(int round, int offset, bit lose);
  int set = 720 + round;
  int reader = 20;
  int berrs;
  line_t v;
  longint due;
  longint limit;
  ldata_t d;
  vh_tb_txn t;
  vh_tb_txn reads[$];
  string what;
  string llc;
  what = lose ? $sformatf("round %0d (snoop never answered)", round) :
      $sformatf("round %0d (answer %0d cycles from the B response)", round, offset);
  read_count(VH_EV_AXI_BERR, berrs);
  sc_victim_berr(set, reader, 2500, v, due);

  t = nd[reader].upgrade(v);
  env.wait_done(t);
  expect_grant(t, VH_ST_UD, {what, ": Upgrade of a line whose write is in the write queue"});
  if (!is_unique(nd[reader].state(v))) return;
  nd[reader].write_local(v);
  d = nd[reader].lines[v].data;

  // The other lines get a second sharer, so the SF prefers the failed line as victim
  nd[22].l2_ways = 1000;
  for (int k = 0; k < VH_WAY_N; k++)
    if (env.line_at(set, 30 + k) != v)
      reads.push_back(nd[22].read_shared(env.line_at(set, 30 + k)));
  env.wait_all(reads);

  // Misses of the set until the failed line is back-invalidated
  nd[reader].hold_bi_line  = v;
  nd[reader].hold_bi_valid = 1;
  for (int k = 0; k < VH_WAY_N && nd[reader].hold_bi_valid && env.now < due - 100; k++) begin
    t = nd[23].read_shared(env.line_at(set, 60 + k));
    env.wait_done(t);
    env.cycles(10);
  end
  expect_that(!nd[reader].hold_bi_valid, $sformatf(
              "%s: line %h not back-invalidated before its B response", what, v));
  if (nd[reader].hold_bi_valid) begin
    nd[reader].hold_bi_valid = 0;
    return;
  end

  if (!lose) begin
    while (env.now < due + offset) @(posedge env.vif.clk);
    nd[reader].serve_snoop(nd[reader].lost_bi);
  end
  limit = env.now + 4000;
  while (env.mem.berr_seen == 0 && env.now < limit) @(posedge env.vif.clk);
  expect_that(env.mem.berr_seen > 0, {what, ": no B error"});
  env.cycles(300);
  if (lose) while (env.now < nd[reader].lost_bi_at + 32 * 256 + 500) @(posedge env.vif.clk);
  settle();
  llc = "misses";
  if (env.arrays.llt_way(v) >= 0) llc = env.arrays.llc_dirty(v) ? "dirty" : "clean";
  $display("berr_bi_buffer: %s, line %h, LLC %s, core %0d holds %s", what, v, llc, reader, st_name(
           nd[reader].state(v)));

  // A dirty LLC copy means no core holds the line dirty, except a silent owner beside its
  // poisoned fill
  if (lose)
    expect_that(env.arrays.llc_dirty(v) && env.arrays.llc_poison(v) == '1 && nd[reader].state(v
                ) == VH_ST_UD, $sformatf(
                "%s: line %h is %s in the LLC with poison %b and core %0d holds it %s, expected a dirty poisoned LLC copy and UD",
                what,
                v,
                llc,
                env.arrays.llc_poison(
                    v
                ),
                reader,
                st_name(
                    nd[reader].state(v)
                )
                ));
  else
    expect_that(!(env.arrays.llc_dirty(v) && is_dirty(nd[reader].state(v))), $sformatf(
                "%s: line %h dirty in the LLC while core %0d holds it %s",
                what,
                v,
                reader,
                st_name(
                    nd[reader].state(v)
                )
                ));
  read_poison_or(21, v, d, 0, {what, ": ReadShared"});
  settle();
  read_poison_or(33, v, d, 1, {what, ": ReadNoSnp"});
  t = nd[24].read_unique(v);
  t.allow_ud = 1;
  env.wait_done(t);
  for (int n = 0; n < VH_CORE_N; n++)
    expect_that(n == 24 || nd[n].state(v) == VH_ST_I, $sformatf(
                "%s: core %0d holds line %h in %s after a ReadUnique of core 24",
                what,
                n,
                v,
                st_name(
                    nd[n].state(v)
                )
                ));
  settle();
  expect_count(VH_EV_AXI_BERR, berrs + 1, {what, ": victim write with a B error"});
  env.mem.berr_seen = 0;
  restore_memory_latency();
endtask

task t_berr_bi_buffer();
  int seed = 1;
  int round = 0;
  void'($value$plusargs("seed=%d", seed));
  start();
  set_timeout(256, 15);
  for (int k = 0; k < 11; k++) begin
    int offset;
    case (k)
      0: offset = -40;
      1: offset = -8;
      2: offset = -4;
      3: offset = -2;
      4: offset = -1;
      5: offset = 0;
      6: offset = 1;
      7: offset = 2;
      8: offset = 4;
      9: offset = 8;
      default: offset = 40;
    endcase
    // The second seed shifts every offset by one cycle
    berr_bi_round(round, offset + (seed + 1) % 2, 0);
    round++;
  end
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// The same with the back-invalidation never answered, so its timeout puts the core back
task t_berr_bi_buffer_lost();
  start();
  set_timeout(256, 15);
  berr_bi_round(11, 0, 1);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// One SF tag copy uncorrectable
// ---------------------------------------------------------------------------

// Two bits flipped in one copy of the tag word of a line held M by core 3. The way is rebuilt
// from the other copy, so a read is still forwarded by core 3, the error counts SF_CE once
// and nothing is uncontained. Each copy is tried on its own set.
task t_sf_tag_copy_error();
  int base = 762;
  start();
  for (int copy = 0; copy < 2; copy++) begin
    int set = base + copy;
    line_t x = env.line_at(set, 5);
    bd_word_t fresh[VH_WAY_N];
    int way = -1;
    string what = $sformatf("SF tag copy %0d bad", copy);
    for (int w = 0; w < VH_WAY_N; w++) fresh[w] = env.arrays.sf_field(copy, set, w);
    own_dirty(3, x);
    settle();
    for (int w = 0; w < VH_WAY_N; w++)
    if (way < 0 && env.arrays.sf_field(copy, set, w) != fresh[w]) way = w;
    expect_that(way >= 0, "backdoor: the fill changed no SF tag way in its set");
    if (way < 0) break;
    env.arrays.sf_flip(copy, set, way, 0);
    env.arrays.sf_flip(copy, set, way, 1);
    clear_log();
    env.apb_write(env.err_cnt_addr(VH_EV_SF_CE), 32'h0);

    read_expect(7, x, VH_ST_SC, 3, what);
    expect_that(
        nd[3].state(x) == VH_ST_SD, $sformatf(
        "%s: core 3 holds line %h in %s after forwarding it", what, x, st_name(nd[3].state(x))));
    settle();
    expect_count(VH_EV_SF_CE, 1, what);
    expect_count(VH_EV_SF_UE_TAG, 0, what);
    expect_count(VH_EV_UNCONTAINED, 0, what);
    expect_log(VH_EV_SF_CE, 32'(set) << 11, 16'(way), 16'h000f, what);

    // The rebuilt copy reads clean
    read_expect(8, x, VH_ST_SC, 3, {what, ", second read"});
    settle();
    expect_count(VH_EV_SF_CE, 1, {what, ", second read"});
  end
  env.finish();
endtask

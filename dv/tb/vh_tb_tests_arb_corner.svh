// Arbiter corners around reclaims, late grants, the acceptance limits and the QoS registers

localparam int CORNER_RECLAIM = 32'h100;

// PCrdGrants as they leave, sampled at the falling edge so that the cycle matches the REQ side
longint corner_grant_at[$];
int corner_grant_node[$];
int corner_grant_class[$];
// Delay from the due cycle of a reclaim to the next PCrdGrant, per resend offset
string corner_table;
int corner_lates;

task corner_watch();
  fork
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n && env.vif.rsp_out_valid) begin
        rsp_t r = rsp_unpack(env.vif.rsp_out_flit);
        if (r.opc == VH_RSP_PCRD_GRANT) begin
          corner_grant_at.push_back(env.now);
          corner_grant_node.push_back(int'(r.tgt));
          corner_grant_class.push_back(int'(r.qos));
        end
      end
    end
  join_none
endtask

function longint corner_last_grant(int n);
  for (int i = corner_grant_at.size() - 1; i >= 0; i--)
  if (corner_grant_node[i] == n) return corner_grant_at[i];
  return -1;
endfunction

// Cycle in which the REQ port takes the last flit of the request
function longint corner_arrival(vh_tb_txn t);
  return env.req_time[t.node*256+int'(t.txnid)];
endfunction

task corner_until(longint cycle);
  while (env.now < cycle) @(posedge env.vif.clk);
endtask

// Send a held credited resend so that the port takes it in the given cycle
task corner_resend_at(int n, longint cycle, output vh_tb_txn t);
  corner_until(cycle);
  nd[n].hold_grants = 0;
  t = nd[n].held_grants.pop_front();
  nd[n].send_req(t);
  @(posedge env.vif.clk);
  while (corner_arrival(t) < cycle) @(posedge env.vif.clk);
endtask

task corner_wait_retry(vh_tb_txn t, int count, string what);
  longint t0 = env.now;
  while (t.retries < count && env.now - t0 < 400) @(posedge env.vif.clk);
  expect_that(t.retries == count, $sformatf(
              "%s: %0d RetryAck to node %0d, expected %0d", what, t.retries, t.node, count));
endtask

// One class 0 read freed, and the PCrdGrant it lets out to node n
task corner_grant_to(int n, string what, output longint left);
  int earlier = corner_grant_at.size();
  longint t0 = env.now;
  order_release(0);
  while (corner_last_grant(
      n
  ) < 0 || corner_grant_at.size() == earlier) begin
    @(posedge env.vif.clk);
    if (env.now - t0 > 400) break;
  end
  left = corner_last_grant(n);
  expect_that(corner_grant_at.size() == earlier + 1 && corner_grant_node[earlier] == n, $sformatf(
              "%s: %0d PCrdGrants after a free, expected one to node %0d",
              what,
              corner_grant_at.size() - earlier,
              n
              ));
endtask

// Every tracker held by a class 0 read, every share 0, so that a free tracker is exactly one
// grant or one acceptance
task corner_begin(string name);
  vh_tb_txn ts[$];
  order_name = name;
  order_next_line = 0;
  order_hold.delete();
  corner_grant_at.delete();
  corner_grant_node.delete();
  corner_grant_class.delete();
  corner_table = "";
  corner_lates = 0;
  start();
  set_timeout(16'hffff, 15);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.apb_write(VH_REG_QOS_AGING, 32'd255);
  env.apb_write(VH_REG_GRANT_RECLAIM, CORNER_RECLAIM);
  foreach (nd[n]) nd[n].l2_ways = 1000;
  corner_watch();
  for (int k = 0; k < 64; k++) ts.push_back(order_read(k % VH_CORE_N, 0));
  env.wait_all(ts);
  foreach (ts[i]) expect_that(ts[i].retries == 0, $sformatf("%s: fill read retried", name));
endtask

task corner_end(int reclaims, int late);
  env.cycles(50);
  while (order_hold.size() > 0) begin
    vh_tb_txn t = order_hold.pop_front();
    env.wait_done(t);
    t.no_ack = 0;
    nd[t.node].send_ack(t);
    env.cycles(1);
  end
  settle();
  expect_count(VH_EV_GRANT_RECLAIM, reclaims, order_name);
  expect_count(VH_EV_LATE_GRANT, late, order_name);
  $display("NOTE %s offset/outcome/delay:%s", order_name, corner_table);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'(VH_RST_GRANT_RECLAIM));
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  env.apb_write(VH_REG_QOS_SHARE, {4{1'b0, VH_RST_QOS_SHARE}});
  env.finish();
endtask

// Node a holds one class 1 grant and node w (class 3) waits for the tracker behind it. The
// resend of a arrives offset cycles after the last cycle that surely finds the grant. Returns
// whether the grant was reclaimed, and the cycles from the reclaim due to the grant to w.
task corner_same_round(int a, int w, int offset, output bit late, output longint delay);
  vh_tb_txn ta;
  vh_tb_txn tw;
  vh_tb_txn resend;
  longint left;
  longint due;
  longint arrived;
  longint t0;
  int grants;
  int reclaimed;
  int lates;
  string what = $sformatf("%s offset %0d", order_name, offset);

  read_count(VH_EV_GRANT_RECLAIM, reclaimed);
  read_count(VH_EV_LATE_GRANT, lates);
  nd[a].qos = 2'd1;
  nd[a].hold_grants = 1;
  ta = order_read(a, 1);
  corner_wait_retry(ta, 1, what);
  corner_grant_to(a, what, left);
  due = left + CORNER_RECLAIM + 3;
  nd[w].qos = 2'd3;
  tw = order_read(w, 3);
  corner_wait_retry(tw, 1, what);
  grants = corner_grant_at.size();

  // Resend
  corner_resend_at(a, left + CORNER_RECLAIM + offset, resend);
  arrived = corner_arrival(resend);
  offset = int'(arrived - left - CORNER_RECLAIM);
  t0 = env.now;
  while (!resend.done && resend.retries < 2 && env.now - t0 < 600) @(posedge env.vif.clk);
  late = resend.retries >= 2;
  corner_lates += late;
  expect_that(resend.done || late, $sformatf("%s: resend got no answer", what));
  if (offset <= 0)
    expect_that(!late, $sformatf(
                "%s: resend arriving in cycle %0d, %0d cycles before the reclaim due in %0d, was retried",
                what,
                arrived,
                due - arrived,
                due
                ));
  if (offset >= 2)
    expect_that(late, $sformatf(
                "%s: resend arriving in cycle %0d was accepted, after the grant was reclaimed in %0d",
                what,
                arrived,
                due
                ));

  // The freed tracker goes to w, or a free lets it out
  delay = -1;
  if (late) begin
    t0 = env.now;
    while (corner_grant_at.size() == grants && env.now - t0 < 400) @(posedge env.vif.clk);
    expect_that(corner_grant_at.size() > grants && corner_grant_node[grants] == w, $sformatf(
                "%s: no PCrdGrant to node %0d after the reclaim", what, w));
    if (corner_grant_at.size() > grants) delay = corner_grant_at[grants] - due;
    expect_that(delay >= 0, $sformatf(
                "%s: PCrdGrant in cycle %0d, before the reclaim due in %0d",
                what,
                corner_grant_at[grants],
                due
                ));
    env.wait_done(tw);
    nd[a].hold_grants = 0;
    corner_grant_to(a, what, left);
    env.wait_done(resend);
  end else begin
    expect_that(corner_grant_at.size() == grants, $sformatf(
                "%s: PCrdGrant with the grant of node %0d taken", what, a));
    corner_grant_to(w, what, left);
    env.wait_done(tw);
  end
  expect_count(VH_EV_GRANT_RECLAIM, reclaimed + late, what);
  expect_count(VH_EV_LATE_GRANT, lates + late, what);
  corner_table = {corner_table, $sformatf(" %0d/%s/%0d", offset, late ? "late" : "used", delay)};
endtask

// A resend of the same requester and class at every offset around the reclaim. The delay from
// the reclaim to the next grant must not change between late rounds, except by the one cycle
// that a resend deciding in the reclaim cycle holds it back.
task t_arb_reclaim_same_key();
  bit late;
  longint delay;
  longint base;
  corner_begin("arb_reclaim_same_key");
  corner_same_round(5, 7, 12, late, base);
  for (int offset = -3; offset <= 8; offset++) begin
    corner_same_round(5 + offset + 3, 20, offset, late, delay);
    if (late)
      expect_that(delay == base || (offset < 4 && delay == base + 1), $sformatf(
                  "arb_reclaim_same_key offset %0d: next grant %0d cycles after the reclaim due, %0d when no resend is near",
                  offset,
                  delay,
                  base
                  ));
  end
  corner_end(corner_lates, corner_lates);
endtask

// Node a holds one class 1 grant, node c a younger class 2 grant that it resends near the
// reclaim of a, and node b a class 0 resend whose grant was reclaimed long before. Node w
// (class 3) waits for the tracker that the reclaim of a frees.
task corner_other_round(int a, int b, int c, int w, int offset, bit with_late, bit with_live,
                        output longint delay);
  vh_tb_txn ta;
  vh_tb_txn tc;
  vh_tb_txn tw;
  vh_tb_txn late;
  vh_tb_txn live;
  longint left;
  longint left_c;
  longint due;
  longint t0;
  int grants;
  int reclaimed;
  int lates;
  int rec;
  int lrec;
  string what = $sformatf(
      "%s offset %0d%s%s", order_name, offset, with_late ? " late" : "", with_live ? " live" : ""
  );

  read_count(VH_EV_GRANT_RECLAIM, reclaimed);
  read_count(VH_EV_LATE_GRANT, lates);
  clear_log();
  nd[a].qos = 2'd1;
  nd[a].hold_grants = 1;
  ta = order_read(a, 1);
  corner_wait_retry(ta, 1, what);
  corner_grant_to(a, what, left);
  due = left + CORNER_RECLAIM + 3;
  if (with_live) begin
    nd[c].qos = 2'd2;
    nd[c].hold_grants = 1;
    tc = order_read(c, 2);
    corner_wait_retry(tc, 1, what);
    env.cycles(10);
    corner_grant_to(c, what, left_c);
    expect_that(left_c - left > 12, $sformatf(
                "%s: grant to node %0d only %0d cycles after the grant to node %0d",
                what,
                c,
                left_c - left,
                a
                ));
  end
  nd[w].qos = 2'd3;
  tw = order_read(w, 3);
  corner_wait_retry(tw, 1, what);
  grants = corner_grant_at.size();

  // Resends around the reclaim due cycle
  if (with_live) begin
    corner_resend_at(c, due + offset, live);
    if (with_late) begin
      late = nd[b].held_grants.pop_front();
      nd[b].hold_grants = 0;
      nd[b].send_req(late);
    end
  end else if (with_late) corner_resend_at(b, due + offset, late);

  t0 = env.now;
  while (corner_grant_at.size() == grants && env.now - t0 < 600) @(posedge env.vif.clk);
  expect_that(corner_grant_at.size() > grants && corner_grant_node[grants] == w, $sformatf(
              "%s: no PCrdGrant to node %0d after the reclaim of node %0d", what, w, a));
  delay = corner_grant_at.size() > grants ? corner_grant_at[grants] - due : -1;
  expect_that(delay >= 0, $sformatf("%s: PCrdGrant before the reclaim due in %0d", what, due));
  env.wait_done(tw);
  if (with_live) begin
    env.wait_done(live);
    expect_that(live.retries == 1, $sformatf(
                "%s: resend of node %0d with a live grant was retried", what, c));
  end
  if (with_late) begin
    t0 = env.now;
    while (late.retries < 2 && env.now - t0 < 400) @(posedge env.vif.clk);
    expect_that(late.retries == 2, $sformatf(
                "%s: resend of node %0d without a grant got %0d RetryAck in all, expected 2",
                what,
                b,
                late.retries
                ));
  end

  // The resend of a finds no grant either. Each retried resend then waits for the next free.
  nd[a].hold_grants = 0;
  nd[a].send_req(nd[a].held_grants.pop_front());
  corner_wait_retry(ta, 2, what);
  corner_grant_to(a, what, left);
  env.wait_done(ta);
  if (with_late) begin
    corner_grant_to(b, what, left);
    env.wait_done(late);
  end

  // Both events logged, whatever their cycles
  expect_count(VH_EV_GRANT_RECLAIM, reclaimed + 1, what);
  expect_count(VH_EV_LATE_GRANT, lates + with_late + 1, what);
  audit_read_log();
  rec = audit_find(VH_EV_GRANT_RECLAIM, 0);
  audit_expect_record(rec, VH_EV_GRANT_RECLAIM, a, 48'h0, {2'd1, 8'h0, 6'h0}, 16'hffc0, what);
  audit_records_of(VH_EV_GRANT_RECLAIM, 1, what);
  if (with_late) begin
    lrec = audit_find(VH_EV_LATE_GRANT, 0);
    audit_expect_record(lrec, VH_EV_LATE_GRANT, b, late.addr, {2'd0, 1'b0, late.opc, late.txnid},
                        16'hffff, what);
  end
  audit_records_of(VH_EV_LATE_GRANT, with_late + 1, what);
  corner_table = {
    corner_table,
    $sformatf(" %0d%s%s/%0d", offset, with_late ? "L" : "", with_live ? "C" : "", delay)
  };
endtask

// Class 0 grants reclaimed long before the rounds, so that their resends find no grant. The
// grants leave together, because a reclaim would let a later read in without a retry.
task corner_stale_grants(int first, int count);
  vh_tb_txn ts[$];
  for (int n = first; n < first + count; n++) begin
    nd[n].qos = 2'd0;
    nd[n].hold_grants = 1;
    ts.push_back(order_read(n, 0));
  end
  foreach (ts[i]) corner_wait_retry(ts[i], 1, "stale grant");
  repeat (count) order_release(0);
  for (int n = first; n < first + count; n++)
    while (nd[n].held_grants.size() == 0) @(posedge env.vif.clk);
  env.cycles(CORNER_RECLAIM + 80);
  expect_count(VH_EV_GRANT_RECLAIM, count, "stale grants");
  for (int k = 0; k < count; k++) begin
    vh_tb_txn t = order_read(VH_CORE_N - 1, 0);
    env.wait_done(t);
    expect_that(t.retries == 0, "refill after the stale grants retried");
  end
endtask

// The reclaim of one grant beside a resend of another key: a resend that finds no live grant,
// one that takes its own live grant, and both at once. Only the late grant may hold the reclaim
// back, and its RetryAck may take the response register from the grant that follows, so the
// next grant comes at most two cycles later than with nothing near.
task t_arb_reclaim_other_key();
  longint delay;
  longint base;
  int b = 10;
  corner_begin("arb_reclaim_other_key");
  corner_stale_grants(b, 11);
  corner_other_round(1, 0, 2, 3, 0, 0, 0, base);
  for (int offset = -4; offset <= 6; offset++) begin
    bit with_live = offset % 2 != 0;
    corner_other_round(1, b, 2, 3, offset, 1, with_live, delay);
    b++;
    expect_that(delay >= base && delay <= base + 2, $sformatf(
                "arb_reclaim_other_key offset %0d: next grant %0d cycles after the reclaim due, %0d with nothing near",
                offset,
                delay,
                base
                ));
  end
  for (int offset = -4; offset <= 6; offset += 2) begin
    corner_other_round(1, 0, 2, 3, offset, 0, 1, delay);
    expect_that(delay == base, $sformatf(
                "arb_reclaim_other_key offset %0d: next grant %0d cycles after the reclaim due beside a resend of another key, %0d with nothing near",
                offset,
                delay,
                base
                ));
  end
  corner_end(11 + 18, 11 + 18);
endtask

// A PrefetchRead with the answer it must get: 0 accepted, 1 RetryAck, 2 Declined
task corner_prefetch(int n, int c, int want, string what);
  vh_tb_txn t;
  int got;
  int k = order_next_line++;
  longint t0 = env.now;
  nd[n].qos = 2'(c);
  t = nd[n].prefetch(env.line_at(k % (1 << env.set_w), 90 + (k >> env.set_w)));
  t.no_ack = 1;
  while (!t.done && t.retries == 0 && env.now - t0 < 2000) @(posedge env.vif.clk);
  got = t.declined ? 2 : t.retries > 0 ? 1 : t.done ? 0 : -1;
  expect_that(got == want, $sformatf(
              "%s: class %0d PrefetchRead of node %0d %s with %0d trackers free, expected %s;%s",
              order_name,
              c,
              n,
              got == 2 ? "declined" : got == 1 ? "retried" : got == 0 ? "accepted" : "unanswered",
              order_free(),
              want == 2 ? "Declined" : want == 1 ? "RetryAck" : "acceptance",
              what
              ));
  if (got == 0) order_held[c]++;
  if (got != 2) order_hold.push_back(t);
  env.cycles(4);
endtask

// Class 3 holds its share and the whole pool with a retry owed, so the other classes have 24
// free trackers. PrefetchRead is declined exactly when fewer than PF_THRESH trackers are free,
// and a tracker held for an unused grant is not free.
task t_arb_prefetch_owed();
  int fill[4] = '{0, 0, 0, 40};
  vh_tb_txn owed;
  vh_tb_txn waiting;
  vh_tb_txn resend;
  order_begin("arb_prefetch_owed", {4{1'b0, VH_RST_QOS_SHARE}}, VH_RST_QOS_AGING);
  order_fill(fill);
  nd[9].hold_grants = 1;
  owed = order_read(9, 3);
  corner_wait_retry(owed, 1, order_name);
  env.cycles(20);

  // At the threshold and one below it, with the class 3 grant owed
  env.apb_write(VH_REG_PF_THRESH, 32'd24);
  corner_prefetch(1, 0, 0, "24 free, PF_THRESH 24");
  corner_prefetch(2, 1, 2, "23 free, PF_THRESH 24");
  corner_prefetch(3, 3, 2, "23 free, PF_THRESH 24, class 3 without room");
  env.apb_write(VH_REG_PF_THRESH, 32'd23);
  corner_prefetch(4, 3, 1, "23 free, PF_THRESH 23, class 3 without room");
  waiting = order_hold[order_hold.size()-1];
  corner_prefetch(5, 2, 0, "23 free, PF_THRESH 23");

  // The freed class 3 tracker goes to node 9 and stays held for its grant
  order_release(3);
  order_settle("after a class 3 tracker was freed");
  expect_that(nd[9].held_grants.size() == 1, "no grant to node 9 after a class 3 free");
  corner_prefetch(6, 0, 2, "22 free and one held for a grant, PF_THRESH 23");
  env.apb_write(VH_REG_PF_THRESH, 32'd22);
  corner_prefetch(7, 1, 0, "22 free and one held for a grant, PF_THRESH 22");

  // A credited PrefetchRead with a live grant is never declined
  env.apb_write(VH_REG_PF_THRESH, 32'd100);
  corner_prefetch(8, 0, 2, "PF_THRESH 100");
  order_release(3);
  order_settle("after a second class 3 tracker was freed");
  env.wait_done(waiting);
  expect_that(!waiting.declined && waiting.retries == 1, $sformatf(
              "%s: credited PrefetchRead with a live grant %s at PF_THRESH 100",
              order_name,
              waiting.declined ? "declined" : "retried again"
              ));

  nd[9].hold_grants = 0;
  resend = nd[9].held_grants.pop_front();
  nd[9].send_req(resend);
  env.wait_done(resend);
  expect_that(resend.retries == 1, "credited ReadShared of node 9 retried again");
  env.apb_write(VH_REG_PF_THRESH, 32'd8);
  order_end(0, 0);
endtask

// Every grant slot fills at GRANT_RECLAIM 0x100 while four more class 3 retries wait for a
// tracker. Half the class 3 cores resend two cycles before their grant's deadline and must be
// accepted. The rest are reclaimed, each letting one waiting retry in, and their resends after
// the reclaim count as late grants.
bit corner_resender_on;
bit corner_prompt[VH_RQ_N];
longint corner_due[$];

task corner_resender();
  int seen = 0;
  corner_resender_on = 1;
  fork
    while (corner_resender_on) begin
      @(posedge env.vif.clk);
      for (int n = 0; n < VH_CORE_N; n++)
      for (int i = nd[n].held_grants.size() - 1; i >= 0; i--) begin
        vh_tb_txn t = nd[n].held_grants[i];
        if (t.qos == 2'd0) begin
          nd[n].held_grants.delete(i);
          nd[n].send_req(t);
        end
      end
      while (seen < corner_grant_at.size()) begin
        int n = corner_grant_node[seen];
        longint left = corner_grant_at[seen];
        if (corner_grant_class[seen] == 3) begin
          if (corner_prompt[n])
            fork
              automatic int node = n;
              automatic longint send = left + CORNER_RECLAIM - 2;
              begin
                vh_tb_txn t;
                corner_until(send);
                t = nd[node].held_grants.pop_front();
                nd[node].send_req(t);
              end
            join_none
          else corner_due.push_back(left + CORNER_RECLAIM + 3);
        end
        seen++;
      end
    end
  join_none
endtask

task t_arb_grant32_short();
  int fill[4] = '{8, 8, 8, 40};
  vh_tb_txn burst[$];
  vh_tb_txn low[$];
  vh_tb_txn late[$];
  longint last_due;
  int counted = 0;
  order_begin("arb_grant32_short", {4{1'b0, VH_RST_QOS_SHARE}}, VH_RST_QOS_AGING);
  corner_grant_at.delete();
  corner_grant_node.delete();
  corner_grant_class.delete();
  corner_due.delete();
  corner_watch();
  env.apb_write(VH_REG_GRANT_RECLAIM, CORNER_RECLAIM);
  order_fill(fill);
  for (int n = 0; n < VH_CORE_N; n++) begin
    nd[n].hold_grants = 1;
    corner_prompt[n]  = n % 2 == 0;
  end
  corner_resender();

  // Four class 0 retries, then one class 3 retry per core
  for (int n = 0; n < 4; n++) low.push_back(order_read(n, 0));
  order_expect_retried(low);
  for (int n = 0; n < VH_CORE_N; n++) burst.push_back(order_read(n, 3));
  order_expect_retried(burst);
  env.cycles(20);

  // 32 class 3 trackers freed at once
  for (int k = 0; k < 32; k++) order_release(3);

  // Each reclaim frees a tracker for one waiting retry. The model counts the reclaim two
  // cycles early, because its watch samples at the falling edge.
  while (counted < 16 && env.now < 20000) begin
    @(posedge env.vif.clk);
    corner_due.sort();
    while (counted < corner_due.size() && env.now >= corner_due[counted] - 2) begin
      order_reclaimed++;
      order_held[3]--;
      counted++;
    end
  end
  expect_that(counted == 16, $sformatf(
              "%s: %0d grants left without a resend, expected 16", order_name, counted));
  last_due = corner_due[corner_due.size()-1];
  for (int k = 32; k < corner_grant_at.size(); k++)
    if (k - 32 < corner_due.size())
      expect_that(corner_grant_at[k] >= corner_due[k-32], $sformatf(
                  "%s: grant %0d in cycle %0d with every tracker held before the reclaim due in %0d",
                  order_name,
                  k,
                  corner_grant_at[k],
                  corner_due[k-32]
                  ));
  corner_until(last_due + 50);
  corner_resender_on = 0;
  foreach (burst[i])
    if (corner_prompt[burst[i].node])
      expect_that(burst[i].done && burst[i].retries == 1, $sformatf(
                  "%s: resend of node %0d two cycles before its deadline %s",
                  order_name,
                  burst[i].node,
                  burst[i].done ? "retried" : "not accepted"
                  ));
  foreach (low[i])
    expect_that(low[i].done && low[i].retries == 1, $sformatf(
                "%s: class 0 read of node %0d not accepted on its grant", order_name, low[i].node));

  // The reclaimed grants' resends, one at a time
  for (int n = 1; n < VH_CORE_N; n += 2) begin
    vh_tb_txn t;
    bit expected = order_accepts(3);
    longint t0 = env.now;
    nd[n].hold_grants = 0;
    t = nd[n].held_grants.pop_front();
    nd[n].send_req(t);
    while (!t.done && t.retries < 2 && env.now - t0 < 600) @(posedge env.vif.clk);
    order_credited--;
    if (t.done) order_held[3]++;
    expect_that(t.done == expected, $sformatf(
                "%s: late resend of node %0d %s;%s",
                order_name,
                n,
                t.done ? "accepted" : "retried",
                order_state()
                ));
    if (!t.done) begin
      order_release(0);
      order_settle("after a class 0 tracker was freed for a late resend");
    end
    env.wait_done(t);
    env.cycles(4);
  end
  for (int n = 0; n < VH_CORE_N; n++) nd[n].hold_grants = 0;
  $display("NOTE %s grants in cycles %0d to %0d, reclaims due %0d to %0d, %0d grants in all",
           order_name, corner_grant_at[0], corner_grant_at[31], corner_due[0], last_due,
           corner_grant_at.size());
  order_end(16, 16);
endtask

// New QOS_SHARE and QOS_AGING values while retries of every class wait. The model takes each
// changed value from the cycle after the write with the aging counts and the bound restarted,
// and keeps them through a write of the value already held.
bit [31:0] corner_share;

task corner_qos_write(bit [11:0] addr, bit [31:0] value);
  bit changed;
  env.apb_write(addr, value);
  if (addr == VH_REG_QOS_SHARE) begin
    changed = value != corner_share;
    corner_share = value;
    for (int c = 0; c < 4; c++) order_share[c] = int'(value[8*c+:7]);
    order_pool = 64 - order_share[0] - order_share[1] - order_share[2] - order_share[3];
    if (order_pool < 1) order_pool = 1;
  end else begin
    int aging = value[7:0] == 0 ? 1 : int'(value[7:0]);
    changed = aging != order_aging;
    order_aging = aging;
  end
  if (changed) begin
    for (int c = 0; c < 4; c++) order_age[c] = 0;
    foreach (order_passed[i]) order_passed[i] = 0;
  end
  $display("NOTE %s cycle %0d %s written %h%s", order_name, env.now,
           addr == VH_REG_QOS_SHARE ? "QOS_SHARE" : "QOS_AGING", value,
           changed ? "" : ", unchanged");
  order_settle("after a QoS register write");
endtask

task t_arb_qos_regs_owed();
  int fill[4] = '{16, 16, 16, 16};
  vh_tb_txn ts[$];
  int step = 0;
  bit stepped = 1;
  corner_share = {4{1'b0, VH_RST_QOS_SHARE}};
  order_begin("arb_qos_regs_owed", corner_share, 8);
  order_fill(fill);
  for (int k = 0; k < 96; k++) begin
    ts.push_back(order_read(env.rng.range(0, VH_CORE_N - 1), k % 4));
    env.cycles(env.rng.range(0, 2));
  end
  order_expect_retried(ts);
  env.cycles(50);

  // One free at a time, with the registers rewritten between frees
  while (order_node.size() > 0 && stepped) begin
    int c = order_choose(0);
    longint t0 = env.now;
    case (step)
      5: corner_qos_write(VH_REG_QOS_AGING, 32'd8);
      7: corner_qos_write(VH_REG_QOS_AGING, 32'd1);
      11: corner_qos_write(VH_REG_QOS_SHARE, corner_share);
      13: corner_qos_write(VH_REG_QOS_SHARE, 32'h0c04_0010);
      19: corner_qos_write(VH_REG_QOS_AGING, 32'd3);
      22: corner_qos_write(VH_REG_QOS_AGING, 32'd3);
      26: corner_qos_write(VH_REG_QOS_SHARE, 32'h0818_1010);
      33: corner_qos_write(VH_REG_QOS_AGING, 32'd0);
      38: corner_qos_write(VH_REG_QOS_SHARE, 32'h0);
      45: corner_qos_write(VH_REG_QOS_SHARE, 32'h4000_0000);
      52: corner_qos_write(VH_REG_QOS_SHARE, 32'h0808_0808);
      default: ;
    endcase
    step++;
    c = order_choose(0);
    while (c < 0 && env.now - t0 < 500) begin
      @(posedge env.vif.clk);
      c = order_choose(0);
    end
    stepped = c >= 0;
    if (stepped) begin
      order_release(c);
      order_settle($sformatf("after a class %0d tracker was freed", c));
    end
  end
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  order_aging = VH_RST_QOS_AGING;
  order_end(0, 0);
endtask

// Class 3 holds 38 trackers, 32 of them for unused grants, so the pool has 2 free trackers for
// 2 owed class 1 grants, and class 0 is one below its share. The oldest grant is reclaimed in
// cycle due and the others in the cycles after it, a class 3 read is freed beside the first
// reclaim, and each reclaim lets one class 1 grant out. A new class 1 request arrives offset
// cycles from due (+offset, or 11 below the seed) and a new class 0 request one cycle later.
// Class 0 is always accepted on its own share. Class 1 is retried while the pool is as free as
// the grants owed, and accepted once a reclaim has freed a tracker.
task t_arb_accept_limits();
  int fill[4] = '{8, 8, 8, 40};
  int owe[$] = '{1, 1};
  int seed = 1;
  int offset;
  int grants;
  vh_tb_txn burst[$];
  vh_tb_txn own;
  vh_tb_txn pool;
  longint due;
  longint t0;
  bit pool_in;
  void'($value$plusargs("seed=%d", seed));
  offset = seed - 11;
  void'($value$plusargs("offset=%d", offset));
  order_begin("arb_accept_limits", {4{1'b0, VH_RST_QOS_SHARE}}, VH_RST_QOS_AGING);
  corner_grant_at.delete();
  corner_grant_node.delete();
  corner_grant_class.delete();
  corner_watch();
  env.apb_write(VH_REG_GRANT_RECLAIM, CORNER_RECLAIM);
  order_fill(fill);
  for (int n = 0; n < VH_CORE_N; n++) nd[n].hold_grants = 1;

  // 32 grants leave together
  for (int n = 0; n < VH_CORE_N; n++) burst.push_back(order_read(n, 3));
  order_expect_retried(burst);
  env.cycles(20);
  for (int k = 0; k < 32; k++) order_release(3);
  t0 = env.now;
  while (order_held_grants() < 32 && env.now - t0 < 500) @(posedge env.vif.clk);
  expect_that(order_held_grants() == 32 && corner_grant_at.size() == 32, $sformatf(
              "%s: %0d grants held unused, expected 32", order_name, order_held_grants()));
  due = corner_grant_at[0] + CORNER_RECLAIM + 3;

  // Pool as free as the grants owed, class 0 one below its share
  room_owe(owe);
  order_release(3);
  order_release(3);
  order_release(0);
  env.cycles(20);
  expect_that(!order_accepts(1) && order_accepts(0), $sformatf(
              "%s: set-up not reached;%s", order_name, order_state()));
  expect_that(
      env.now < due - 20, $sformatf(
      "%s: set-up ended in cycle %0d, too close to the reclaim due in %0d", order_name, env.now, due
      ));

  // Free, reclaim, grant and new requests around one cycle
  grants = corner_grant_at.size();
  fork
    for (int k = 0; k < 32; k++) begin
      corner_until(corner_grant_at[k] + CORNER_RECLAIM + 1);
      order_reclaimed++;
      order_held[3]--;
    end
    begin
      corner_until(due - 1);
      order_release(3);
    end
  join_none
  corner_until(due + offset);
  nd[20].qos = 2'd1;
  nd[20].hold_grants = 0;
  pool = order_read(20, 1);
  @(posedge env.vif.clk);
  nd[21].qos = 2'd0;
  nd[21].hold_grants = 0;
  own = order_read(21, 0);
  t0 = env.now;
  while ((!pool.done && pool.retries == 0 || !own.done && own.retries == 0) && env.now - t0 < 2000)
    @(posedge env.vif.clk);
  pool_in = pool.done && pool.retries == 0;
  if (pool_in) order_held[1]++;
  if (own.done && own.retries == 0) order_held[0]++;
  $display("NOTE %s class 1 request arriving %0d cycles from the reclaim due: %s", order_name,
           pool.t_wire - due, pool_in ? "accepted" : "retried");
  expect_that(own.done && own.retries == 0, $sformatf(
              "%s: class 0 request one below its share %s",
              order_name,
              own.done ? "accepted late" : "retried"
              ));
  if (pool.t_wire <= due - 8)
    expect_that(!pool_in, $sformatf(
                "%s: class 1 request arriving in cycle %0d accepted with the pool as free as the grants owed, before the reclaim due in %0d",
                order_name,
                pool.t_wire,
                due
                ));
  if (pool.t_wire >= due + 1)
    expect_that(pool_in, $sformatf(
                "%s: class 1 request arriving in cycle %0d retried after the reclaim in %0d freed a pool tracker",
                order_name,
                pool.t_wire,
                due
                ));
  expect_that(corner_grant_at.size() > grants, $sformatf(
              "%s: no grant after the reclaim due in %0d", order_name, due));
  if (corner_grant_at.size() > grants)
    expect_that(corner_grant_at[grants] >= due, $sformatf(
                "%s: grant in cycle %0d with every grant slot taken before the reclaim due in %0d",
                order_name,
                corner_grant_at[grants],
                due
                ));

  // The reclaimed grants' resends are late, and the model has counted them as reclaims
  corner_until(corner_grant_at[31] + CORNER_RECLAIM + 20);
  room_drain();
  order_credited -= 32;
  order_end(32, 32);
endtask

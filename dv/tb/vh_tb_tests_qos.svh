// QoS grant order with every tracker held by the test's own reads, and I/O write throughput

// Arbiter state as the ports show it
int order_share[4];
int order_pool;
int order_aging;
int order_held[4];
int order_age[4];
int order_owed[VH_RQ_N][4];
int order_node[$];
int order_class[$];
int order_passed[$];
int order_grants;
int order_grant_max = 32;
longint order_first_grant[VH_RQ_N];
longint order_last_grant;
int order_retries;
int order_credited;
int order_reclaimed;
int order_checked[4];
int order_worst_pass;
string order_name;
int order_next_line;

// Reads whose CompAck is withheld, so that their trackers stay held until the test frees them
vh_tb_txn order_hold[$];
vh_tb_txn order_fresh[$];

function int order_used();
  int used = 0;
  for (int c = 0; c < 4; c++)
  if (order_held[c] > order_share[c]) used += order_held[c] - order_share[c];
  return used;
endfunction

function bit order_room(int c);
  return order_held[c] < order_share[c] || order_used() < order_pool;
endfunction

function int order_free();
  return 64 - order_held[0] - order_held[1] - order_held[2] - order_held[3];
endfunction

function int order_queued(int c);
  int n = 0;
  foreach (order_class[i]) if (order_class[i] == c) n++;
  return n;
endfunction

function int order_outstanding();
  return order_grants - order_credited - order_reclaimed;
endfunction

function bit order_eligible();
  for (int c = 0; c < 4; c++) if (order_queued(c) > 0 && order_room(c)) return 1;
  return 0;
endfunction

function bit order_can_grant();
  return order_free() > 0 && order_outstanding() < order_grant_max && order_eligible();
endfunction

// A new request of class c is accepted when the class, or else the pool, has room for it beyond
// the grants owed. The test keeps fewer than 128 retries, so every owed grant is queued.
function bit order_accepts(int c);
  bit own = order_share[c] - order_held[c] > order_queued(c);
  bit pool = order_pool - order_used() > order_node.size();
  return order_free() > 0 && (own || pool);
endfunction

function string order_state();
  string s = "";
  for (int c = 3; c >= 0; c--)
  s = {
    s,
    $sformatf(
        " class%0d held %0d room %0d age %0d queued %0d;",
        c,
        order_held[c],
        order_room(
            c
        ),
        order_age[c],
        order_queued(
            c
        )
    )
  };
  return s;
endfunction

// The retry the specification grants next: the oldest of the aged classes with room, or else
// the oldest of the highest class with room
function int order_pick();
  for (int i = 0; i < order_node.size(); i++)
  if (order_room(order_class[i]) && order_age[order_class[i]] >= order_aging) return i;
  for (int c = 3; c >= 0; c--)
  if (order_room(c)) foreach (order_class[i]) if (order_class[i] == c) return i;
  return -1;
endfunction

function void order_retry(rsp_t r);
  order_retries++;
  order_owed[r.tgt][r.qos]++;
  order_node.push_back(int'(r.tgt));
  order_class.push_back(int'(r.qos));
  order_passed.push_back(0);
  expect_that(order_node.size() <= 128, $sformatf(
              "%s: %0d retries queued, the test keeps fewer than 128", order_name, order_node.size()
              ));
endfunction

function void order_grant(rsp_t r);
  int q = int'(r.qos);
  int n = int'(r.tgt);
  int pick = order_pick();
  int oldest = -1;
  string where = $sformatf(
      "%s: PCrdGrant %0d (class %0d to node %0d)", order_name, order_grants, q, n
  );

  order_grants++;
  if (order_first_grant[n] < 0) order_first_grant[n] = env.now;
  order_last_grant = env.now;
  expect_that(order_owed[n][q] > 0, $sformatf("%s, which is owed no grant of the class", where));
  order_owed[n][q]--;
  expect_that(order_free() > 0, $sformatf("%s with every tracker held;%s", where, order_state()));
  expect_that(order_outstanding() <= order_grant_max, $sformatf(
              "%s with %0d grants already unused", where, order_outstanding() - 1));
  expect_that(pick >= 0, $sformatf(
              "%s, but no class with room has a queued retry;%s", where, order_state()));
  if (pick >= 0)
    expect_that(order_class[pick] == q && order_node[pick] == n, $sformatf(
                "%s, expected class %0d to node %0d (retry %0d of %0d queued);%s",
                where,
                order_class[pick],
                order_node[pick],
                pick,
                order_node.size(),
                order_state()
                ));

  // Every older retry whose class has room has now been passed over once
  foreach (order_class[i])
  if (order_class[i] == q) begin
    oldest = i;
    break;
  end
  for (int i = 0; i < oldest; i++)
  if (order_room(order_class[i])) begin
    order_passed[i]++;
    if (order_passed[i] > order_worst_pass) order_worst_pass = order_passed[i];
    expect_that(order_passed[i] <= order_aging, $sformatf(
                "%s passes the class %0d retry of node %0d for the %0d. time, QOS_AGING is %0d",
                where,
                order_class[i],
                order_node[i],
                order_passed[i],
                order_aging
                ));
  end

  for (int c = 0; c < 4; c++)
  if (c != q && order_queued(c) > 0 && order_room(c) && order_age[c] < 255) order_age[c]++;
  order_checked[q]++;
  order_held[q]++;
  if (oldest >= 0) begin
    order_node.delete(oldest);
    order_class.delete(oldest);
    order_passed.delete(oldest);
  end
  if (order_queued(q) == 0) order_age[q] = 0;
endfunction

task order_watch();
  fork
    forever begin
      @(negedge env.vif.clk);
      #1;
      if (env.vif.rst_n && env.vif.req_in_valid && req_unpack(env.vif.req_in_flit).credited)
        order_credited++;
      if (env.vif.rst_n && env.vif.rsp_out_valid) begin
        rsp_t r = rsp_unpack(env.vif.rsp_out_flit);
        if (r.opc == VH_RSP_RETRY_ACK) order_retry(r);
        if (r.opc == VH_RSP_PCRD_GRANT) order_grant(r);
      end
    end
  join_none
endtask

function vh_tb_txn order_read(int n, int c);
  int k = order_next_line++;
  vh_tb_txn t;
  nd[n].qos = 2'(c);
  t = nd[n].read_shared(env.line_at(k % (1 << env.set_w), 60 + (k >> env.set_w)));
  t.no_ack = 1;
  order_hold.push_back(t);
  return t;
endfunction

// Wait until the model sees no grant left to send
task order_settle(string after);
  longint t0 = env.now;
  while (order_can_grant() && env.now - t0 < 2000) @(posedge env.vif.clk);
  expect_that(!order_can_grant(), $sformatf(
              "%s: no PCrdGrant for 2,000 cycles %s, with a tracker free and %0d grants unused;%s",
              order_name,
              after,
              order_outstanding(),
              order_state()
              ));
  env.cycles(4);
endtask

// Classes whose freed tracker leaves a retry with room, so that exactly one grant follows
function int order_choose(bit any);
  int choice[$];
  for (int c = 0; c < 4; c++) begin
    bit held = 0;
    foreach (order_hold[i]) if (order_hold[i].done && int'(order_hold[i].qos) == c) held = 1;
    if (!held) continue;
    order_held[c]--;
    if (any || order_eligible()) choice.push_back(c);
    order_held[c]++;
  end
  if (choice.size() == 0) return -1;
  return choice[env.rng.range(0, choice.size()-1)];
endfunction

function void order_release(int c);
  foreach (order_hold[i])
  if (order_hold[i].done && int'(order_hold[i].qos) == c) begin
    vh_tb_txn t = order_hold[i];
    order_hold.delete(i);
    order_held[c]--;
    t.no_ack = 0;
    nd[t.node].send_ack(t);
    return;
  end
endfunction

// Requests sent while no tracker is free, or with no more free trackers than grants owed in
// their class, must get RetryAck
task order_expect_retried(vh_tb_txn ts[$]);
  longint t0 = env.now;
  foreach (ts[i]) begin
    while (ts[i].retries == 0 && !ts[i].done && env.now - t0 < 1000) @(posedge env.vif.clk);
    expect_that(ts[i].retries > 0, $sformatf(
                "%s: new class %0d request of node %0d %s while the class had no room beyond its owed grants",
                order_name,
                ts[i].qos,
                ts[i].node,
                ts[i].done ? "was accepted" : "got no answer in 1,000 cycles"
                ));
  end
endtask

// Free one tracker and check the grant that follows. Now and then a new request of a class
// with two or more queued retries goes in a few cycles around the free. At most one tracker is
// free then, which the owed grants need, so the request must be retried.
task order_step(output bit stepped);
  int c = order_choose(0);
  int fresh_class = -1;
  int offset = env.rng.range(-3, 10);
  longint t0 = env.now;
  vh_tb_txn fresh[$];

  // A granted read may still wait for its data before its tracker can be freed
  while (c < 0 && env.now - t0 < 500) begin
    @(posedge env.vif.clk);
    c = order_choose(0);
  end
  stepped = c >= 0;
  if (!stepped) return;
  if (env.rng.chance(30)) begin
    int owed[$];
    for (int k = 0; k < 4; k++) if (order_queued(k) >= 2) owed.push_back(k);
    if (owed.size() > 0) fresh_class = owed[env.rng.range(0, owed.size()-1)];
  end
  if (fresh_class >= 0 && offset < 0) begin
    fresh.push_back(order_read(env.rng.range(0, VH_CORE_N - 1), fresh_class));
    env.cycles(-offset);
  end
  order_release(c);
  if (fresh_class >= 0 && offset >= 0) begin
    env.cycles(offset);
    fresh.push_back(order_read(env.rng.range(0, VH_CORE_N - 1), fresh_class));
  end
  order_settle($sformatf("after a class %0d tracker was freed", c));
  order_expect_retried(fresh);
  foreach (fresh[i]) order_fresh.push_back(fresh[i]);
endtask

// One new request, sent once the one before has been answered, so that the model state it is
// predicted from is the one the slice decides on. The caller makes sure no grant can leave.
task order_try(int n, int c, output bit accepted);
  bit expected = order_accepts(c);
  string state = order_state();
  longint t0 = env.now;
  vh_tb_txn t = order_read(n, c);
  while (t.retries == 0 && !t.done && env.now - t0 < 2000) @(posedge env.vif.clk);
  accepted = t.done && t.retries == 0;
  if (accepted) order_held[c]++;
  expect_that(
      t.done || t.retries > 0, $sformatf(
      "%s: new class %0d request of node %0d got no answer in 2,000 cycles", order_name, c, n));
  expect_that(accepted == expected, $sformatf(
              "%s: new class %0d request of node %0d %s with %0d trackers free, pool %0d used %0d, %0d grants owed;%s",
              order_name,
              c,
              n,
              accepted ? "accepted" : "retried",
              order_free() + (accepted ? 1 : 0),
              order_pool,
              order_used() - (accepted ? 1 : 0),
              order_node.size() - (accepted ? 0 : 1),
              state
              ));
  env.cycles(4);
endtask

// As order_try, where the test has set up the state for a known answer
task order_expect(int n, int c, bit accept, string what);
  bit accepted;
  expect_that(order_accepts(c) == accept, $sformatf(
              "%s: %s not reached, the model %s a class %0d request;%s",
              order_name,
              what,
              accept ? "retries" : "accepts",
              c,
              order_state()
              ));
  order_try(n, c, accepted);
endtask

function int order_held_grants();
  int held = 0;
  for (int n = 0; n < VH_RQ_N; n++) held += nd[n].held_grants.size();
  return held;
endfunction

// With every grant slot taken by an unused grant no grant may leave, so freed trackers stay
// free. New requests then go in one at a time, and each must be accepted exactly when its
// class or the pool has room for it beyond the grants owed.
task order_owed_rule();
  longint t0;
  int accepted = 0;
  int tried = 0;
  bit stepped = 1;
  for (int n = 0; n < VH_CORE_N; n++) nd[n].hold_grants = 1;
  while (order_outstanding() < order_grant_max && stepped) order_step(stepped);
  expect_that(order_held_grants() == order_grant_max, $sformatf(
              "%s: only %0d grants held unused", order_name, order_held_grants()));

  for (int k = 0; k < 4; k++) begin
    int c = order_choose(1);
    if (c >= 0) order_release(c);
  end
  env.cycles(200);
  for (int c = 0; c < 4; c++)
    if (order_queued(c) > 0)
      for (int k = 0; k < 2; k++) begin
        bit ok;
        order_try(env.rng.range(0, VH_CORE_N - 1), c, ok);
        accepted += ok;
        tried++;
      end
  env.note($sformatf(
           "%s: %0d of %0d new requests accepted beside %0d owed grants, %0d trackers free",
           order_name,
           accepted,
           tried,
           order_node.size(),
           order_free()
           ));

  for (int n = 0; n < VH_CORE_N; n++) begin
    nd[n].hold_grants = 0;
    while (nd[n].held_grants.size() > 0) nd[n].send_req(nd[n].held_grants.pop_front());
  end

  // The next free must wait for every grant this release lets out, because the model takes a
  // free when the CompAck is sent and the slice frees the tracker a few cycles later
  t0 = env.now;
  while (order_outstanding() > 0 && env.now - t0 < 2000) @(posedge env.vif.clk);
  order_settle("after the unused grants were taken");
endtask

// Model and registers for a test on the test's own held reads
task order_begin(string name, bit [31:0] share, int aging);
  order_name = name;
  order_next_line = 0;
  order_hold.delete();
  order_fresh.delete();
  void'($value$plusargs("grant_max=%d", order_grant_max));
  start();
  set_timeout(16'hffff, 15);
  if (share != {4{1'b0, VH_RST_QOS_SHARE}}) env.apb_write(VH_REG_QOS_SHARE, share);
  if (aging != VH_RST_QOS_AGING) env.apb_write(VH_REG_QOS_AGING, 32'(aging));
  foreach (nd[n]) nd[n].l2_ways = 1000;

  for (int c = 0; c < 4; c++) order_share[c] = int'(share[8*c+:7]);
  order_pool = 64 - order_share[0] - order_share[1] - order_share[2] - order_share[3];
  if (order_pool < 1) order_pool = 1;
  order_aging = aging;
  for (int c = 0; c < 4; c++) begin
    order_held[c] = 0;
    order_age[c] = 0;
    order_checked[c] = 0;
  end
  foreach (order_owed[n, c]) order_owed[n][c] = 0;
  foreach (order_first_grant[n]) order_first_grant[n] = -1;
  order_grants = 0;
  order_retries = 0;
  order_credited = 0;
  order_reclaimed = 0;
  order_worst_pass = 0;
  order_watch();
endtask

// Hold fill[c] trackers in each class, with no request retried
task order_fill(int fill[4]);
  vh_tb_txn ts[$];
  for (int c = 0; c < 4; c++)
    for (int k = 0; k < fill[c]; k++) ts.push_back(order_read(ts.size() % VH_CORE_N, c));
  env.wait_all(ts);
  foreach (ts[i])
    expect_that(ts[i].retries == 0, $sformatf(
                "%s: fill read of class %0d retried while trackers were free", order_name, ts[i].qos
                ));
  for (int c = 0; c < 4; c++) order_held[c] = fill[c];
  $display("NOTE %s trackers held by class 3..0: %0d %0d %0d %0d, pool %0d, QOS_AGING %0d",
           order_name, fill[3], fill[2], fill[1], fill[0], order_pool, order_aging);
endtask

// Free every held tracker once no grant is owed, and finish
task order_end(int reclaims, int late);
  while (order_hold.size() > 0) begin
    int c = order_choose(1);
    if (c < 0) begin
      env.cycles(1);
      continue;
    end
    order_release(c);
  end
  settle();
  foreach (order_fresh[i])
    expect_that(order_fresh[i].retries > 0, $sformatf(
                "%s: new request of node %0d class %0d was never retried",
                order_name,
                order_fresh[i].node,
                order_fresh[i].qos
                ));
  expect_count(VH_EV_GRANT_RECLAIM, reclaims, order_name);
  expect_count(VH_EV_LATE_GRANT, late, order_name);
  $display("NOTE %s grants checked class 3..0: %0d %0d %0d %0d, retries %0d, most passes %0d",
           order_name, order_checked[3], order_checked[2], order_checked[1], order_checked[0],
           order_retries, order_worst_pass);
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Every tracker is held by reads of known classes: each class up to its share first, then the
// pool shared out at random. A burst of reads in all four classes is then retried, and the
// trackers are freed one at a time, each from a class whose free leaves a retry with room.
task t_qos_order(string name, bit [31:0] share, int aging);
  int fill[4] = '{default: 0};
  int order[$] = '{0, 1, 2, 3};
  int left = 64;
  bit stepped = 1;
  vh_tb_txn ts[$];
  order_begin(name, share, aging);

  // Fill
  order.shuffle();
  foreach (order[i]) begin
    int c = order[i];
    fill[c] = order_share[c] < left - order_pool ? order_share[c] : left - order_pool;
    if (fill[c] < 0) fill[c] = 0;
    left -= fill[c];
  end
  while (left > 0) begin
    fill[env.rng.range(0, 3)]++;
    left--;
  end
  order_fill(fill);

  // Burst, all retried
  for (int k = 0; k < 88; k++) begin
    ts.push_back(order_read(env.rng.range(0, VH_CORE_N - 1), k % 4));
    env.cycles(env.rng.range(0, 2));
  end
  order_expect_retried(ts);
  env.cycles(50);

  // Grants one free at a time, then the owed rule with trackers left free, then the rest
  for (int k = 0; k < 24 && stepped; k++) order_step(stepped);
  order_owed_rule();
  while (order_node.size() > 0 && stepped) order_step(stepped);
  expect_that(order_node.size() == 0, $sformatf(
              "%s: %0d retries still queued with no free that would grant one;%s",
              name,
              order_node.size(),
              order_state()
              ));
  order_end(0, 0);
endtask

// One WriteNoSnpFull or WriteNoSnpPtl with its expected result, drawn from the stimulus stream
function vh_tb_txn io_write_drawn(int n, line_t line, vh_tb_rng stim);
  vh_tb_txn t;
  ldata_t d;
  ldata_t now_d = env.chk.current(line);
  lpsn_t now_p = env.chk.current_psn(line);
  lbe_t be = '0;
  bit [2:0] size = VH_SIZE_LINE;
  int off = 0;

  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(stim.next());
  if (stim.chance(50)) be = '1;
  else begin
    size = 3'(stim.range(0, 5));
    off  = stim.range(0, (64 >> size) - 1) << size;
    for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  end
  env.chk.home_begin(line);
  t = nd[n].write_nosnp(addr_of(line) | 48'(off), size, d, be);
  for (int i = 0; i < 64; i++) if (be[i]) now_d[i*8+:8] = d[i*8+:8];
  for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) now_p[c] = 0;
  t.expect_data = now_d;
  t.expect_psn  = now_p;
  return t;
endfunction

// The I/O agents keep 16 writes each in flight, half to lines placed in the LLC beforehand and
// half to lines never used before, each in a class drawn per request. Both rounds replay one
// stimulus stream on lines of their own, so that only QOS_AGING differs between them.
task io_write_round(int round, int aging, bit [63:0] seed, output real rate);
  int window = 20000;
  int depth = 16;
  int hit_lines = 256;
  int written = 0;
  int fresh = 0;
  int tag = 70 + round;
  bit busy_line[line_t];
  line_t hit_pool[$];
  line_t miss_used[$];
  vh_tb_txn open[$];
  vh_tb_txn writes[$];
  vh_tb_txn checks[$];
  vh_tb_rng stim = new(seed);
  longint t_start;

  void'($value$plusargs("outstanding=%d", depth));
  if (aging != VH_RST_QOS_AGING) env.apb_write(VH_REG_QOS_AGING, 32'(aging));

  // LLC-resident lines through dirty writebacks, one per core at a time
  for (int k = 0; k < hit_lines; k++)
    hit_pool.push_back(env.line_at(k * ((1 << env.set_w) / hit_lines), tag));
  for (int k = 0; k < hit_lines; k += VH_CORE_N) begin
    vh_tb_txn ts[$];
    for (int c = 0; c < VH_CORE_N && k + c < hit_lines; c++)
    ts.push_back(nd[c].read_unique(hit_pool[k+c]));
    env.wait_all(ts);
    foreach (ts[c]) begin
      nd[c].write_local(hit_pool[k+c]);
      void'(nd[c].evict_line(hit_pool[k+c], WB_DIRTY));
    end
  end
  settle();

  // Measurement
  t_start = env.now;
  while (env.now < t_start + window || open.size() > 0) begin
    for (int i = open.size() - 1; i >= 0; i--)
    if (open[i].done) begin
      env.chk.home_end(open[i].line, open[i].expect_data, open[i].expect_psn, open[i].t_issue);
      busy_line.delete(open[i].line);
      if (open[i].t_done <= t_start + window) written++;
      open.delete(i);
    end
    if (env.now < t_start + window)
      for (int a = 0; a < VH_IO_N; a++) begin
        int n = VH_IO_BASE + a;
        while (nd[n].outstanding() < depth) begin
          line_t line;
          vh_tb_txn t;
          if (stim.chance(50)) begin
            line = hit_pool[stim.range(0, hit_lines-1)];
            while (busy_line.exists(line)) line = hit_pool[stim.range(0, hit_lines-1)];
          end else begin
            line = env.line_at(fresh % (1 << env.set_w), 200 + 16 * round + (fresh >> env.set_w));
            fresh++;
            if (miss_used.size() < 256) miss_used.push_back(line);
          end
          busy_line[line] = 1;
          nd[n].qos = 2'(stim.range(0, 3));
          t = io_write_drawn(n, line, stim);
          open.push_back(t);
          writes.push_back(t);
        end
      end
    @(posedge env.vif.clk);
  end
  rate = real'(written) / real'(window);

  // Read the LLC lines and the first new lines back
  foreach (hit_pool[k]) miss_used.push_back(hit_pool[k]);
  foreach (miss_used[k]) begin
    int n = VH_IO_BASE + k % VH_IO_N;
    vh_tb_txn t;
    while (nd[n].outstanding() >= depth) @(posedge env.vif.clk);
    t = nd[n].read_nosnp(addr_of(miss_used[k]), VH_SIZE_LINE);
    t.readback = 1;
    t.expect_data = env.chk.current(miss_used[k]);
    t.expect_psn = env.chk.current_psn(miss_used[k]);
    checks.push_back(t);
  end
  env.wait_all(checks);
  settle();
  $display(
      "NOTE io_write_qos_aging QOS_AGING %0d: %0d writes, %0d to new lines, worst cycles/writes/retried:%s",
      aging, writes.size(), fresh, class_latency(writes));
  if (aging != VH_RST_QOS_AGING) env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
endtask

task t_io_write_qos_aging();
  real at_reset;
  real aged;
  bit [63:0] seed = env.rng.next();
  start();
  watch_grants();
  io_write_round(0, VH_RST_QOS_AGING, seed, at_reset);
  io_write_round(1, 16, seed, aged);
  $display("FIGURE io_write_throughput_reset %0.4f writes/cycle", at_reset);
  $display("FIGURE io_write_throughput_aging16 %0.4f writes/cycle", aged);
  $display("FIGURE io_write_reset_vs_aging16 %0.2f %% target >= -2.00 %%",
           100.0 * (at_reset - aged) / aged);
  book_report("io_write_qos_aging");
  expect_that(at_reset >= 0.98 * aged, $sformatf(
              "I/O writes at the reset registers %0.4f per cycle, more than 2%% under %0.4f with QOS_AGING 16",
              at_reset,
              aged
              ));
  book_check();
  env.finish();
endtask

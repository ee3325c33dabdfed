// Retries under bursts and light steady load, with core think time and grant resend delays

typedef enum {
  RL_CLASS_BY_NODE,
  RL_CLASS_RANDOM,
  RL_CLASS_ZERO,
  RL_CLASS_THREE,
  RL_CLASS_HEAVY_ZERO
} rl_class_e;

// With RL_CLASS_HEAVY_ZERO, cores below this one and the I/O agents load class 0, and the
// other cores spread one read each over classes 1 to 3
localparam int RL_HEAVY_CORES = 24;

// RetryAcks and PCrdGrants per class seen at the RSP port
int rl_retries[4];
int rl_grants[4];

// RetryAcks seen at the RSP port, with the cycle their request reached the REQ port
vh_tb_txn rl_retried[$];
longint rl_retry_at[$];
longint rl_arrived_at[$];

// Every request of the run, in issue order
vh_tb_txn rl_all[$];

// Grant resend delay: grants are held by the node and released here
int rl_resend_max;
longint rl_resend_due[VH_RQ_N][$];

task rl_watch_retries();
  rl_retried.delete();
  rl_retry_at.delete();
  rl_arrived_at.delete();
  rl_retries = '{default: 0};
  rl_grants  = '{default: 0};
  fork
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n && env.vif.rsp_out_valid) begin
        rsp_t r = rsp_unpack(env.vif.rsp_out_flit);
        int   n = int'(r.tgt);
        if (r.opc == VH_RSP_RETRY_ACK) rl_retries[r.qos]++;
        if (r.opc == VH_RSP_PCRD_GRANT) rl_grants[r.qos]++;
        if (r.opc == VH_RSP_RETRY_ACK && n < VH_RQ_N && nd[n].txns.exists(int'(r.txnid))) begin
          vh_tb_txn t = nd[n].txns[int'(r.txnid)];
          if (!t.credited) begin
            rl_retried.push_back(t);
            rl_retry_at.push_back(env.now);
            rl_arrived_at.push_back(env.req_time[n*256+int'(r.txnid)]);
          end
        end
      end
    end
  join_none
endtask

// Release every held grant after its own random delay, keeping the order per node
function void rl_release_grants();
  for (int n = 0; n < VH_RQ_N; n++) begin
    while (rl_resend_due[n].size() < nd[n].held_grants.size())
    rl_resend_due[n].push_back(env.now + env.rng.range(0, rl_resend_max));
    while (rl_resend_due[n].size() > 0 && rl_resend_due[n][0] <= env.now) begin
      void'(rl_resend_due[n].pop_front());
      nd[n].send_req(nd[n].held_grants.pop_front());
    end
  end
endfunction

function bit [1:0] rl_class(rl_class_e mode, int n);
  case (mode)
    RL_CLASS_BY_NODE: return 2'(n % 4);
    RL_CLASS_RANDOM: return 2'(env.rng.range(0, 3));
    RL_CLASS_ZERO: return 2'd0;
    RL_CLASS_THREE: return 2'd3;
    default: return (n < RL_HEAVY_CORES || n >= VH_CORE_N) ? 2'd0 : 2'(1 + n % 3);
  endcase
endfunction

// Lines written by the I/O agents stay out of the LLC pool
line_t rl_write_lines[$];
bit rl_write_busy[line_t];

// Room per cycle, as far as the ports show it. A request counts from its first REQ flit
// until linger cycles after it completed, for the CompAck or memory write that frees its
// tracker later. The owed grants of a class are its RetryAcks less its PCrdGrants, and the
// rest of its open requests are taken to hold trackers. That overstates the pool in use plus
// the grants owed, except for a RetryAck decided but not yet sent, so a pool counts as
// having room only with a margin of RL_POOL_MARGIN.
localparam int RL_POOL_MARGIN = 3;
vh_tb_txn rl_open[$];
longint rl_t0;
int rl_open_class[4][$];
int rl_pool_slack[$];

function void rl_record_room(int linger, int shares[4], int pool);
  int count[4] = '{default: 0};
  int owed_total = 0;
  int used = 0;
  for (int i = rl_open.size() - 1; i >= 0; i--) begin
    vh_tb_txn t = rl_open[i];
    bit write = t.opc inside {VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL};
    if (t.done && t.t_done + (write ? 400 : linger) < env.now) rl_open.delete(i);
    else if (t.t_wire >= 0) count[t.qos]++;
  end
  for (int c = 0; c < 4; c++) begin
    int owed = rl_retries[c] - rl_grants[c];
    int held = count[c] - owed;
    owed_total += owed;
    if (held > shares[c]) used += held - shares[c];
    rl_open_class[c].push_back(count[c]);
  end
  rl_pool_slack.push_back(pool - used - owed_total);
endfunction

// One load. The 40 requesters first send a burst each, then the cores keep depth reads in
// flight and the I/O agents io_depth requests, half of them writes. Figures are taken over
// the requests issued once every burst request has completed.
task t_retry_load(string name, int burst, int depth, int io_depth, rl_class_e mode, int share = -1,
                  int aging = -1, bit check_room = 0, real retry_limit = -1.0, int window = 10000);
  int think_max = 10;
  int linger = 32;
  int shares[4];
  int pool;
  bit share_fits;
  longint next_issue[VH_RQ_N];
  longint t_settled = -1;
  longint t_end;
  int lines0;
  int lines_done = 0;
  int steady = 0;
  int steady_io = 0;
  int steady_retries = 0;
  int steady_retried = 0;
  int steady_done = 0;
  int class_requests[4] = '{default: 0};
  int class_retries[4] = '{default: 0};
  string per_class = "";
  real retry_rate;
  int burst_retries = 0;
  int burst_left;
  int violations = 0;
  int checked = 0;
  string first_violation = "";
  vh_tb_txn open_writes[$];
  vh_tb_txn bursts[$];
  vh_tb_txn t;

  rl_resend_max = 20;
  void'($value$plusargs("burst=%d", burst));
  void'($value$plusargs("depth=%d", depth));
  void'($value$plusargs("io_depth=%d", io_depth));
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("think_max=%d", think_max));
  void'($value$plusargs("resend_max=%d", rl_resend_max));
  void'($value$plusargs("linger=%d", linger));
  void'($value$plusargs("qos_share=%h", share));
  void'($value$plusargs("qos_aging=%d", aging));
  begin
    int m;
    if ($value$plusargs("class_mode=%d", m)) mode = rl_class_e'(m);
  end

  start();
  if (share >= 0) env.apb_write(VH_REG_QOS_SHARE, 32'(share));
  if (aging >= 0) env.apb_write(VH_REG_QOS_AGING, 32'(aging));
  for (int c = 0; c < 4; c++) shares[c] = share >= 0 ? (share >> (8 * c)) & 'h7f : 8;
  pool = 64 - shares[0] - shares[1] - shares[2] - shares[3];
  share_fits = pool >= 0;
  if (pool < 1) pool = 1;

  fill_llc_pool(40);
  rl_write_lines.delete();
  rl_write_busy.delete();
  for (int k = 0; k < (1 << env.set_w); k++) rl_write_lines.push_back(env.line_at(k, 60));

  // Ordinary link and requester delays
  env.mesh.send_delay_max = 6;
  env.mesh.ret_delay_max  = 4;
  foreach (nd[n]) begin
    nd[n].hold_grants = 1;
    rl_resend_due[n].delete();
    next_issue[n] = 0;
  end
  rl_all.delete();
  rl_open.delete();
  rl_pool_slack.delete();
  for (int c = 0; c < 4; c++) rl_open_class[c].delete();
  rl_t0 = env.now;
  rl_watch_retries();
  env.note("warm-up done");

  // Burst from every requester
  for (int n = 0; n < VH_RQ_N; n++)
    for (int k = 0; k < burst; k++) begin
      line_t line = pool_line();
      nd[n].qos = rl_class(mode, n);
      if (n < VH_CORE_N) begin
        while (nd[n].busy(line) || nd[n].state(line) != VH_ST_I) line = pool_line();
        t = nd[n].read_shared(line);
      end else t = nd[n].read_nosnp(addr_of(line), VH_SIZE_LINE);
      bursts.push_back(t);
      rl_all.push_back(t);
    end
  burst_left = bursts.size();

  // Steady traffic until the window after the burst has passed
  lines0 = lines_in_cores();
  t_end = -1;
  while (t_end < 0 || env.now < t_end) begin
    rl_release_grants();
    rl_record_room(linger, shares, pool);

    if (t_settled < 0) begin
      burst_left = 0;
      foreach (bursts[i]) if (!bursts[i].done) burst_left++;
      if (burst_left == 0) begin
        t_settled = env.now;
        t_end = t_settled + window;
        lines0 = lines_in_cores();
      end
    end

    for (int i = open_writes.size() - 1; i >= 0; i--)
    if (open_writes[i].done) begin
      env.chk.home_end(open_writes[i].line, open_writes[i].expect_data, open_writes[i].expect_psn,
                       open_writes[i].t_issue);
      rl_write_busy.delete(open_writes[i].line);
      open_writes.delete(i);
    end

    for (int n = 0; n < VH_RQ_N; n++) begin
      bit core = n < VH_CORE_N;
      int limit = core ? depth : io_depth;
      if (mode == RL_CLASS_HEAVY_ZERO && core && n >= RL_HEAVY_CORES) limit = 1;
      if (core) drop_settled_lines(nd[n]);
      if (env.now < next_issue[n] || nd[n].outstanding() >= limit) continue;
      nd[n].qos = rl_class(mode, n);
      if (core) begin
        line_t line = pool_line();
        while (nd[n].busy(line) || nd[n].state(line) != VH_ST_I) line = pool_line();
        t = nd[n].read_shared(line);
      end else if (env.rng.chance(50)) begin
        t = nd[n].read_nosnp(addr_of(pool_line()), VH_SIZE_LINE);
      end else begin
        line_t line = rl_write_lines[env.rng.range(0, rl_write_lines.size()-1)];
        if (rl_write_busy.exists(line)) continue;
        rl_write_busy[line] = 1;
        t = io_write_line(n, line);
        open_writes.push_back(t);
      end
      rl_all.push_back(t);
      rl_open.push_back(t);
      if (t_settled >= 0) begin
        steady++;
        if (!core) steady_io++;
      end
      next_issue[n] = env.now + env.rng.range(0, think_max);
    end
    @(posedge env.vif.clk);
  end
  lines_done = lines_in_cores() - lines0;

  // Drain with the resend delay still in force
  while (!env.models_idle() || open_writes.size() > 0) begin
    rl_release_grants();
    rl_record_room(linger, shares, pool);
    for (int i = open_writes.size() - 1; i >= 0; i--)
    if (open_writes[i].done) begin
      env.chk.home_end(open_writes[i].line, open_writes[i].expect_data, open_writes[i].expect_psn,
                       open_writes[i].t_issue);
      rl_write_busy.delete(open_writes[i].line);
      open_writes.delete(i);
    end
    @(posedge env.vif.clk);
  end
  foreach (nd[n]) nd[n].hold_grants = 0;
  settle();

  // Figures over the steady requests
  foreach (rl_all[i]) begin
    t = rl_all[i];
    if (t.t_issue < t_settled) burst_retries += t.retries;
    else if (t.t_issue < t_end) begin
      steady_retries += t.retries;
      class_requests[t.qos]++;
      class_retries[t.qos] += t.retries;
      if (t.retries > 0) steady_retried++;
      if (t.done && t.t_done <= t_end) steady_done++;
    end
  end

  // A RetryAck while the class had room beyond every owed grant, at every cycle from the
  // request's arrival until just after its RetryAck left
  foreach (rl_retried[i]) begin
    int from = int'(rl_arrived_at[i] - rl_t0);
    int to = int'(rl_retry_at[i] - rl_t0) + RL_POOL_MARGIN;
    int q;
    int most = 0;
    int least = 64;
    t = rl_retried[i];
    q = int'(t.qos);
    if (rl_arrived_at[i] < t_settled || to >= rl_pool_slack.size()) continue;
    checked++;
    for (int k = from; k <= to; k++) begin
      if (rl_open_class[q][k] > most) most = rl_open_class[q][k];
      if (rl_pool_slack[k] < least) least = rl_pool_slack[k];
    end
    if ((share_fits && most <= shares[q]) || least >= RL_POOL_MARGIN) begin
      violations++;
      if (first_violation == "")
        first_violation = $sformatf(
            "%s got RetryAck at %0d, arrived at %0d, with at most %0d requests of its class open and at least %0d pool trackers to spare",
            t.describe(),
            rl_retry_at[i],
            rl_arrived_at[i],
            most,
            least
        );
    end
  end

  retry_rate = steady > 0 ? real'(steady_retries) / real'(steady) : 0.0;
  for (int c = 3; c >= 0; c--)
    per_class = {per_class, $sformatf(" class%0d %0d/%0d", c, class_requests[c], class_retries[c])};
  $display("FIGURE %s burst %0d retries; steady %0d requests (%0d I/O) in %0d cycles", name,
           burst_retries, steady, steady_io, window);
  $display("FIGURE %s %0.3f lines/cycle %0.3f requests/cycle %0.3f RetryAcks/request %0d retried",
           name, real'(lines_done) / real'(window), real'(steady_done) / real'(window), retry_rate,
           steady_retried);
  $display("NOTE %s steady requests/RetryAcks:%s", name, per_class);
  $display("FIGURE %s %0d RetryAcks with room, of %0d checked after the burst", name, violations,
           checked);
  if (first_violation != "") $display("NOTE %s first: %s", name, first_violation);
  if (check_room)
    expect_that(violations == 0, $sformatf(
                "%0d RetryAcks while the class had room for every owed grant, first: %s",
                violations,
                first_violation
                ));
  if (retry_limit >= 0.0)
    expect_that(retry_rate <= retry_limit, $sformatf(
                "%0.3f RetryAcks per request after the burst, over %0.2f", retry_rate, retry_limit
                ));
  env.finish();
endtask

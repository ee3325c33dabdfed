// Request arbiter unit testbench with a cycle-level reference model
module tb_arb;

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_regmap.vh"

  // Figures of the specification that the model needs
  localparam int GRANT_SLOTS = 32;
  localparam int QUEUE_N = 128;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic ing_req_valid;
  logic [VH_REQ_W-1:0] ing_req_flit;
  wire arb_ing_req_ready;
  logic trk_arb_free_valid;
  logic [VH_TRK_W-1:0] trk_arb_free_idx;
  logic [6:0] cfg_pf_thresh;
  logic [27:0] cfg_qos_share;
  logic [15:0] cfg_grant_reclaim;
  logic [7:0] cfg_qos_aging;
  logic rsp_out_valid;
  logic [VH_RSP_W-1:0] rsp_out_flit;
  logic cmp_arb_rsp_ready;
  logic dir_init_done;
  wire arb_trk_alloc_valid;
  wire [VH_TRK_W-1:0] arb_trk_alloc_idx;
  wire [VH_REQ_W-1:0] arb_trk_alloc_flit;
  wire arb_cmp_rsp_valid;
  wire [3:0] arb_cmp_rsp_opc;
  wire [6:0] arb_cmp_rsp_tgt;
  wire [7:0] arb_cmp_rsp_txnid;
  wire [1:0] arb_cmp_rsp_qos;
  wire arb_ev_valid;
  wire [VH_EV_W-1:0] arb_ev_class;
  wire [VH_PA_W-1:0] arb_ev_addr;
  wire [VH_NODE_W-1:0] arb_ev_node;
  wire [VH_EV_INFO_W-1:0] arb_ev_info;
  wire [VH_EV_N-1:0] arb_ev_cnt;
  wire arb_perf_accept;
  wire arb_perf_retry;
  wire arb_perf_decline;

  // The ingress counts a credited request once, when it is first presented here
  logic req_waiting;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_waiting <= 1'b0;
    else req_waiting <= ing_req_valid && !arb_ing_req_ready;
  end

  wire hold_add_valid = ing_req_valid && !req_waiting && ing_req_flit[VH_REQ_CRD_BIT];
  wire [VH_RQ_W-1:0] hold_add_requester = ing_req_flit[VH_REQ_SRC_LSB+:VH_RQ_W];
  wire [VH_QOS_W-1:0] hold_add_qos = ing_req_flit[VH_REQ_QOS_LSB+:VH_QOS_W];

  vh_arb dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_req_valid(ing_req_valid),
      .ing_req_flit(ing_req_flit),
      .arb_ing_req_ready(arb_ing_req_ready),
      .ing_arb_hold_add_valid(hold_add_valid),
      .ing_arb_hold_add_requester(hold_add_requester),
      .ing_arb_hold_add_qos(hold_add_qos),
      .ing_arb_hold_drop_valid(1'b0),
      .ing_arb_hold_drop_requester({VH_RQ_W{1'b0}}),
      .ing_arb_hold_drop_qos({VH_QOS_W{1'b0}}),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx),
      .cfg_pf_thresh(cfg_pf_thresh),
      .cfg_qos_share(cfg_qos_share),
      .cfg_grant_reclaim(cfg_grant_reclaim),
      .cfg_qos_aging(cfg_qos_aging),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .cmp_arb_rsp_ready(cmp_arb_rsp_ready),
      .dir_init_done(dir_init_done),
      .arb_trk_alloc_valid(arb_trk_alloc_valid),
      .arb_trk_alloc_idx(arb_trk_alloc_idx),
      .arb_trk_alloc_flit(arb_trk_alloc_flit),
      .arb_cmp_rsp_valid(arb_cmp_rsp_valid),
      .arb_cmp_rsp_opc(arb_cmp_rsp_opc),
      .arb_cmp_rsp_tgt(arb_cmp_rsp_tgt),
      .arb_cmp_rsp_txnid(arb_cmp_rsp_txnid),
      .arb_cmp_rsp_qos(arb_cmp_rsp_qos),
      .arb_ev_valid(arb_ev_valid),
      .arb_ev_class(arb_ev_class),
      .arb_ev_addr(arb_ev_addr),
      .arb_ev_node(arb_ev_node),
      .arb_ev_info(arb_ev_info),
      .arb_ev_cnt(arb_ev_cnt),
      .arb_perf_accept(arb_perf_accept),
      .arb_perf_retry(arb_perf_retry),
      .arb_perf_decline(arb_perf_decline)
  );

  // Failure reporting
  int errors = 0;
  bit trace = 1'b0;
  longint cycle = 0;
  string test_name = "none";

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%s] cycle %0d: %s", test_name, cycle, msg);
    if (errors >= 10) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Test knobs
  int req_rate = 0;  // percent chance of a new request per cycle
  int pf_rate = 0;  // percent of new requests that are prefetches
  int qos_mask = 4'hf;
  int life_min = 4;
  int life_max = 40;
  bit trk_hold = 1'b0;
  int cmp_ready_pct = 100;
  int egr_pct = 100;
  bit egr_stall = 1'b0;
  int resend_min = 2;
  int resend_max = 10;
  // In direct mode a queued request is presented at the next edge and trackers are
  // released only from free_q, so a case can line events up in one cycle
  bit direct = 1'b0;
  int free_q[$];

  function automatic logic [VH_REQ_W-1:0] make_req(input int opc, input int src, input int txn,
                                                   input int qos, input bit credited,
                                                   input logic [VH_PA_W-1:0] addr);
    logic [VH_REQ_W-1:0] f;
    f = '0;
    f[VH_REQ_OPC_LSB+:VH_REQ_OPC_W] = opc[4:0];
    f[VH_REQ_SRC_LSB+:VH_NODE_W] = src[6:0];
    f[VH_REQ_TGT_LSB+:VH_NODE_W] = 7'd64;
    f[VH_REQ_TXN_LSB+:VH_TXN_W] = txn[7:0];
    f[VH_REQ_QOS_LSB+:VH_QOS_W] = qos[1:0];
    f[VH_REQ_CRD_BIT] = credited;
    f[VH_REQ_SIZE_LSB+:VH_REQ_SIZE_W] = VH_SIZE_LINE;
    f[VH_REQ_ADDR_LSB+:VH_PA_W] = addr;
    return f;
  endfunction

  // Requester side
  logic [VH_REQ_W-1:0] in_q[$];
  logic [VH_REQ_W-1:0] retried[VH_RQ_N][VH_QOS_N][$];
  typedef struct {
    logic [VH_REQ_W-1:0] flit;
    longint due;
  } resend_t;
  resend_t resend_q[$];
  int txn_next[VH_RQ_N];
  int outstanding = 0;
  int n_issued = 0;
  int n_accepted = 0;
  int n_declined = 0;
  int n_retry_seen = 0;
  int n_grant_seen = 0;
  int n_late = 0;
  int n_reclaim = 0;
  int n_race = 0;
  int age_top = 0;
  bit over_seen = 1'b0;
  int n_accepted_class[VH_QOS_N];
  int stall_run = 0;
  int stall_max = 0;
  longint crd_taken[VH_RQ_N][VH_QOS_N];
  int grant_order[$];
  longint grant_out_cycle[$];
  int grant_class_log[$];

  // Longest wait of a request at the arbiter input
  always @(posedge clk) begin
    if (rst_n && dir_init_done && ing_req_valid && !arb_ing_req_ready) begin
      stall_run++;
      if (stall_run > stall_max) stall_max = stall_run;
    end else stall_run = 0;
  end

  // Cycle of the last credited request taken from each requester and class
  always @(posedge clk) begin
    if (rst_n && ing_req_valid && arb_ing_req_ready && ing_req_flit[VH_REQ_CRD_BIT])
      crd_taken[ing_req_flit[VH_REQ_SRC_LSB+:VH_RQ_W]][ing_req_flit[VH_REQ_QOS_LSB+:VH_QOS_W]] = cycle;
  end

  task automatic issue(input int opc, input int src, input int qos);
    logic [VH_PA_W-1:0] addr;
    addr = {$urandom(), $urandom()} & 48'hffff_ffff_ffc0;
    in_q.push_back(make_req(opc, src, txn_next[src], qos, 1'b0, addr));
    txn_next[src] = (txn_next[src] + 1) % 256;
    outstanding++;
    n_issued++;
  endtask

  function automatic int pick_qos();
    int q;
    do q = $urandom_range(3, 0); while (!qos_mask[q]);
    return q;
  endfunction

  // Ingress driver and traffic source
  always @(posedge clk) begin
    if (!rst_n) begin
      ing_req_valid <= 1'b0;
    end else begin
      bit busy;
      busy = ing_req_valid && !arb_ing_req_ready;
      if (req_rate > 0 && $urandom_range(99, 0) < req_rate && in_q.size() < 16)
        issue(($urandom_range(99, 0) < pf_rate) ? VH_REQ_PREFETCH : VH_REQ_RD_SHARED,
              $urandom_range(VH_RQ_N - 1, 0), pick_qos());
      for (int i = 0; i < resend_q.size(); i++) begin
        if (resend_q[i].due <= cycle) begin
          in_q.push_back(resend_q[i].flit);
          resend_q.delete(i);
          break;
        end
      end
      if (!busy) begin
        if (in_q.size() > 0 && (direct || $urandom_range(3, 0) != 0)) begin
          ing_req_valid <= 1'b1;
          ing_req_flit  <= in_q.pop_front();
        end else begin
          ing_req_valid <= 1'b0;
          ing_req_flit  <= {$urandom(), $urandom(), $urandom()};
        end
      end
    end
  end

  // Completion generator and response egress
  typedef struct {
    logic [VH_RSP_W-1:0] flit;
    longint due;
  } egr_t;
  egr_t egr_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_arb_rsp_ready <= 1'b0;
      rsp_out_valid <= 1'b0;
      egr_q.delete();
    end else begin
      if (arb_cmp_rsp_valid && cmp_arb_rsp_ready) begin
        egr_t e;
        e.flit = '0;
        e.flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] = arb_cmp_rsp_opc;
        e.flit[VH_RSP_SRC_LSB+:VH_NODE_W] = 7'd64;
        e.flit[VH_RSP_TGT_LSB+:VH_NODE_W] = arb_cmp_rsp_tgt;
        e.flit[VH_RSP_TXN_LSB+:VH_TXN_W] = arb_cmp_rsp_txnid;
        e.flit[VH_RSP_QOS_LSB+:VH_QOS_W] = arb_cmp_rsp_qos;
        e.due = cycle + 2;
        egr_q.push_back(e);
      end
      cmp_arb_rsp_ready <= ($urandom_range(99, 0) < cmp_ready_pct);

      rsp_out_valid <= 1'b0;
      if (!egr_stall && egr_q.size() > 0 && egr_q[0].due <= cycle && $urandom_range(
              99, 0
          ) < egr_pct) begin
        rsp_out_valid <= 1'b1;
        rsp_out_flit  <= egr_q.pop_front().flit;
      end else if ($urandom_range(7, 0) == 0) begin
        // Other traffic on the response channel
        logic [VH_RSP_W-1:0] other;
        other = {$urandom(), $urandom()};
        other[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] = VH_RSP_COMP;
        rsp_out_valid <= 1'b1;
        rsp_out_flit  <= other;
      end
    end
  end

  // Requesters react to responses on the port
  always @(posedge clk) begin
    if (rst_n && rsp_out_valid) begin
      int opc;
      int rq;
      int q;
      opc = rsp_out_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
      rq  = rsp_out_flit[VH_RSP_TGT_LSB+:VH_NODE_W];
      q   = rsp_out_flit[VH_RSP_QOS_LSB+:VH_QOS_W];
      if (opc == VH_RSP_RETRY_ACK) begin
        logic [VH_REQ_W-1:0] f;
        f = '0;
        n_retry_seen++;
        // Rebuild the request from its sender's record
        for (int i = 0; i < sent_log[rq].size(); i++) begin
          if (sent_log[rq][i][VH_REQ_TXN_LSB+:VH_TXN_W] == rsp_out_flit[VH_RSP_TXN_LSB+:VH_TXN_W]) begin
            f = sent_log[rq][i];
            sent_log[rq].delete(i);
            break;
          end
        end
        if (f == '0)
          fail($sformatf(
               "RetryAck for unknown txn %0d of %0d", rsp_out_flit[VH_RSP_TXN_LSB+:VH_TXN_W], rq));
        else retried[rq][q].push_back(f);
      end else if (opc == VH_RSP_PCRD_GRANT) begin
        n_grant_seen++;
        grant_out_cycle.push_back(cycle);
        grant_order.push_back(rq);
        grant_class_log.push_back(q);
        if (retried[rq][q].size() > 0) begin
          resend_t r;
          r.flit = retried[rq][q].pop_front();
          r.flit[VH_REQ_CRD_BIT] = 1'b1;
          r.due = cycle + $urandom_range(resend_max, resend_min);
          resend_q.push_back(r);
        end
      end else if (opc == VH_RSP_DECLINED) begin
        for (int i = 0; i < sent_log[rq].size(); i++) begin
          if (sent_log[rq][i][VH_REQ_TXN_LSB+:VH_TXN_W] == rsp_out_flit[VH_RSP_TXN_LSB+:VH_TXN_W]) begin
            sent_log[rq].delete(i);
            break;
          end
        end
      end
    end
  end

  // Requests taken by the arbiter and waiting for an answer
  logic [VH_REQ_W-1:0] sent_log[VH_RQ_N][$];
  always @(posedge clk) begin
    if (rst_n && ing_req_valid && arb_ing_req_ready)
      sent_log[ing_req_flit[VH_REQ_SRC_LSB+:VH_RQ_W]].push_back(ing_req_flit);
  end

  // Tracker unit
  int trk_life[VH_TRK_N];
  bit trk_busy[VH_TRK_N];
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_arb_free_valid <= 1'b0;
      foreach (trk_busy[i]) begin
        trk_busy[i] = 1'b0;
        trk_life[i] = 0;
      end
    end else begin
      int start;
      bit freed;
      if (trk_arb_free_valid) trk_busy[trk_arb_free_idx] = 1'b0;
      if (arb_trk_alloc_valid) begin
        if (trk_busy[arb_trk_alloc_idx])
          fail($sformatf("tracker %0d allocated twice", arb_trk_alloc_idx));
        trk_busy[arb_trk_alloc_idx] = 1'b1;
        trk_life[arb_trk_alloc_idx] = $urandom_range(life_max, life_min);
      end
      foreach (trk_life[i]) if (trk_busy[i] && trk_life[i] > 0) trk_life[i]--;
      trk_arb_free_valid <= 1'b0;
      freed = 1'b0;
      start = $urandom_range(VH_TRK_N - 1, 0);
      if (direct) begin
        if (free_q.size() > 0) begin
          trk_arb_free_valid <= 1'b1;
          trk_arb_free_idx   <= VH_TRK_W'(free_q.pop_front());
        end
      end else if (!trk_hold) begin
        for (int k = 0; k < VH_TRK_N && !freed; k++) begin
          int t;
          t = (start + k) % VH_TRK_N;
          if (trk_busy[t] && trk_life[t] == 0 && !(trk_arb_free_valid && trk_arb_free_idx == t)) begin
            trk_arb_free_valid <= 1'b1;
            trk_arb_free_idx   <= t[VH_TRK_W-1:0];
            freed = 1'b1;
          end
        end
      end
    end
  end

  // Release exactly one held tracker, for directed tests
  task automatic release_one();
    for (int t = 0; t < VH_TRK_N; t++) begin
      if (trk_busy[t] && trk_life[t] > 0) begin
        trk_life[t] = 0;
        return;
      end
    end
  endtask

  // Reference model
  int free_m;
  int held_m[VH_QOS_N];
  int age_m[VH_QOS_N];
  logic [27:0] share_use_m;
  logic [7:0] aging_use_m;
  typedef struct {
    int rq;
    int qos;
  } owed_t;
  owed_t queue_m[$];
  int over_m[VH_QOS_N][VH_RQ_N];
  int last_m[VH_QOS_N];
  int over_class_m;
  bit waited_m;
  int lost_m;
  int trk_class_m[VH_TRK_N];
  typedef struct {
    int rq;
    int qos;
    bit sent;
    longint ts;
    int late0;
  } grant_t;
  grant_t gr_m[$];

  bit exp_alloc;
  logic [VH_REQ_W-1:0] exp_alloc_flit;
  bit exp_rsp;
  int exp_rsp_opc, exp_rsp_tgt, exp_rsp_txn, exp_rsp_qos;
  bit exp_late, exp_accept, exp_retry, exp_decline;
  logic [VH_REQ_W-1:0] exp_late_flit;
  bit prev_rsp_valid, prev_rsp_ready;
  int n_setting;

  task automatic model_reset();
    free_m = VH_TRK_N;
    foreach (held_m[c]) begin
      held_m[c] = 0;
      age_m[c]  = 0;
      last_m[c] = VH_RQ_N - 1;
      foreach (over_m[c][r]) over_m[c][r] = 0;
    end
    gr_m.delete();
    queue_m.delete();
    over_class_m = 0;
    waited_m = 0;
    lost_m = 0;
    share_use_m = {4{7'd8}};
    aging_use_m = VH_RST_QOS_AGING;
    exp_alloc = 0;
    exp_rsp = 0;
    exp_late = 0;
    exp_accept = 0;
    exp_retry = 0;
    exp_decline = 0;
    prev_rsp_valid = 0;
    prev_rsp_ready = 0;
  endtask

  // The arbiter uses the settings of the cycle before
  function automatic int share_of(input int c);
    return int'(share_use_m[c*7+:7]);
  endfunction

  // Grants owed in a class
  function automatic int over_total(input int c);
    int n;
    n = 0;
    foreach (over_m[c][r]) n += over_m[c][r];
    return n;
  endfunction

  function automatic bit over_any();
    for (int c = 0; c < VH_QOS_N; c++) if (over_total(c) > 0) return 1;
    return 0;
  endfunction

  function automatic int queued(input int c);
    int n;
    n = 0;
    foreach (queue_m[i]) if (queue_m[i].qos == c) n++;
    return n;
  endfunction

  function automatic int owed_total(input int c);
    return queued(c) + over_total(c);
  endfunction

  // Grants of a requester and class whose PCrdGrant has left, the only ones a resend can use
  function automatic int key_count(input int rq, input int q);
    int n;
    n = 0;
    foreach (gr_m[i]) if (gr_m[i].rq == rq && gr_m[i].qos == q && gr_m[i].sent) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      int shared_size, shared_used, sum, owed_sum;
      bit own[VH_QOS_N];
      bit accept[VH_QOS_N];
      bit elig[VH_QOS_N];
      bit aged[VH_QOS_N];
      bit cand[VH_QOS_N];
      bit any_aged, any_elig, any_queued, shared_room, rsp_free, gfire;
      bit grant_ready, reply_first;
      int gclass, pick;
      int free0;
      int pend0 [VH_QOS_N];
      int hit0;

      // Outputs that show the previous cycle's decisions
      if (arb_trk_alloc_valid !== exp_alloc)
        fail($sformatf("alloc valid %0b, model %0b", arb_trk_alloc_valid, exp_alloc));
      else if (exp_alloc && arb_trk_alloc_flit !== exp_alloc_flit)
        fail("allocated request differs");
      if (arb_trk_alloc_valid)
        trk_class_m[arb_trk_alloc_idx] = int'(arb_trk_alloc_flit[VH_REQ_QOS_LSB+:VH_QOS_W]);
      begin
        bit loaded;
        loaded = arb_cmp_rsp_valid && (!prev_rsp_valid || prev_rsp_ready);
        if (loaded !== exp_rsp) fail($sformatf("response load %0b, model %0b", loaded, exp_rsp));
        else if (loaded && (arb_cmp_rsp_opc != exp_rsp_opc || arb_cmp_rsp_tgt != exp_rsp_tgt ||
                            arb_cmp_rsp_txnid != exp_rsp_txn || arb_cmp_rsp_qos != exp_rsp_qos))
          fail($sformatf(
               "response opc %0d tgt %0d txn %0d qos %0d, model opc %0d tgt %0d txn %0d qos %0d",
               arb_cmp_rsp_opc,
               arb_cmp_rsp_tgt,
               arb_cmp_rsp_txnid,
               arb_cmp_rsp_qos,
               exp_rsp_opc,
               exp_rsp_tgt,
               exp_rsp_txn,
               exp_rsp_qos
               ));
      end
      if (arb_perf_accept !== exp_accept || arb_perf_retry !== exp_retry || arb_perf_decline !== exp_decline)
        fail("performance pulses differ from the model");
      if (exp_late && !(arb_ev_valid && arb_ev_class == VH_EV_LATE_GRANT))
        fail("late grant not logged");
      else if (exp_late && (arb_ev_node != exp_late_flit[VH_REQ_SRC_LSB+:VH_NODE_W] ||
                            arb_ev_addr != exp_late_flit[VH_REQ_ADDR_LSB+:VH_PA_W]))
        fail("late grant logged with the wrong node or address");
      if (arb_ev_cnt[VH_EV_LATE_GRANT] !== exp_late) fail("late grant count pulse differs");
      if (exp_late) n_late++;
      if (exp_accept) begin
        n_accepted++;
        n_accepted_class[exp_alloc_flit[VH_REQ_QOS_LSB+:VH_QOS_W]]++;
        outstanding--;
      end
      if (exp_decline) begin
        n_declined++;
        outstanding--;
      end

      // Reclaims are checked against the grants the model knows to have expired
      if (arb_ev_cnt[VH_EV_GRANT_RECLAIM] !== (arb_ev_valid && arb_ev_class == VH_EV_GRANT_RECLAIM))
        fail("reclaim count pulse differs from the log");
      if (arb_ev_valid && arb_ev_class == VH_EV_GRANT_RECLAIM) begin
        int rq, q, best;
        rq = arb_ev_node;
        q = arb_ev_info[15:14];
        best = -1;
        foreach (gr_m[i])
        if (gr_m[i].rq == rq && gr_m[i].qos == q && gr_m[i].sent &&
              gr_m[i].ts + cfg_grant_reclaim + 1 <= cycle - 1 && (best < 0 || gr_m[i].ts < gr_m[best].ts))
          best = i;
        if (best < 0)
          fail($sformatf("reclaim of requester %0d class %0d with no expired grant", rq, q));
        else begin
          if (trace) $display("%0d model: reclaim %0d/%0d", cycle, rq, q);
          gr_m.delete(best);
          free_m++;
          held_m[q]--;
          n_reclaim++;
          if (crd_taken[rq][q] >= cycle - 2 && crd_taken[rq][q] <= cycle) n_race++;
        end
      end
      // A cycle that logs a late grant reclaims nothing, so each one adds to the deadline
      foreach (gr_m[i])
      if (gr_m[i].sent &&
            cycle > gr_m[i].ts + cfg_grant_reclaim + 24 + gr_m.size() + n_late - gr_m[i].late0)
        fail($sformatf("grant of requester %0d not reclaimed", gr_m[i].rq));

      // Class state
      sum = 0;
      shared_used = 0;
      for (int c = 0; c < VH_QOS_N; c++) begin
        sum += share_of(c);
        own[c] = held_m[c] < share_of(c);
        if (!own[c]) shared_used += held_m[c] - share_of(c);
      end
      shared_size = (sum >= VH_TRK_N - 1) ? 1 : VH_TRK_N - sum;
      shared_room = shared_used < shared_size;
      owed_sum = 0;
      for (int c = 0; c < VH_QOS_N; c++) owed_sum += owed_total(c);
      for (int c = 0; c < VH_QOS_N; c++)
      accept[c] = share_of(c) - held_m[c] > owed_total(c) || shared_size - shared_used > owed_sum;
      any_elig = 0;
      for (int c = 0; c < VH_QOS_N; c++) begin
        elig[c] = owed_total(c) > 0 && free_m > 0 && (own[c] || shared_room);
        aged[c] = elig[c] && age_m[c] >= aging_use_m;
        any_elig |= elig[c];
      end
      // Queued retries first: the oldest of an aged class, else the oldest of the highest
      // class. Without any, the overflow classes take turns downward.
      gclass = 0;
      pick = -1;
      any_queued = 0;
      any_aged = 0;
      for (int c = 0; c < VH_QOS_N; c++) begin
        cand[c] = elig[c] && queued(c) > 0;
        if (cand[c]) begin
          any_queued = 1;
          gclass = c;
          if (aged[c]) any_aged = 1;
        end
      end
      if (any_queued) begin
        foreach (queue_m[i])
        if (pick < 0 && (any_aged ? cand[queue_m[i].qos] && aged[queue_m[i].qos] :
                           queue_m[i].qos == gclass))
          pick = i;
        gclass = queue_m[pick].qos;
      end else begin
        for (int k = VH_QOS_N; k >= 1; k--)
        if (elig[(over_class_m+4*VH_QOS_N-k)%VH_QOS_N])
          gclass = (over_class_m + 4 * VH_QOS_N - k) % VH_QOS_N;
      end
      rsp_free = !arb_cmp_rsp_valid || cmp_arb_rsp_ready;
      free0 = free_m;
      for (int c = 0; c < VH_QOS_N; c++) pend0[c] = owed_total(c);
      hit0 = key_count(int'(ing_req_flit[VH_REQ_SRC_LSB+:VH_NODE_W]),
                       int'(ing_req_flit[VH_REQ_QOS_LSB+:VH_QOS_W]));

      // A request that needs a reply goes ahead of a grant that did not wait the cycle before
      begin
        int q0;
        bit pf0, class0;
        q0 = ing_req_flit[VH_REQ_QOS_LSB+:VH_QOS_W];
        pf0 = ing_req_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W] == VH_REQ_PREFETCH &&
            free0 < cfg_pf_thresh;
        class0 = accept[q0];
        reply_first = ing_req_valid && dir_init_done &&
            !(ing_req_flit[VH_REQ_CRD_BIT] && hit0 > 0) && (pf0 || !(class0 && free0 > 0));
      end
      grant_ready = any_elig && gr_m.size() < GRANT_SLOTS && rsp_free;
      // A grant goes first after losing the response register in four cycles in a row
      gfire = grant_ready && (waited_m || !reply_first);
      waited_m = grant_ready && !gfire && lost_m >= 3;
      lost_m = (grant_ready && !gfire) ? lost_m + 1 : 0;

      exp_alloc = 0;
      exp_rsp = 0;
      exp_late = 0;
      exp_accept = 0;
      exp_retry = 0;
      exp_decline = 0;

      // Grant
      if (gfire) begin
        grant_t g;
        if (pick >= 0) begin
          g.rq = queue_m[pick].rq;
          queue_m.delete(pick);
        end else begin
          for (int k = 1; k <= VH_RQ_N; k++) begin
            g.rq = (last_m[gclass] + k) % VH_RQ_N;
            if (over_m[gclass][g.rq] > 0) break;
          end
          over_m[gclass][g.rq]--;
          last_m[gclass] = g.rq;
          over_class_m   = gclass;
        end
        g.qos = gclass;
        g.sent = 0;
        g.ts = 0;
        g.late0 = 0;
        gr_m.push_back(g);
        if (trace) $display("%0d model: grant %0d/%0d", cycle, g.rq, gclass);
        exp_rsp = 1;
        exp_rsp_opc = VH_RSP_PCRD_GRANT;
        exp_rsp_tgt = g.rq;
        exp_rsp_txn = 0;
        exp_rsp_qos = gclass;
        free_m--;
        held_m[gclass]++;
        for (int c = 0; c < VH_QOS_N; c++) begin
          if (c != gclass && elig[c] && age_m[c] < 255) age_m[c]++;
          if (age_m[c] > age_top) age_top = age_m[c];
        end
      end

      // A class owed nothing at the start of the cycle restarts its aging count
      for (int c = 0; c < VH_QOS_N; c++) if (pend0[c] == 0) age_m[c] = 0;

      // Request
      if (ing_req_valid) begin
        int src, q, opc, txn, hit, pick;
        bit crd, uses_grant, pfdec, class_ok, trk_ok, new_ok, reply_ok, ready_m;
        src = ing_req_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
        q = ing_req_flit[VH_REQ_QOS_LSB+:VH_QOS_W];
        opc = ing_req_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W];
        txn = ing_req_flit[VH_REQ_TXN_LSB+:VH_TXN_W];
        crd = ing_req_flit[VH_REQ_CRD_BIT];
        hit = hit0;
        uses_grant = crd && hit > 0;
        pfdec = opc == VH_REQ_PREFETCH && free0 < cfg_pf_thresh;
        class_ok = accept[q];
        trk_ok = (free0 > 0) && (!gfire || free0 >= 2);
        new_ok = class_ok && trk_ok;
        reply_ok = rsp_free && !gfire;
        if (!dir_init_done) ready_m = 0;
        else if (uses_grant) ready_m = 1;
        else if (pfdec) ready_m = reply_ok;
        else if (new_ok) ready_m = 1;
        else ready_m = reply_ok;
        if (arb_ing_req_ready !== ready_m) begin
          fail($sformatf("ready %0b, model %0b", arb_ing_req_ready, ready_m));
          $display(
              "  src %0d qos %0d opc %0d crd %0b hit %0d pfdec %0b class_ok %0b trk_ok %0b gfire %0b free %0d",
              src, q, opc, crd, hit, pfdec, class_ok, trk_ok, gfire, free_m);
          $display("  held %0d %0d %0d %0d owed %0d %0d %0d %0d grants %0d shared_room %0b",
                   held_m[0], held_m[1], held_m[2], held_m[3], pend0[0], pend0[1], pend0[2],
                   pend0[3], gr_m.size(), shared_room);
        end
        if (ready_m) begin
          exp_late = crd && !uses_grant;
          exp_late_flit = ing_req_flit;
          if (uses_grant) begin
            pick = -1;
            // The grant that left first is used
            foreach (gr_m[i])
            if (gr_m[i].rq == src && gr_m[i].qos == q && gr_m[i].sent)
              if (pick < 0 || gr_m[i].ts < gr_m[pick].ts) pick = i;
            if (trace)
              $display("%0d model: use %0d/%0d pick %0d of %0d", cycle, src, q, pick, gr_m.size());
            gr_m.delete(pick);
            exp_alloc = 1;
            exp_alloc_flit = ing_req_flit;
            exp_accept = 1;
          end else if (pfdec) begin
            exp_rsp = 1;
            exp_rsp_opc = VH_RSP_DECLINED;
            exp_rsp_tgt = src;
            exp_rsp_txn = txn;
            exp_rsp_qos = q;
            exp_decline = 1;
          end else if (new_ok) begin
            exp_alloc = 1;
            exp_alloc_flit = ing_req_flit;
            exp_accept = 1;
            free_m--;
            held_m[q]++;
          end else begin
            exp_rsp = 1;
            exp_rsp_opc = VH_RSP_RETRY_ACK;
            exp_rsp_tgt = src;
            exp_rsp_txn = txn;
            exp_rsp_qos = q;
            exp_retry = 1;
            if (queue_m.size() < QUEUE_N && !over_any()) queue_m.push_back('{rq: src, qos: q});
            else begin
              if (over_m[q][src] < 256) over_m[q][src]++;
              over_seen = 1'b1;
            end
          end
        end
      end

      // Tracker returns and grants leaving egress
      if (trk_arb_free_valid) begin
        free_m++;
        held_m[trk_class_m[trk_arb_free_idx]]--;
      end
      if (rsp_out_valid && rsp_out_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] == VH_RSP_PCRD_GRANT) begin
        int rq, q;
        rq = rsp_out_flit[VH_RSP_TGT_LSB+:VH_NODE_W];
        q  = rsp_out_flit[VH_RSP_QOS_LSB+:VH_QOS_W];
        foreach (gr_m[i]) begin
          if (gr_m[i].rq == rq && gr_m[i].qos == q && !gr_m[i].sent) begin
            gr_m[i].sent  = 1;
            gr_m[i].ts    = cycle;
            gr_m[i].late0 = n_late;
            break;
          end
        end
      end

      // Changed settings are used from the next cycle, with every aging count at 0
      if (cfg_qos_share != share_use_m || cfg_qos_aging != aging_use_m) begin
        foreach (age_m[c]) age_m[c] = 0;
        n_setting++;
      end
      share_use_m = cfg_qos_share;
      aging_use_m = cfg_qos_aging;

      prev_rsp_valid = arb_cmp_rsp_valid;
      prev_rsp_ready = cmp_arb_rsp_ready;
    end
  end

  // Test sequencing
  task automatic start_test(input string name, input logic [27:0] share, input int aging,
                            input int reclaim, input int pf_thresh);
    test_name = name;
    rst_n <= 1'b0;
    dir_init_done <= 1'b0;
    req_rate  = 0;
    trk_hold  = 0;
    egr_stall = 0;
    cfg_qos_share <= share;
    cfg_qos_aging <= aging[7:0];
    cfg_grant_reclaim <= reclaim[15:0];
    cfg_pf_thresh <= pf_thresh[6:0];
    // Requester state is cleared once the reset is in, so nothing in flight refills it
    @(posedge clk);
    in_q.delete();
    resend_q.delete();
    foreach (retried[r, c]) retried[r][c].delete();
    foreach (sent_log[r]) sent_log[r].delete();
    foreach (txn_next[r]) txn_next[r] = 0;
    grant_order.delete();
    grant_class_log.delete();
    grant_out_cycle.delete();
    free_q.delete();
    direct = 1'b0;
    outstanding = 0;
    n_issued = 0;
    n_accepted = 0;
    n_declined = 0;
    n_retry_seen = 0;
    n_grant_seen = 0;
    n_late = 0;
    n_reclaim = 0;
    n_race = 0;
    age_top = 0;
    over_seen = 1'b0;
    foreach (n_accepted_class[c]) n_accepted_class[c] = 0;
    stall_max = 0;
    foreach (crd_taken[r, c]) crd_taken[r][c] = -10;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    dir_init_done <= 1'b1;
    @(posedge clk);
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    req_rate = 0;
    trk_hold = 0;
    egr_stall = 0;
    direct = 0;
    while ((outstanding > 0 || in_q.size() > 0 || resend_q.size() > 0 || free_m != VH_TRK_N) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding != 0) fail($sformatf("%0d requests never completed", outstanding));
    if (free_m != VH_TRK_N) begin
      fail($sformatf("model holds %0d trackers after drain", VH_TRK_N - free_m));
      foreach (gr_m[i])
      $display(
          "  grant to %0d class %0d sent %0b at %0d",
          gr_m[i].rq,
          gr_m[i].qos,
          gr_m[i].sent,
          gr_m[i].ts
      );
      foreach (held_m[c]) $display("  class %0d held %0d owed %0d", c, held_m[c], owed_total(c));
      foreach (trk_busy[t])
      if (trk_busy[t]) $display("  tracker %0d busy, life %0d", t, trk_life[t]);
      $display("  design slots %h sent %h", dut.slot_live, dut.slot_sent);
    end
    repeat (4) @(posedge clk);
    if (dut.free_count != VH_TRK_N)
      fail($sformatf("design free count %0d after drain", dut.free_count));
    $display(
        "[%s] issued %0d accepted %0d declined %0d retries %0d grants %0d late %0d reclaimed %0d",
        test_name, n_issued, n_accepted, n_declined, n_retry_seen, n_grant_seen, n_late, n_reclaim);
  endtask

  // Forty requesters retried at once, then granted in the order they were retried
  task automatic test_retry_forty();
    int order[$];
    start_test("retry_forty", 28'h0, 16, 16'h1000, 0);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 0);
    wait (n_accepted == VH_TRK_N);
    for (int i = 0; i < VH_RQ_N; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) issue(VH_REQ_RD_UNIQUE, order[i], 0);
    wait (n_retry_seen == VH_RQ_N);
    repeat (20) @(posedge clk);
    if (n_accepted != VH_TRK_N) fail("a request was accepted while every tracker was busy");
    for (int i = 0; i < VH_RQ_N; i++) begin
      release_one();
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
    trk_hold = 0;
    drain(20000);
    if (grant_order.size() != VH_RQ_N)
      fail($sformatf("%0d grants for 40 retried requests", grant_order.size()));
    foreach (order[i])
      if (i < grant_order.size() && grant_order[i] != order[i])
        fail($sformatf(
             "grant %0d went to requester %0d, retried order says %0d", i, grant_order[i], order[i]
             ));
  endtask

  // Grants reclaimed while the response channel has no credit, then late credited resends
  task automatic test_reclaim();
    start_test("reclaim", 28'h0, 16, 30, 0);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, i % 4);
    wait (n_accepted == VH_TRK_N);
    for (int i = 0; i < 12; i++) issue(VH_REQ_RD_SHARED, i, i % 4);
    wait (n_retry_seen == 12);
    egr_stall = 1;
    for (int i = 0; i < 6; i++) release_one();
    trk_hold = 0;
    life_min = 200;
    life_max = 200;
    repeat (100) @(posedge clk);
    resend_min = 80;
    resend_max = 120;
    egr_stall  = 0;
    drain(20000);
    resend_min = 2;
    resend_max = 10;
    if (n_reclaim == 0) fail("no grant was reclaimed");
    if (n_late == 0) fail("no late grant was seen");
  endtask

  // Prefetch declined when few trackers are free
  task automatic test_prefetch();
    start_test("prefetch", {7'd4, 7'd4, 7'd4, 7'd4}, 16, 16'h1000, 8);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < 58; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, i % 4);
    wait (n_accepted == 58);
    for (int i = 0; i < 8; i++) issue(VH_REQ_PREFETCH, i, i % 4);
    wait (n_declined == 8);
    drain(20000);
  endtask

  // Every requester in one class with several retried requests each. The input must never
  // wait for more than the run of grants that can hold the reply register.
  task automatic test_one_class(input string name, input int per);
    start_test(name, 28'h0, 16, 16'h1000, 0);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 0);
    wait (n_accepted == VH_TRK_N);
    for (int k = 0; k < per; k++) for (int i = 0; i < VH_RQ_N; i++) issue(VH_REQ_RD_SHARED, i, 0);
    wait (n_retry_seen == VH_RQ_N * per);
    if (stall_max > GRANT_SLOTS + 4)
      fail($sformatf("a request waited %0d cycles at the input", stall_max));
    trk_hold = 0;
    life_min = 5;
    life_max = 60;
    drain(100000);
    if (n_grant_seen != VH_RQ_N * per)
      fail($sformatf("%0d grants for %0d retried requests", n_grant_seen, VH_RQ_N * per));
    if (stall_max > GRANT_SLOTS + 4)
      fail($sformatf("a request waited %0d cycles at the input", stall_max));
  endtask

  // One requester retried with every transaction ID in one class, next to a second one
  task automatic test_deep_owed();
    start_test("deep_owed", 28'h0, 16, 16'h1000, 0);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, 10 + i % 20, 1);
    wait (n_accepted == VH_TRK_N);
    for (int i = 0; i < 256; i++) issue(VH_REQ_RD_SHARED, 7, 1);
    for (int i = 0; i < 3; i++) issue(VH_REQ_RD_SHARED, 33, 1);
    wait (n_retry_seen == 259);
    trk_hold = 0;
    life_min = 5;
    life_max = 40;
    drain(100000);
    if (n_grant_seen != 259) fail($sformatf("%0d grants for 259 retried requests", n_grant_seen));
  endtask

  // Grant reclaim close to the credited resend, so some resends meet the reclaim
  task automatic test_reclaim_race();
    start_test("reclaim_race", {7'd4, 7'd4, 7'd4, 7'd4}, 4, 20, 6);
    req_rate   = 80;
    life_min   = 60;
    life_max   = 250;
    resend_min = 16;
    resend_max = 30;
    repeat (8000) @(posedge clk);
    drain(50000);
    resend_min = 2;
    resend_max = 10;
    if (n_reclaim == 0 || n_late == 0) fail("no grant was reclaimed before its resend");
    if (n_race == 0) fail("no reclaim met a credited resend");
    $display("[%s] reclaims within a cycle of a credited resend %0d", test_name, n_race);
  endtask

  // A credited request of requester 5 class 2 reaches the arbiter while the grant of that
  // key still waits in egress. It finds no live grant and is retried as new, and the grant
  // is used by the real resend once its PCrdGrant has left.
  task automatic test_resend_unsent();
    int waited;
    logic [VH_PA_W-1:0] addr;
    start_test("resend_unsent", 28'h0, 16, 16'h100, 0);
    life_min = 100000;
    life_max = 100000;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, 10 + i % 20, 0);
    wait (n_accepted == VH_TRK_N);
    issue(VH_REQ_RD_SHARED, 5, 2);
    wait (n_retry_seen == 1);
    egr_stall = 1;
    release_one();
    wait (dut.slot_live != 0);
    repeat (4) @(posedge clk);

    addr = {$urandom(), $urandom()} & 48'hffff_ffff_ffc0;
    in_q.push_back(make_req(VH_REQ_RD_SHARED, 5, txn_next[5], 2, 1'b1, addr));
    txn_next[5] = (txn_next[5] + 1) % 256;
    outstanding++;
    n_issued++;
    waited = 0;
    while (n_late == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (n_late != 1) fail("credited request before its PCrdGrant left was not a late grant");
    if (dut.slot_sent != 0) fail("grant marked sent while its PCrdGrant waits in egress");
    if (dut.slot_live == 0) fail("grant waiting in egress was taken by the early request");

    egr_stall = 0;
    life_min  = 1;
    life_max  = 1;
    foreach (trk_life[t]) trk_life[t] = 0;
    drain(20000);
    if (n_late != 1) fail($sformatf("%0d late grants, expected the one early request", n_late));
    if (n_reclaim != 0) fail($sformatf("%0d grants reclaimed, expected none", n_reclaim));
  endtask

  // One requester keeps many grants of one class and resends each well within the
  // reclaim time. The grants are used in the order they left, so none may be reclaimed even
  // though the lowest slots are freed and granted again all the time.
  task automatic test_held_grants();
    start_test("held_grants", 28'h0, 16, 60, 0);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, 10 + i % 20, 0);
    wait (n_accepted == VH_TRK_N);
    for (int i = 0; i < 240; i++) issue(VH_REQ_RD_SHARED, 31, 2);
    wait (n_retry_seen == 240);
    life_min   = 2;
    life_max   = 6;
    resend_min = 10;
    resend_max = 30;
    trk_hold   = 0;
    drain(50000);
    resend_min = 2;
    resend_max = 10;
    if (n_grant_seen != 240) fail($sformatf("%0d grants for 240 retried requests", n_grant_seen));
    if (n_reclaim != 0)
      fail($sformatf("%0d grants reclaimed although every resend was in time", n_reclaim));
    if (n_late != 0) fail($sformatf("%0d credited resends found no grant", n_late));
  endtask

  // Aging at its largest: one class 0 request waits behind 300 retried class 3 requests. It
  // and the first 127 of them fill the queue, the rest go to overflow, and the class 0 grant
  // comes once the queued class 3 retries are granted, before its count reaches 255.
  task automatic test_aging_max();
    int first;
    start_test("aging_max", 28'h0, 255, 16'h1000, 0);
    life_min = 1;
    life_max = 1;
    trk_hold = 1;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 3);
    wait (n_accepted == VH_TRK_N);
    issue(VH_REQ_RD_SHARED, 0, 0);
    wait (n_retry_seen == 1);
    for (int i = 0; i < 300; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 3);
    wait (n_retry_seen == 301);
    trk_hold = 0;
    life_min = 5;
    life_max = 30;
    drain(50000);
    first = -1;
    foreach (grant_class_log[i]) if (first < 0 && grant_class_log[i] == 0) first = i;
    if (first != QUEUE_N - 1)
      fail($sformatf("the class 0 grant came after %0d class 3 grants, not %0d", first, QUEUE_N - 1
           ));
    if (age_top != QUEUE_N - 1)
      fail($sformatf("the passed-over count reached %0d, not %0d", age_top, QUEUE_N - 1));
  endtask

  // Owed grants that cannot be sent: every tracker is held (8, 12, 24 and 20 in classes 0
  // to 3, which fills the pool of 32), then n requests of class c are retried, and the last
  // RetryAck stays in the response register, so no grant can leave while a case is set up.
  // With over set, 128 class 3 retries fill the queue first and the n retries go to overflow.
  localparam int CaseRequester = 39;

  task automatic hold_all_classes();
    int fill[VH_QOS_N] = '{8, 12, 24, 20};
    life_min = 100000;
    life_max = 100000;
    foreach (fill[c]) for (int i = 0; i < fill[c]; i++) issue(VH_REQ_RD_SHARED, 10 + i % 20, c);
    wait (n_accepted == VH_TRK_N);
  endtask

  task automatic owe_stuck(input int c, input int n, input bit over);
    int seen;
    if (over) begin
      for (int i = 0; i < QUEUE_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 3);
      wait (n_retry_seen == QUEUE_N);
    end
    seen = n_retry_seen;
    for (int i = 0; i < n - 1; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, c);
    wait (n_retry_seen == seen + n - 1);
    cmp_ready_pct = 0;
    repeat (2) @(posedge clk);
    issue(VH_REQ_RD_SHARED, (n - 1) % VH_RQ_N, c);
    wait (arb_cmp_rsp_valid);
    repeat (2) @(posedge clk);
  endtask

  task automatic release_class(input int c, input int n);
    int goal;
    goal = free_m + n;
    for (int t = 0; t < VH_TRK_N && n > 0; t++) begin
      if (trk_busy[t] && trk_life[t] > 0 && trk_class_m[t] == c) begin
        trk_life[t] = 0;
        n--;
      end
    end
    wait (free_m == goal);
    repeat (2) @(posedge clk);
  endtask

  // A new request of class q beside the owed grants is accepted, or waits for the response
  // register and then gets RetryAck
  task automatic check_case(input int q, input bit accept);
    int accepted;
    int seen;
    accepted = n_accepted_class[q];
    issue(VH_REQ_RD_SHARED, CaseRequester, q);
    repeat (30) @(posedge clk);
    if (accept && n_accepted_class[q] != accepted + 1)
      fail($sformatf("class %0d request not accepted beside the owed grants", q));
    if (!accept && n_accepted_class[q] != accepted)
      fail($sformatf("class %0d request accepted although the owed grants need the room", q));
    seen = n_retry_seen;
    cmp_ready_pct = 100;
    if (!accept) begin
      for (int i = 0; i < 50 && n_retry_seen < seen + 2; i++) @(posedge clk);
      if (n_retry_seen != seen + 2) fail($sformatf("class %0d request got no RetryAck", q));
    end
    life_min = 5;
    life_max = 40;
    foreach (trk_life[t]) trk_life[t] = 0;
    drain(50000);
  endtask

  // The pool holds more free trackers than the grants owed in all classes, or as many
  task automatic test_owed_pool(input string name, input int owed, input int q, input bit accept);
    start_test(name, {4{7'd8}}, 16, 16'h1000, 0);
    hold_all_classes();
    owe_stuck(3, owed, 0);
    release_class(3, 12);
    check_case(q, accept);
  endtask

  // Class 0 is below its share by more than its owed grants, or by as many, with the pool full
  task automatic test_owed_own(input string name, input int freed, input bit over,
                               input bit accept);
    start_test(name, {4{7'd8}}, 16, 16'h1000, 0);
    hold_all_classes();
    owe_stuck(0, 3, over);
    release_class(0, freed);
    check_case(0, accept);
  endtask

  // Forty retries while every tracker is held in class 0, then every tracker freed. With
  // the requesters not resending, exactly 32 grants go out and 8 stay owed.
  task automatic test_grant_slots();
    start_test("grant_slots", 28'h0, 16, 16'h1000, 0);
    life_min = 100000;
    life_max = 100000;
    for (int i = 0; i < VH_TRK_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 0);
    wait (n_accepted == VH_TRK_N);
    resend_min = 100000;
    resend_max = 100000;
    for (int i = 0; i < VH_RQ_N; i++) issue(VH_REQ_RD_SHARED, i, 0);
    wait (n_retry_seen == VH_RQ_N);
    foreach (trk_life[t]) trk_life[t] = 0;
    wait (free_m == VH_TRK_N - GRANT_SLOTS);
    repeat (200) @(posedge clk);
    if (n_grant_seen != GRANT_SLOTS || dut.slot_live != {GRANT_SLOTS{1'b1}})
      fail($sformatf("%0d grants out with no resend, expected %0d", n_grant_seen, GRANT_SLOTS));
    resend_min = 2;
    resend_max = 10;
    foreach (resend_q[i]) resend_q[i].due = cycle + 2;
    life_min = 5;
    life_max = 40;
    drain(20000);
    if (n_grant_seen != VH_RQ_N)
      fail($sformatf("%0d grants for %0d retried requests", n_grant_seen, VH_RQ_N));
  endtask

  // Requester 7 is retried 257 times in class 1 behind a full queue. Its overflow count
  // stops at 256, the last RetryAck is owed nothing, and the requester gives that request up.
  task automatic test_owed_cap();
    start_test("owed_cap", {4{7'd8}}, 16, 16'h1000, 0);
    hold_all_classes();
    for (int i = 0; i < QUEUE_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 3);
    for (int i = 0; i < 257; i++) issue(VH_REQ_RD_SHARED, 7, 1);
    wait (n_retry_seen == QUEUE_N + 257);
    repeat (4) @(posedge clk);
    if (dut.u_owed.owed_count[1] != 256 || dut.u_owed.owed_all_count != QUEUE_N + 256)
      fail($sformatf(
           "owed %0d in class 1 and %0d in all, expected 256 and %0d",
           dut.u_owed.owed_count[1],
           dut.u_owed.owed_all_count,
           QUEUE_N + 256
           ));
    void'(retried[7][1].pop_back());
    outstanding--;
    life_min = 5;
    life_max = 40;
    foreach (trk_life[t]) trk_life[t] = 0;
    drain(100000);
    if (n_grant_seen != QUEUE_N + 256)
      fail($sformatf("%0d grants, expected %0d", n_grant_seen, QUEUE_N + 256));
  endtask

  task automatic check_every_class();
    for (int c = 0; c < VH_QOS_N; c++)
      if (n_accepted_class[c] == 0) fail($sformatf("class %0d never had a request accepted", c));
  endtask

  // Mixed random traffic with backpressure
  task automatic test_random(input string name, input logic [27:0] share, input int aging,
                             input int reclaim, input int rate, input int lmin, input int lmax,
                             input int cycles);
    start_test(name, share, aging, reclaim, 6);
    req_rate = rate;
    pf_rate = 10;
    life_min = lmin;
    life_max = lmax;
    cmp_ready_pct = 70;
    egr_pct = 80;
    repeat (cycles) @(posedge clk);
    drain(50000);
    cmp_ready_pct = 100;
    egr_pct = 100;
    pf_rate = 0;
  endtask

  // Random shares, up to high for classes 1 and 3 and up to low for classes 0 and 2
  function automatic logic [27:0] random_share(input int low, input int high);
    logic [27:0] share;
    for (int c = 0; c < VH_QOS_N; c++) share[c*7+:7] = 7'($urandom_range((c % 2) ? high : low, 0));
    return share;
  endfunction

  // QOS_SHARE and QOS_AGING changed again and again under random traffic, sometimes to the
  // value they already hold
  task automatic test_settings();
    logic [27:0] share;
    logic [7:0] aging;
    int pick;
    start_test("settings", {7'd8, 7'd8, 7'd8, 7'd8}, 4, 300, 6);
    n_setting = 0;
    req_rate = 80;
    pf_rate = 10;
    life_min = 40;
    life_max = 250;
    cmp_ready_pct = 80;
    egr_pct = 90;
    for (int k = 0; k < 40; k++) begin
      repeat ($urandom_range(400, 20)) @(posedge clk);
      share = cfg_qos_share;
      aging = cfg_qos_aging;
      pick  = $urandom_range(3, 0);
      if (pick == 0) share = random_share(24, 24);
      if (pick == 1) aging = 8'($urandom_range(8, 1));
      if (pick == 2) begin
        share = random_share(4, 40);
        aging = 8'($urandom_range(3, 1));
      end
      cfg_qos_share <= share;
      cfg_qos_aging <= aging;
    end
    drain(50000);
    cmp_ready_pct = 100;
    egr_pct = 100;
    pf_rate = 0;
    check_every_class();
    if (n_setting < 20) fail($sformatf("only %0d setting changes reached the arbiter", n_setting));
  endtask

  // Reset in the middle of random traffic, then random traffic again
  task automatic test_reset_mid();
    start_test("reset_mid", {7'd8, 7'd8, 7'd8, 7'd8}, 4, 100, 6);
    req_rate = 80;
    pf_rate = 10;
    life_min = 40;
    life_max = 200;
    cmp_ready_pct = 70;
    repeat (1500 + $urandom_range(200, 0)) @(posedge clk);
    test_random("after_reset", {7'd8, 7'd8, 7'd8, 7'd8}, 4, 100, 80, 40, 200, 2000);
  endtask

  // Corner cases in direct mode. A case named by +case=NAME runs alone.
  string only_case = "";
  bit case_found = 1'b0;

  function automatic bit case_off(input string name);
    if (only_case == name) case_found = 1'b1;
    return only_case != "" && only_case != name;
  endfunction

  task automatic direct_setup(input string name, input logic [27:0] share, input int reclaim);
    start_test(name, share, 16, reclaim, 0);
    direct = 1;
    life_min = 100000;
    life_max = 100000;
    resend_min = 100000;
    resend_max = 100000;
  endtask

  // Returns the flit, so that a case can look for it at the outputs
  task automatic direct_request(input int src, input int q, input bit credited,
                                output logic [VH_REQ_W-1:0] flit);
    logic [VH_PA_W-1:0] addr;
    addr = {$urandom(), $urandom()} & 48'hffff_ffff_ffc0;
    flit = make_req(VH_REQ_RD_SHARED, src, txn_next[src], q, credited, addr);
    in_q.push_back(flit);
    txn_next[src] = (txn_next[src] + 1) % 256;
    outstanding++;
    n_issued++;
  endtask

  // A tracker of class c held by the tracker unit and not yet on its way back
  function automatic int owned_tracker(input int c);
    for (int t = VH_TRK_N - 1; t >= 0; t--) begin
      bit queued_free;
      queued_free = trk_arb_free_valid && trk_arb_free_idx == t;
      foreach (free_q[i]) if (free_q[i] == t) queued_free = 1;
      if (trk_busy[t] && trk_class_m[t] == c && !queued_free) return t;
    end
    return -1;
  endfunction

  task automatic free_class(input int c, input int n);
    for (int i = 0; i < n; i++) begin
      int t;
      t = owned_tracker(c);
      if (t < 0) fail($sformatf("no tracker of class %0d left to free", c));
      else free_q.push_back(t);
    end
    while (free_q.size() > 0) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  task automatic fill_classes(input int fill[VH_QOS_N]);
    int total;
    total = n_accepted;
    foreach (fill[c]) begin
      for (int i = 0; i < fill[c]; i++) issue(VH_REQ_RD_SHARED, 10 + i % 20, c);
      total += fill[c];
    end
    wait (n_accepted == total);
    @(negedge clk);
  endtask

  // The last of n retries of class c stays in the response register
  task automatic owe_held(input int c, input int n, input int first_src);
    int seen;
    seen = n_retry_seen;
    for (int i = 0; i < n - 1; i++) issue(VH_REQ_RD_SHARED, first_src + i, c);
    wait (n_retry_seen == seen + n - 1);
    cmp_ready_pct = 0;
    repeat (2) @(negedge clk);
    issue(VH_REQ_RD_SHARED, first_src + n - 1, c);
    wait (arb_cmp_rsp_valid);
    @(negedge clk);
  endtask

  task automatic direct_finish();
    cmp_ready_pct = 100;
    resend_min = 2;
    resend_max = 10;
    foreach (resend_q[i]) resend_q[i].due = cycle + 2;
    life_min = 5;
    life_max = 40;
    foreach (trk_life[t]) trk_life[t] = 0;
    drain(20000);
  endtask

  // Load of the response register seen in this cycle
  function automatic bit rsp_loaded(input int opc, input int tgt, input int qos);
    return arb_cmp_rsp_valid && arb_cmp_rsp_opc == opc && arb_cmp_rsp_tgt == tgt &&
        arb_cmp_rsp_qos == qos;
  endfunction

  function automatic bit reclaim_seen(input int rq, input int q);
    return arb_ev_cnt[VH_EV_GRANT_RECLAIM] && arb_ev_class == VH_EV_GRANT_RECLAIM &&
        arb_ev_node == rq && arb_ev_info[15:14] == q;
  endfunction

  function automatic bit alloc_seen(input logic [VH_REQ_W-1:0] flit);
    return arb_trk_alloc_valid && arb_trk_alloc_flit == flit;
  endfunction

  // A tracker free, a reclaim, a new request and a grant in one cycle. With shares of 8 the
  // trackers held per class before that cycle are given in held, and class 0 fills the pool.
  // Requester 35 holds the grant that is reclaimed, and requester 36 is owed the one grant.
  localparam int CornerReclaim = 150;

  task automatic test_corner(input string name, input int held[VH_QOS_N], input int free_c,
                             input int reclaim_c, input int new_c, input int grant_c);
    int fill[VH_QOS_N];
    int total, used, free_count;
    longint out_cycle;
    bit class_ok, grant_ok, exp_grant, exp_new, exp_retry;
    logic [VH_REQ_W-1:0] flit, probe;
    if (case_off(name)) return;
    direct_setup(name, {4{7'd8}}, CornerReclaim);

    // Every class at or above its share fills all 64 trackers
    total = 0;
    for (int c = 1; c < VH_QOS_N; c++) begin
      fill[c] = held[c] - (c == reclaim_c ? 1 : 0);
      if (fill[c] < 8) fill[c] = 8;
      total += fill[c];
    end
    fill[0] = VH_TRK_N - total;
    if (fill[0] < held[0]) fail("case cannot be set up");
    fill_classes(fill);

    // The grant to be reclaimed takes a class 0 tracker freed into the pool, or one of its
    // own class freed below the share
    issue(VH_REQ_RD_SHARED, 35, reclaim_c);
    wait (n_retry_seen == 1);
    free_class(fill[0] > held[0] ? 0 : reclaim_c, 1);
    wait (n_grant_seen == 1);
    out_cycle = grant_out_cycle[0];

    owe_held(grant_c, 1, 36);
    for (int c = 0; c < VH_QOS_N; c++) free_class(c, held_m[c] - held[c]);

    total = 0;
    used  = 0;
    foreach (held[c]) begin
      total += held[c];
      if (held[c] > 8) used += held[c] - 8;
    end
    free_count = VH_TRK_N - total;
    if (free_m != free_count)
      fail($sformatf("%0d trackers free before the corner, not %0d", free_m, free_count));

    // The reclaim falls in the cycle after the edge where cycle reaches this count
    if (cycle > out_cycle + CornerReclaim + 2) fail("set-up ran past the reclaim");
    while (cycle < out_cycle + CornerReclaim + 2) @(negedge clk);

    grant_ok  = free_count > 0 && (held[grant_c] < 8 || used < 32);
    class_ok  = (8 - held[new_c] > (new_c == grant_c ? 1 : 0)) || (32 - used > 1);
    exp_grant = grant_ok && class_ok && free_count > 0;
    exp_new   = class_ok && free_count > 0 && (!exp_grant || free_count >= 2);
    exp_retry = !(class_ok && free_count > 0);

    if (free_c >= 0) free_q.push_back(owned_tracker(free_c));
    direct_request(37, new_c, 0, flit);
    direct_request(38, new_c, 0, probe);
    direct_request(39, grant_c, 0, probe);
    cmp_ready_pct = 100;

    @(negedge clk);
    if (free_c >= 0 && !trk_arb_free_valid) fail("tracker free missing in the corner cycle");
    @(negedge clk);
    if (!reclaim_seen(35, reclaim_c)) fail("grant not reclaimed in the corner cycle");
    if (rsp_loaded(VH_RSP_PCRD_GRANT, 36, grant_c) != exp_grant)
      fail($sformatf("grant in the corner cycle %0b, expected %0b", !exp_grant, exp_grant));
    if (alloc_seen(flit) != exp_new)
      fail($sformatf("new request taken %0b, expected %0b", !exp_new, exp_new));
    if (rsp_loaded(VH_RSP_RETRY_ACK, 37, new_c) != exp_retry)
      fail($sformatf("new request retried %0b, expected %0b", !exp_retry, exp_retry));
    if (trace) $display("[%s] grant %0b new %0b retry %0b", name, exp_grant, exp_new, exp_retry);

    repeat (8) @(negedge clk);
    direct_finish();
  endtask

  // Event classes are set to the level and class 0 brings the pool use to used. A class
  // outside the events holds 8, or 6 for class 3 to leave two trackers free at a full pool.
  task automatic corner_sweep(input string pattern, input int free_c, input int reclaim_c,
                              input int new_c, input int grant_c);
    int levels[3] = '{7, 8, 9};
    int uses  [3] = '{30, 31, 32};
    foreach (levels[i]) begin
      foreach (uses[j]) begin
        int held [VH_QOS_N];
        int over;
        over = 0;
        for (int c = 1; c < VH_QOS_N; c++) begin
          if (c == free_c || c == reclaim_c || c == new_c || c == grant_c) held[c] = levels[i];
          else held[c] = (c == 3) ? 6 : 8;
          if (held[c] > 8) over += held[c] - 8;
        end
        held[0] = 8 + uses[j] - over;
        test_corner($sformatf("corner_%s_%0d_%0d", pattern, levels[i], uses[j]), held, free_c,
                    reclaim_c, new_c, grant_c);
      end
    end
  endtask

  // Requesters 30 and 31 hold one class 1 grant each, in slots 0 and 1, and the PCrdGrants
  // left in consecutive cycles, so slot 0 expires in cycle T and slot 1 in T + 1. A late
  // credited request of requester 32 and the resend of use_src are presented from T in that
  // order. The reclaims expected in T to T + 2 are given by requester, -1 for none.
  task automatic test_reclaim_used(input string name, input bit late, input int use_src,
                                   input int exp_rq[3]);
    int fill[VH_QOS_N] = '{64, 0, 0, 0};
    logic [VH_REQ_W-1:0] flit, resend;
    longint out_cycle;
    if (case_off(name)) return;
    direct_setup(name, 28'h0, CornerReclaim);
    fill_classes(fill);
    issue(VH_REQ_RD_SHARED, 30, 1);
    issue(VH_REQ_RD_SHARED, 31, 1);
    wait (n_retry_seen == 2);
    free_class(0, 2);
    wait (n_grant_seen == 2);
    if (grant_out_cycle[1] != grant_out_cycle[0] + 1) fail("PCrdGrants did not leave back to back");
    out_cycle = grant_out_cycle[0];
    if (cycle > out_cycle + CornerReclaim + 2) fail("set-up ran past the reclaim");
    while (cycle < out_cycle + CornerReclaim + 2) @(negedge clk);

    if (late) direct_request(32, 3, 1, flit);
    if (use_src >= 0) begin
      resend = '0;
      foreach (resend_q[i]) begin
        if (resend_q[i].flit[VH_REQ_SRC_LSB+:VH_NODE_W] == use_src) begin
          resend = resend_q[i].flit;
          resend_q.delete(i);
          break;
        end
      end
      if (resend == '0) fail($sformatf("no resend of requester %0d to present", use_src));
      in_q.push_back(resend);
    end

    @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      if (late && k == 0 && !arb_ev_cnt[VH_EV_LATE_GRANT]) fail("late grant not logged in cycle T");
      if (use_src >= 0 && k == (late ? 1 : 0) && !alloc_seen(resend))
        fail($sformatf("resend of requester %0d not taken in cycle T + %0d", use_src, k));
      if (exp_rq[k] < 0 && arb_ev_cnt[VH_EV_GRANT_RECLAIM])
        fail($sformatf("reclaim in cycle T + %0d, expected none", k));
      if (exp_rq[k] >= 0 && !reclaim_seen(exp_rq[k], 1))
        fail($sformatf("requester %0d not reclaimed in cycle T + %0d", exp_rq[k], k));
    end

    repeat (8) @(negedge clk);
    direct_finish();
  endtask

  // Waits a few cycles for a load of the response register
  task automatic wait_load(input int opc, input int tgt, input int qos);
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      if (rsp_loaded(opc, tgt, qos)) return;
    end
    fail($sformatf("no response %0d to requester %0d class %0d", opc, tgt, qos));
  endtask

  // The queue is filled with class 3 retries while the pool is full, so class 3 cannot take
  // a grant. Class 1 retries go to the overflow counts, and a class 1 tracker freed below
  // its share lets class 1 take grants from them ahead of the queued class 3 retries.
  task automatic test_overflow_grant();
    int fill[VH_QOS_N] = '{8, 8, 24, 24};
    logic [VH_REQ_W-1:0] flit;
    if (case_off("overflow_grant")) return;
    direct_setup("overflow_grant", {4{7'd8}}, 16'h1000);
    fill_classes(fill);
    for (int i = 0; i < QUEUE_N; i++) issue(VH_REQ_RD_SHARED, i % VH_RQ_N, 3);
    wait (n_retry_seen == QUEUE_N);
    issue(VH_REQ_RD_SHARED, 7, 1);
    issue(VH_REQ_RD_SHARED, 7, 1);
    issue(VH_REQ_RD_SHARED, 9, 1);
    wait (n_retry_seen == QUEUE_N + 3);
    repeat (3) @(negedge clk);

    // Cycle T: a class 1 tracker freed beside one more retry of requester 7
    free_q.push_back(owned_tracker(1));
    direct_request(7, 1, 0, flit);
    @(negedge clk);
    @(negedge clk);
    if (!rsp_loaded(VH_RSP_RETRY_ACK, 7, 1)) fail("retry beside the free not taken in cycle T");
    direct_request(9, 1, 0, flit);
    @(negedge clk);
    if (!rsp_loaded(VH_RSP_PCRD_GRANT, 7, 1)) fail("overflow grant to requester 7 not in T + 1");
    @(negedge clk);
    if (!rsp_loaded(VH_RSP_RETRY_ACK, 9, 1)) fail("retry of requester 9 not in T + 2");

    // Next class 1 grant goes round to requester 9
    free_q.push_back(owned_tracker(1));
    wait_load(VH_RSP_PCRD_GRANT, 9, 1);

    // Pool room lets the queued class 3 retries go first
    free_q.push_back(owned_tracker(2));
    wait_load(VH_RSP_PCRD_GRANT, 0, 3);

    // The queue has room again, but a retry goes to the overflow counts while any remain,
    // so the next class 1 grant still follows the overflow turn
    direct_request(8, 1, 0, flit);
    wait_load(VH_RSP_RETRY_ACK, 8, 1);
    free_q.push_back(owned_tracker(1));
    wait_load(VH_RSP_PCRD_GRANT, 7, 1);

    repeat (8) @(negedge clk);
    direct_finish();
  endtask

  // Trackers of level_c are freed down to level beside two grants owed to owed_c, with the
  // second RetryAck held in the response register. Cycle T frees a tracker of free_c,
  // presents a request of req_c and opens the response register when open is set, and a
  // request of probe_c follows in T + 1. Shares are 8 and class 0 fills the pool.
  localparam int ReqNone = 0;
  localparam int ReqTaken = 1;
  localparam int ReqRetried = 2;

  task automatic test_accept_edge(input string name, input int owed_c, input int level_c,
                                  input int level, input int free_c, input int req_c,
                                  input bit open, input int exp_req, input bit exp_grant,
                                  input int probe_c, input bit exp_probe);
    int fill[VH_QOS_N] = '{40, 8, 8, 8};
    logic [VH_REQ_W-1:0] flit, probe;
    if (case_off(name)) return;
    direct_setup(name, {4{7'd8}}, 16'h1000);
    fill_classes(fill);
    owe_held(owed_c, 2, 30);
    free_class(level_c, held_m[level_c] - level);

    if (free_c >= 0) free_q.push_back(owned_tracker(free_c));
    if (req_c >= 0) direct_request(32, req_c, 0, flit);
    if (open) cmp_ready_pct = 100;
    @(negedge clk);
    direct_request(33, probe_c, 0, probe);
    @(negedge clk);
    if (req_c >= 0 && alloc_seen(flit) != (exp_req == ReqTaken))
      fail($sformatf("request in cycle T taken %0b", alloc_seen(flit)));
    if (req_c >= 0 && rsp_loaded(VH_RSP_RETRY_ACK, 32, req_c) != (exp_req == ReqRetried))
      fail($sformatf("request in cycle T retried %0b", rsp_loaded(VH_RSP_RETRY_ACK, 32, req_c)));
    if (rsp_loaded(VH_RSP_PCRD_GRANT, 30, owed_c) != exp_grant)
      fail($sformatf("grant in cycle T %0b, expected %0b", !exp_grant, exp_grant));
    @(negedge clk);
    if (alloc_seen(probe) != exp_probe)
      fail($sformatf("request in cycle T + 1 taken %0b, expected %0b", !exp_probe, exp_probe));

    repeat (8) @(negedge clk);
    direct_finish();
  endtask

  task automatic corner_tests();
    // Free, reclaim, new request and grant in one class, split over two, crossed, apart, and
    // with the grant in the reclaimed class and the free in the pool class
    corner_sweep("same", 1, 1, 1, 1);
    corner_sweep("split", 1, 1, 2, 2);
    corner_sweep("cross", 1, 2, 1, 2);
    corner_sweep("apart", 0, 1, 2, 3);
    corner_sweep("regrant", 0, 2, 1, 2);
    // Class 2 at its share is reclaimed and granted in one cycle, so its pool use must not
    // rise, and the pool stays one short of full
    test_corner("corner_regrant_share", '{39, 7, 8, 6}, 3, 2, 1, 2);

    test_reclaim_used("reclaim_used_first", 1, 30, '{-1, 31, -1});
    test_reclaim_used("reclaim_used_second", 1, 31, '{-1, 30, -1});
    test_reclaim_used("reclaim_late_only", 1, -1, '{-1, 30, 31});
    test_reclaim_used("reclaim_used_alone", 0, 30, '{-1, 31, -1});

    test_overflow_grant();

    // Own share against class 1 owed grants: share - held == owed + 1 accepts, == owed retries
    test_accept_edge("edge_own_free_retry", 1, 1, 6, 1, 1, 1, ReqRetried, 0, 1, 0);
    test_accept_edge("edge_own_free", 1, 1, 6, 1, -1, 0, ReqNone, 0, 1, 1);
    test_accept_edge("edge_own_new", 1, 1, 5, -1, 1, 0, ReqTaken, 0, 1, 0);
    test_accept_edge("edge_own_new_free", 1, 1, 5, 1, 1, 0, ReqTaken, 0, 1, 1);
    test_accept_edge("edge_own_grant", 1, 1, 5, -1, -1, 1, ReqNone, 1, 1, 1);
    test_accept_edge("edge_own_grant_new", 1, 1, 5, -1, 1, 1, ReqTaken, 1, 1, 0);
    test_accept_edge("edge_own_retry", 1, 1, 6, -1, 1, 1, ReqRetried, 0, 1, 0);
    // Pool against class 3 owed grants: pool free == all owed + 1 accepts, == all owed retries
    test_accept_edge("edge_pool_free_retry", 3, 0, 38, 0, 2, 1, ReqRetried, 0, 2, 0);
    test_accept_edge("edge_pool_free", 3, 0, 38, 0, -1, 0, ReqNone, 0, 2, 1);
    test_accept_edge("edge_pool_new", 3, 0, 37, -1, 2, 0, ReqTaken, 0, 2, 0);
    test_accept_edge("edge_pool_grant", 3, 0, 37, -1, -1, 1, ReqNone, 1, 2, 1);
    test_accept_edge("edge_pool_grant_new", 3, 0, 37, -1, 2, 1, ReqTaken, 1, 2, 0);
    test_accept_edge("edge_pool_retry", 3, 0, 38, -1, 2, 1, ReqRetried, 0, 2, 0);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trace = $test$plusargs("trace");
    rst_n = 1'b0;
    dir_init_done = 1'b0;
    ing_req_valid = 1'b0;
    trk_arb_free_valid = 1'b0;
    trk_arb_free_idx = '0;
    rsp_out_valid = 1'b0;
    rsp_out_flit = '0;
    cmp_arb_rsp_ready = 1'b0;
    cfg_qos_share = {4{7'd8}};
    cfg_qos_aging = 8'd16;
    cfg_grant_reclaim = 16'h1000;
    cfg_pf_thresh = 7'd8;
    void'($value$plusargs("case=%s", only_case));
    if (only_case != "") begin
      corner_tests();
      if (!case_found) fail($sformatf("no case named %s", only_case));
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED: %0d errors", errors);
      $finish;
    end

    test_owed_pool("owed_pool_accept", 6, 1, 1);
    test_owed_pool("owed_pool_retry", 12, 1, 0);
    test_owed_pool("owed_at_share_accept", 11, 0, 1);
    test_owed_own("owed_own_accept", 4, 0, 1);
    test_owed_own("owed_own_retry", 3, 0, 0);
    test_owed_own("owed_over_accept", 4, 1, 1);
    test_owed_own("owed_over_retry", 3, 1, 0);
    test_grant_slots();
    test_owed_cap();
    test_retry_forty();
    test_prefetch();
    test_reclaim();
    test_one_class("one_class_4", 4);
    test_one_class("one_class_16", 16);
    test_deep_owed();
    test_reclaim_race();
    test_resend_unsent();
    test_held_grants();
    test_reset_mid();
    test_random("random_shares", {7'd8, 7'd8, 7'd8, 7'd8}, 4, 200, 60, 20, 200, 6000);
    test_random("random_shared", {7'd0, 7'd0, 7'd0, 7'd0}, 2, 60, 80, 40, 300, 6000);
    test_random("random_overcommit", {7'd20, 7'd20, 7'd20, 7'd20}, 3, 300, 70, 60, 250, 4000);
    test_random("random_strict", {7'd2, 7'd4, 7'd8, 7'd16}, 1, 400, 50, 100, 300, 4000);
    // Shares at their extremes. A class with share 0 then has only the one-tracker pool, so
    // the traffic is light enough to drain, and every class must have been served.
    test_random("random_all_low", {7'd0, 7'd0, 7'd0, 7'd64}, 4, 300, 20, 4, 40, 3000);
    check_every_class();
    test_random("random_all_high", {7'd64, 7'd0, 7'd0, 7'd0}, 4, 300, 20, 4, 40, 3000);
    check_every_class();
    test_random("random_over_64", {7'd127, 7'd127, 7'd127, 7'd127}, 3, 300, 70, 40, 250, 4000);
    check_every_class();
    test_aging_max();
    // Every request in class 0 with long lives, so retries pass the queue into overflow
    qos_mask = 4'h1;
    test_random("random_one_class", {7'd8, 7'd8, 7'd8, 7'd8}, 4, 300, 90, 200, 400, 4000);
    qos_mask = 4'hf;
    if (!over_seen) fail("no retry went to overflow in random traffic");
    test_random("random_over_zero", {7'd40, 7'd0, 7'd30, 7'd20}, 3, 300, 20, 4, 40, 3000);
    check_every_class();
    test_settings();
    corner_tests();

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule

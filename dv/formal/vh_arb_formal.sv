// Grant order of the request arbiter with the shares and QOS_AGING free to change
`include "vh_widths.vh"

module vh_arb_formal (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 ing_req_valid,
    input wire [                `VH_REQ_W-1:0] ing_req_flit,
    input wire                                 ing_arb_hold_add_valid,
    input wire [                 `VH_RQ_W-1:0] ing_arb_hold_add_requester,
    input wire [                `VH_QOS_W-1:0] ing_arb_hold_add_qos,
    input wire                                 ing_arb_hold_drop_valid,
    input wire [                 `VH_RQ_W-1:0] ing_arb_hold_drop_requester,
    input wire [                `VH_QOS_W-1:0] ing_arb_hold_drop_qos,
    input wire                                 trk_arb_free_valid,
    input wire [                `VH_TRK_W-1:0] trk_arb_free_idx,
    input wire [          `VH_PF_THRESH_W-1:0] cfg_pf_thresh,
    input wire [      `VH_GRANT_RECLAIM_W-1:0] cfg_grant_reclaim,
    input wire                                 rsp_out_valid,
    input wire [                `VH_RSP_W-1:0] rsp_out_flit,
    input wire                                 cmp_arb_rsp_ready,
    input wire                                 dir_init_done,
    input wire [`VH_QOS_N*`VH_QOS_SHARE_W-1:0] cfg_qos_share,
    input wire [          `VH_QOS_AGING_W-1:0] cfg_qos_aging
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam SLOT_N = 4;
  localparam QUEUE_N = 4;
  localparam QUEUE_AW = 2;
  localparam COUNT_W = 10;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Settings may change in any cycle. The register never stores an aging setting of 0.
  always @* assume (cfg_qos_aging != {VH_QOS_AGING_W{1'b0}});

  wire arb_ing_req_ready;
  wire arb_trk_alloc_valid;
  wire [VH_TRK_W-1:0] arb_trk_alloc_idx;
  wire [VH_REQ_W-1:0] arb_trk_alloc_flit;
  wire arb_cmp_rsp_valid;
  wire [VH_RSP_OPC_W-1:0] arb_cmp_rsp_opc;
  wire [VH_NODE_W-1:0] arb_cmp_rsp_tgt;
  wire [VH_TXN_W-1:0] arb_cmp_rsp_txnid;
  wire [VH_QOS_W-1:0] arb_cmp_rsp_qos;
  wire arb_ev_valid;
  wire [VH_EV_W-1:0] arb_ev_class;
  wire [VH_PA_W-1:0] arb_ev_addr;
  wire [VH_NODE_W-1:0] arb_ev_node;
  wire [VH_EV_INFO_W-1:0] arb_ev_info;
  wire [VH_EV_N-1:0] arb_ev_cnt;
  wire arb_perf_accept;
  wire arb_perf_retry;
  wire arb_perf_decline;

  vh_arb #(
      .SLOT_N  (SLOT_N),
      .SLOT_W  (2),
      .QUEUE_N (QUEUE_N),
      .QUEUE_AW(QUEUE_AW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing_req_valid(ing_req_valid),
      .ing_req_flit(ing_req_flit),
      .arb_ing_req_ready(arb_ing_req_ready),
      .ing_arb_hold_add_valid(ing_arb_hold_add_valid),
      .ing_arb_hold_add_requester(ing_arb_hold_add_requester),
      .ing_arb_hold_add_qos(ing_arb_hold_add_qos),
      .ing_arb_hold_drop_valid(ing_arb_hold_drop_valid),
      .ing_arb_hold_drop_requester(ing_arb_hold_drop_requester),
      .ing_arb_hold_drop_qos(ing_arb_hold_drop_qos),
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

  // Trackers owned by the tracker unit, which frees only those
  reg [VH_TRK_N-1:0] trk_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trk_busy <= {VH_TRK_N{1'b0}};
    else begin
      if (arb_trk_alloc_valid) trk_busy[arb_trk_alloc_idx] <= 1'b1;
      if (trk_arb_free_valid) trk_busy[trk_arb_free_idx] <= 1'b0;
    end
  end

  always @* begin
    assume (!trk_arb_free_valid || trk_busy[trk_arb_free_idx] ||
        (arb_trk_alloc_valid && arb_trk_alloc_idx == trk_arb_free_idx));
  end

  wire [VH_QOS_N-1:0] pending = u_dut.pending_valid;
  wire [VH_QOS_N-1:0] grant_ok = u_dut.grant_ok;
  wire grant_fire = u_dut.grant_fire;
  wire [VH_QOS_N*VH_QOS_SHARE_W-1:0] share = u_dut.share_applied;
  wire [COUNT_W-1:0] aging = {2'b00, u_dut.aging_applied};

  // Register values of the cycle before, which the arbiter must be using
  reg [VH_QOS_N*VH_QOS_SHARE_W-1:0] share_past;
  reg [VH_QOS_AGING_W-1:0] aging_past;
  always @(posedge clk) begin
    share_past <= cfg_qos_share;
    aging_past <= cfg_qos_aging;
  end

  wire setting_change = (cfg_qos_share != share_past) || (cfg_qos_aging != aging_past);

  // Grants to younger retries for every queued retry, counted while its class could take a
  // grant. The counts move up the queue with their entries and restart when the arbiter
  // takes up new settings.
  wire [QUEUE_AW:0] level = u_dut.u_owed.queue_level;
  wire [QUEUE_N-1:0] valid = u_dut.u_owed.entry_valid;
  wire [QUEUE_N*VH_QOS_W-1:0] queue_class = u_dut.u_owed.queue_class;
  wire [QUEUE_N-1:0] shift_up = u_dut.u_owed.shift_up;
  wire [QUEUE_AW-1:0] pick_idx = u_dut.u_owed.pick_idx;
  wire take_queued = u_dut.u_owed.take_queued;
  wire add_queue = u_dut.u_owed.add_queue;

  reg [COUNT_W-1:0] passed[0:QUEUE_N-1];
  reg [QUEUE_N-1:0] passed_now;
  integer q;

  always @* begin
    for (q = 0; q < QUEUE_N; q = q + 1)
    passed_now[q] = grant_fire && valid[q] && (!take_queued || q < pick_idx) &&
        grant_ok[queue_class[q*VH_QOS_W+:VH_QOS_W]];
  end

  always @(posedge clk) begin
    for (q = 0; q < QUEUE_N; q = q + 1) begin
      if (setting_change) passed[q] <= {COUNT_W{1'b0}};
      else if (shift_up[q]) passed[q] <= (q < QUEUE_N - 1) ? passed[q+1] + passed_now[q+1] : 0;
      else if (add_queue && level == q) passed[q] <= {COUNT_W{1'b0}};
      else passed[q] <= passed[q] + passed_now[q];
    end
  end

  // Helper invariants. From one cycle after reset the settings in use are those of the
  // cycle before, and the room flags and the pool size match the class counts under them. Only a share change can leave the pool
  // holding more than its size, and then the pool shrinks back as trackers free.
  reg settled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  localparam SHARE_W = VH_QOS_SHARE_W;
  localparam HELD_W = VH_TRK_W + 1;

  reg [VH_QOS_N-1:0] room_direct;
  reg [HELD_W+1:0] over_direct;
  reg [HELD_W+1:0] held_sum;
  reg [SHARE_W+1:0] share_sum;
  reg [HELD_W-1:0] size_direct;
  integer c;

  always @* begin
    over_direct = 0;
    held_sum = 0;
    share_sum = 0;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      room_direct[c] = u_dut.held_count[c] < share[c*SHARE_W+:SHARE_W];
      if (!room_direct[c])
        over_direct = over_direct + u_dut.held_count[c] - share[c*SHARE_W+:SHARE_W];
      held_sum  = held_sum + u_dut.held_count[c];
      share_sum = share_sum + share[c*SHARE_W+:SHARE_W];
    end
    size_direct = (share_sum >= VH_TRK_N - 1) ? 1 : VH_TRK_N - share_sum;
  end

  // Owed grants per class from the queue and the overflow counts, and the acceptance rule
  // computed from them
  localparam OWED_W = VH_RQ_W + VH_TXN_W + 1;
  localparam EXTRA_W = VH_TXN_W;

  reg [OWED_W+1:0] owed_direct[0:VH_QOS_N-1];
  reg [OWED_W+1:0] owed_sum;
  reg owed_ok;
  reg [VH_QOS_N-1:0] own_direct;
  reg [VH_QOS_N-1:0] accept_direct;
  reg pool_direct;
  integer r;

  always @* begin
    owed_sum = 0;
    owed_ok  = 1'b1;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      owed_direct[c] = u_dut.u_owed.class_level[c];
      for (r = 0; r < VH_RQ_N; r = r + 1)
      if (u_dut.u_owed.owed_live[c][r])
        owed_direct[c] = owed_direct[c] + u_dut.u_owed.owed_extra[c][r*EXTRA_W+:EXTRA_W] + 1'b1;
      owed_sum = owed_sum + owed_direct[c];
      if (u_dut.u_owed.owed_count[c] != owed_direct[c]) owed_ok = 1'b0;
    end
    if (u_dut.owed_all_count != owed_sum) owed_ok = 1'b0;
    pool_direct = {2'b00, size_direct} > over_direct + owed_sum;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      own_direct[c] = share[c*SHARE_W+:SHARE_W] > u_dut.held_count[c] + owed_direct[c];
      accept_direct[c] = own_direct[c] || pool_direct;
    end
  end

  wire fresh = (held_sum == 0) && (u_dut.age_count[0] == 0) && (u_dut.age_count[1] == 0) &&
      (u_dut.age_count[2] == 0) && (u_dut.own_room == 0) && !u_dut.shared_room &&
      (u_dut.slot_live == 0) && (pending == 0) &&
      (u_dut.accept_own == 0) && !u_dut.accept_pool && (u_dut.owed_all_count == 0);
  wire rooms_ok = !settled ? fresh : (u_dut.own_room == room_direct &&
      u_dut.shared_room == (over_direct < size_direct) && share == share_past && u_dut.aging_applied == aging_past &&
      u_dut.accept_own == own_direct && u_dut.accept_pool == pool_direct);

  // Every tracker is free, held for a grant, on its way to the tracker unit or busy there,
  // exactly one of these, and counts against the class it was given to
  reg [VH_TRK_N-1:0] slot_held;
  reg owners_ok;
  reg [HELD_W-1:0] held_direct[0:VH_QOS_N-1];
  integer s;
  integer k;

  always @* begin
    slot_held = 0;
    owners_ok = 1'b1;
    for (s = 0; s < SLOT_N; s = s + 1) begin
      if (u_dut.slot_live[s]) begin
        if (slot_held[u_dut.slot_trk[s]]) owners_ok = 1'b0;
        if (u_dut.trk_class[u_dut.slot_trk[s]] != u_dut.slot_qos[s]) owners_ok = 1'b0;
        slot_held[u_dut.slot_trk[s]] = 1'b1;
      end
    end
    for (c = 0; c < VH_QOS_N; c = c + 1) held_direct[c] = 0;
    for (k = 0; k < VH_TRK_N; k = k + 1) begin
      if (u_dut.free_trackers[k] + trk_busy[k] + slot_held[k] +
          (arb_trk_alloc_valid && arb_trk_alloc_idx == k) != 1)
        owners_ok = 1'b0;
      if (!u_dut.free_trackers[k])
        held_direct[u_dut.trk_class[k]] = held_direct[u_dut.trk_class[k]] + 1'b1;
    end
    for (c = 0; c < VH_QOS_N; c = c + 1)
    if (held_direct[c] != u_dut.held_count[c]) owners_ok = 1'b0;
  end

  // Owed queue within its depth, with the class levels counting its entries
  reg levels_ok;
  reg [QUEUE_AW:0] queued[0:VH_QOS_N-1];
  always @* begin
    for (c = 0; c < VH_QOS_N; c = c + 1) queued[c] = 0;
    for (q = 0; q < QUEUE_N; q = q + 1)
    if (valid[q])
      queued[queue_class[q*VH_QOS_W+:VH_QOS_W]] = queued[queue_class[q*VH_QOS_W+:VH_QOS_W]] + 1'b1;
    levels_ok = level <= QUEUE_N;
    for (c = 0; c < VH_QOS_N; c = c + 1)
    if (u_dut.u_owed.class_level[c] != queued[c]) levels_ok = 1'b0;
  end

  wire counts_ok = owners_ok && levels_ok && ($countones(u_dut.free_trackers) == u_dut.free_count);

  // A retry is passed over only while its class has not aged, and every grant that passes it
  // over also counts towards the age of its class
  reg  order_ok;
  reg  passed_ok;
  always @* begin
    order_ok  = 1'b1;
    passed_ok = 1'b1;
    for (q = 0; q < QUEUE_N; q = q + 1) begin
      if (valid[q] && passed[q] > aging) order_ok = 1'b0;
      if (valid[q] && passed[q] > {2'b00, u_dut.age_count[queue_class[q*VH_QOS_W+:VH_QOS_W]]})
        passed_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_grant_order : assert (order_ok);
      a_arb_rooms : assert (rooms_ok);
      a_arb_counts : assert (counts_ok);
      a_arb_passed : assert (passed_ok);
      a_arb_owed : assert (owed_ok);
      a_arb_accept : assert (!u_dut.take_new || accept_direct[u_dut.request_qos]);
    end
  end

endmodule

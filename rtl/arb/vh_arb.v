// Request arbiter: accepts a request into a free tracker, answers RetryAck or Declined, and
// later hands out PCrdGrants with a tracker held for each. Each QoS class is guaranteed its
// configured share of the 64 trackers and the rest are shared. A freed tracker goes to the
// highest class owed a grant, but a class that has been passed over QOS_AGING times since it
// last had nothing owed is aged, and aged classes are served in the order of their retries.
`include "vh_widths.vh"

module vh_arb #(
    parameter SLOT_N   = 32,
    parameter SLOT_W   = 5,
    parameter QUEUE_N  = 128,
    parameter QUEUE_AW = 7
) (
    input wire clk,
    input wire rst_n,
    input wire ing_req_valid,
    input wire [`VH_REQ_W-1:0] ing_req_flit,
    output wire arb_ing_req_ready,
    input wire ing_arb_hold_add_valid,
    input wire [`VH_RQ_W-1:0] ing_arb_hold_add_requester,
    input wire [`VH_QOS_W-1:0] ing_arb_hold_add_qos,
    input wire ing_arb_hold_drop_valid,
    input wire [`VH_RQ_W-1:0] ing_arb_hold_drop_requester,
    input wire [`VH_QOS_W-1:0] ing_arb_hold_drop_qos,
    input wire trk_arb_free_valid,
    input wire [`VH_TRK_W-1:0] trk_arb_free_idx,
    input wire [`VH_PF_THRESH_W-1:0] cfg_pf_thresh,
    input wire [`VH_QOS_N*`VH_QOS_SHARE_W-1:0] cfg_qos_share,
    input wire [`VH_GRANT_RECLAIM_W-1:0] cfg_grant_reclaim,
    input wire [`VH_QOS_AGING_W-1:0] cfg_qos_aging,
    input wire rsp_out_valid,
    // Only the opcode, target and class of outgoing responses are watched
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_RSP_W-1:0] rsp_out_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire cmp_arb_rsp_ready,
    input wire dir_init_done,
    output reg arb_trk_alloc_valid,
    output reg [`VH_TRK_W-1:0] arb_trk_alloc_idx,
    output reg [`VH_REQ_W-1:0] arb_trk_alloc_flit,
    output reg arb_cmp_rsp_valid,
    output reg [`VH_RSP_OPC_W-1:0] arb_cmp_rsp_opc,
    output reg [`VH_NODE_W-1:0] arb_cmp_rsp_tgt,
    output reg [`VH_TXN_W-1:0] arb_cmp_rsp_txnid,
    output reg [`VH_QOS_W-1:0] arb_cmp_rsp_qos,
    output reg arb_ev_valid,
    output reg [`VH_EV_W-1:0] arb_ev_class,
    output reg [`VH_PA_W-1:0] arb_ev_addr,
    output reg [`VH_NODE_W-1:0] arb_ev_node,
    output reg [`VH_EV_INFO_W-1:0] arb_ev_info,
    output reg [`VH_EV_N-1:0] arb_ev_cnt,
    output reg arb_perf_accept,
    output reg arb_perf_retry,
    output reg arb_perf_decline
);

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_regmap.vh"

  localparam COUNT_W = VH_TRK_W + 1;
  localparam SHARE_W = VH_QOS_SHARE_W;
  localparam [COUNT_W-1:0] TRK_TOTAL = VH_TRK_N[COUNT_W-1:0];

  // A grant slot lives from PCrdGrant to the credited resend or the reclaim. The deadline
  // runs two cycles past the setting, so the timer has one bit more than the register.
  localparam TIMER_W = VH_GRANT_RECLAIM_W + 1;
  localparam HOLD_SPAN = 1 << (VH_RQ_W + VH_QOS_W);

  localparam AGE_W = VH_QOS_AGING_W;

  // Cycles a grant loses the response register to requests before it goes first
  localparam GRANT_WAIT_W = 2;
  localparam [GRANT_WAIT_W-1:0] GRANT_WAIT_LAST = 2'd3;

  // A class owes at most 128 queued retries and 256 overflow grants per requester
  localparam OWED_W = VH_RQ_W + VH_TXN_W + 1;
  localparam OWED_ALL_W = OWED_W + VH_QOS_W;
  localparam LIMIT_W = OWED_ALL_W + 2;

  // Request fields
  wire [VH_REQ_OPC_W-1:0] request_opc = ing_req_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W];
  wire [VH_NODE_W-1:0] request_src = ing_req_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
  wire [VH_RQ_W-1:0] request_requester = request_src[VH_RQ_W-1:0];
  wire [VH_TXN_W-1:0] request_txnid = ing_req_flit[VH_REQ_TXN_LSB+:VH_TXN_W];
  wire [VH_QOS_W-1:0] request_qos = ing_req_flit[VH_REQ_QOS_LSB+:VH_QOS_W];
  wire request_credited = ing_req_flit[VH_REQ_CRD_BIT];
  wire [VH_PA_W-1:0] request_addr = ing_req_flit[VH_REQ_ADDR_LSB+:VH_PA_W];

  // Free list
  reg [VH_TRK_N-1:0] free_trackers;
  reg [COUNT_W-1:0] free_count;
  reg [VH_QOS_W-1:0] trk_class[0:VH_TRK_N-1];

  wire [VH_TRK_N-1:0] free_low_onehot;
  wire [VH_TRK_W-1:0] free_low_idx;
  wire [VH_TRK_N-1:0] free_reversed_onehot;
  wire [VH_TRK_W-1:0] free_reversed_idx;
  // Whether a tracker is free is read from the count, which is much shallower than an OR
  // over the list and starts the grant path
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_low_any;
  wire free_reversed_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire free_any = (free_count != {COUNT_W{1'b0}});
  reg [VH_TRK_N-1:0] free_reversed;

  always @* begin : b_free_reversed
    integer i;
    for (i = 0; i < VH_TRK_N; i = i + 1) free_reversed[i] = free_trackers[VH_TRK_N-1-i];
  end

  vh_ffs #(
      .N(VH_TRK_N)
  ) u_free_low (
      .ffs_in(free_trackers),
      .ffs_onehot(free_low_onehot),
      .ffs_idx(free_low_idx),
      .ffs_any(free_low_any)
  );

  vh_ffs #(
      .N(VH_TRK_N)
  ) u_free_high (
      .ffs_in(free_reversed),
      .ffs_onehot(free_reversed_onehot),
      .ffs_idx(free_reversed_idx),
      .ffs_any(free_reversed_any)
  );

  // New requests take the lowest free tracker and grants the highest, so both can go in one cycle
  wire [VH_TRK_W-1:0] free_high_idx = ~free_reversed_idx;
  wire free_two = (free_count > {{(COUNT_W - 1) {1'b0}}, 1'b1});

  // Class accounting. The room flags and the shared pool use are registered to keep the share
  // arithmetic off the request path. Every class count moves by -2 to +2 in a cycle, so we
  // work out the next flags for each step from the registers and pick one with the late step.
  localparam STEP_N = 5;
  localparam [2:0] STEP_ZERO = 3'd2;

  reg [COUNT_W-1:0] held_count[0:VH_QOS_N-1];
  reg [VH_QOS_N-1:0] own_room;
  reg shared_room;
  reg [SHARE_W+1:0] share_sum;
  reg [STEP_N-1:0] room_step[0:VH_QOS_N-1];
  reg [COUNT_W-1:0] over_step[0:VH_QOS_N*STEP_N-1];

  // Acceptance beside owed grants, registered like the room flags. A grant moves one count
  // from owed to held, so only frees, new requests and counted retries move these flags.
  localparam ACCEPT_STEP_N = 4;
  localparam POOL_STEP_N = 4;

  wire [VH_QOS_N*OWED_W-1:0] owed_class_count;
  wire [OWED_ALL_W-1:0] owed_all_count;
  wire owed_add_capped;
  reg [VH_QOS_N-1:0] accept_own;
  reg accept_pool;
  reg [ACCEPT_STEP_N-1:0] accept_step[0:VH_QOS_N-1];
  reg [COUNT_W-1:0] shared_size_next;
  reg [POOL_STEP_N-1:0] limit_negative;
  reg [COUNT_W+1:0] limit_low[0:POOL_STEP_N-1];
  reg [POOL_STEP_N-1:0] pool_fits;

  always @* begin : b_class_steps
    integer i;
    integer k;
    reg [COUNT_W+1:0] share_extended;
    reg [COUNT_W+1:0] over_base;
    reg [COUNT_W+1:0] over_try;
    share_sum = {(SHARE_W + 2) {1'b0}};
    for (i = 0; i < VH_QOS_N; i = i + 1) begin
      share_extended = {2'b00, cfg_qos_share[i*SHARE_W+:SHARE_W]};
      share_sum = share_sum + share_extended;
      // Count past the share at the lowest step; each step up adds one, and a negative
      // result means the class is still below its share
      over_base = {2'b00, held_count[i]} - share_extended - {{(COUNT_W - 1) {1'b0}}, STEP_ZERO};
      for (k = 0; k < STEP_N; k = k + 1) begin
        over_try = over_base + k[COUNT_W+1:0];
        if (over_try[COUNT_W+1]) begin
          room_step[i][k] = 1'b1;
          over_step[i*STEP_N+k] = {COUNT_W{1'b0}};
        end else begin
          room_step[i][k] = 1'b0;
          over_step[i*STEP_N+k] = over_try[COUNT_W-1:0];
        end
      end
    end
  end

  // Own share: step k holds when share + k > held + owed + 1, and the class takes step
  // freed + 1, or one lower after its own acceptance or counted retry
  always @* begin : b_accept_steps
    integer i;
    integer k;
    reg [OWED_W:0] need;
    reg [OWED_W:0] have;
    for (i = 0; i < VH_QOS_N; i = i + 1) begin
      need = {1'b0, owed_class_count[i*OWED_W+:OWED_W]} +
          {{(OWED_W + 1 - COUNT_W) {1'b0}}, held_count[i]} + 1'b1;
      for (k = 0; k < ACCEPT_STEP_N; k = k + 1) begin
        have = {{(OWED_W + 1 - SHARE_W) {1'b0}}, cfg_qos_share[i*SHARE_W+:SHARE_W]} + k[OWED_W:0];
        accept_step[i][k] = (have > need);
      end
    end
  end

  // Shared pool size follows the share register a cycle late. The pool keeps at least one
  // tracker even when the shares add up to 64 or more, so a class with share 0 still moves.
  always @* begin
    if (share_sum >= {2'b00, TRK_TOTAL} - 1'b1) shared_size_next = {{(COUNT_W - 1) {1'b0}}, 1'b1};
    else shared_size_next = TRK_TOTAL - share_sum[COUNT_W-1:0];
  end

  // Pool: the pool use before this cycle's reclaim, new request and grant must stay below
  // size + 2 - owed - step, where step is 0 to 3 for the change of use and owed in this
  // cycle, plus one. The limits come from registers, so only the pool use meets a comparator.
  always @* begin : b_pool_limits
    integer k;
    reg [LIMIT_W-1:0] limit;
    for (k = 0; k < POOL_STEP_N; k = k + 1) begin
      limit = {{(LIMIT_W - COUNT_W) {1'b0}}, shared_size_next} + {{(LIMIT_W - 2) {1'b0}}, 2'd2} - {2'b00, owed_all_count} - k[LIMIT_W-1:0];
      limit_negative[k] = limit[LIMIT_W-1];
      limit_low[k] = limit[COUNT_W+1:0];
    end
  end

  // Settings in use. The room flags and the pool size see a new QOS_SHARE a cycle late, so
  // both settings are taken up together then, and the aging counts restart from zero. A
  // count gathered under the old settings would let a class jump ahead under the new ones.
  reg [VH_QOS_N*SHARE_W-1:0] share_applied;
  reg [AGE_W-1:0] aging_applied;
  wire setting_change = (cfg_qos_share != share_applied) || (cfg_qos_aging != aging_applied);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_applied <= {VH_QOS_N{VH_RST_QOS_SHARE}};
      aging_applied <= VH_RST_QOS_AGING;
    end else begin
      share_applied <= cfg_qos_share;
      aging_applied <= cfg_qos_aging;
    end
  end

  // Grants owed to retried requesters
  wire [VH_QOS_N-1:0] pending_valid;
  wire [VH_RQ_W-1:0] grant_requester;

  // Grant slots
  reg [SLOT_N-1:0] slot_live;
  reg [SLOT_N-1:0] slot_sent;
  reg [VH_RQ_W-1:0] slot_requester[0:SLOT_N-1];
  reg [VH_QOS_W-1:0] slot_qos[0:SLOT_N-1];
  reg [VH_TRK_W-1:0] slot_trk[0:SLOT_N-1];
  reg [TIMER_W-1:0] slot_due[0:SLOT_N-1];
  reg [SLOT_N-1:0] slot_lapsed;
  reg [SLOT_N-1:0] slot_hold;
  reg [TIMER_W-1:0] reclaim_now;

  wire [SLOT_N-1:0] slot_new_onehot;
  wire [SLOT_W-1:0] slot_new_idx;
  wire slot_free_any;

  vh_ffs #(
      .N(SLOT_N)
  ) u_slot_new (
      .ffs_in(~slot_live),
      .ffs_onehot(slot_new_onehot),
      .ffs_idx(slot_new_idx),
      .ffs_any(slot_free_any)
  );

  // Grant class choice
  reg [AGE_W-1:0] age_count[0:VH_QOS_N-1];
  reg [VH_QOS_N-1:0] grant_ok;
  reg [VH_QOS_N-1:0] grant_aged;
  wire [VH_QOS_W-1:0] grant_class;
  wire request_reply_first;
  reg grant_waited;
  reg [GRANT_WAIT_W-1:0] grant_wait_count;

  always @* begin : b_grant_ok
    integer i;
    for (i = 0; i < VH_QOS_N; i = i + 1) begin
      grant_ok[i]   = pending_valid[i] && free_any && (own_room[i] || shared_room);
      grant_aged[i] = grant_ok[i] && (age_count[i] >= aging_applied);
    end
  end

  // A request that needs a reply takes the response register ahead of a grant, unless the
  // grant has lost it in each of the last four cycles. Under load every read is retried once,
  // so the REQ path makes two decisions per line, and stopping it for every grant that lost
  // once would cost an eighth of its cycles. The credited resends queued behind a stopped
  // request also keep their grant slots taken.
  wire rsp_slot_free = !arb_cmp_rsp_valid || cmp_arb_rsp_ready;
  wire grant_ready = (|grant_ok) && slot_free_any && rsp_slot_free;
  wire grant_fire = grant_ready && (grant_waited || !request_reply_first);

  // Send order among the sent grants of one requester and class. A credited request takes
  // the grant that left first, because the reclaim timers run per grant and a requester that
  // always holds a few grants would otherwise leave its newest slot unused until reclaimed.
  reg [SLOT_N-1:0] slot_older[0:SLOT_N-1];
  reg [SLOT_N-1:0] slot_first;

  always @* begin : b_slot_first
    integer i;
    for (i = 0; i < SLOT_N; i = i + 1)
    slot_first[i] = slot_sent[i] && !(|(slot_older[i] & slot_sent));
  end

  // Live grant lookup for a credited request. Only a grant whose PCrdGrant has left can be
  // used. A resend that took a grant still waiting in egress would leave that PCrdGrant with
  // no tracker behind it, and the requester would hold a grant that is never reclaimed.
  reg [SLOT_N-1:0] use_match;
  always @* begin : b_use_match
    integer i;
    for (i = 0; i < SLOT_N; i = i + 1)
    use_match[i] = slot_live[i] && slot_sent[i] && (slot_requester[i] == request_requester) &&
        (slot_qos[i] == request_qos);
  end

  // One sent grant of a key is always first. The fallback keeps the pick one-hot without
  // leaning on the order matrix, which the arbiter proof does not carry as an invariant.
  wire [SLOT_N-1:0] use_first = use_match & slot_first;
  wire [SLOT_N-1:0] use_pool = (|use_first) ? use_first : use_match;
  wire [SLOT_N-1:0] use_onehot;
  wire [SLOT_W-1:0] use_slot;
  wire use_hit = |use_match;
  // The hit comes straight from the match, to keep the send order off the ready path
  /* verilator lint_off UNUSEDSIGNAL */
  wire use_any;
  /* verilator lint_on UNUSEDSIGNAL */

  vh_ffs #(
      .N(SLOT_N)
  ) u_use (
      .ffs_in(use_pool),
      .ffs_onehot(use_onehot),
      .ffs_idx(use_slot),
      .ffs_any(use_any)
  );

  // Request decision. A new request is accepted only while its own share or the pool has
  // room for it beyond every owed grant that could use it. A request that needs a reply
  // waits while a grant has the response register.
  wire request_use = request_credited && use_hit;
  wire request_prefetch_decline = (request_opc == VH_REQ_PREFETCH) && (free_count < cfg_pf_thresh);
  wire request_class_ok = accept_own[request_qos] || accept_pool;
  assign request_reply_first = ing_req_valid && dir_init_done && !request_use &&
      (request_prefetch_decline || !(request_class_ok && free_any));
  wire request_trk_ok = free_any && (!grant_fire || free_two);
  wire request_new_ok = request_class_ok && request_trk_ok;
  wire request_reply_ok = rsp_slot_free && !grant_fire;

  wire grant_lost = grant_ready && !grant_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_wait_count <= {GRANT_WAIT_W{1'b0}};
      grant_waited <= 1'b0;
    end else begin
      if (!grant_lost) grant_wait_count <= {GRANT_WAIT_W{1'b0}};
      else if (grant_wait_count != GRANT_WAIT_LAST) grant_wait_count <= grant_wait_count + 1'b1;
      grant_waited <= grant_lost && (grant_wait_count == GRANT_WAIT_LAST);
    end
  end

  reg request_ready;
  always @* begin
    if (!dir_init_done) request_ready = 1'b0;
    else if (request_use) request_ready = 1'b1;
    else if (request_prefetch_decline) request_ready = request_reply_ok;
    else if (request_new_ok) request_ready = 1'b1;
    else request_ready = request_reply_ok;
  end

  assign arb_ing_req_ready = request_ready;

  wire request_take = ing_req_valid && request_ready;
  // A credited request with a live grant is always ready once the arrays are up, and
  // spelling that out keeps the ready logic off the reclaim path
  wire take_use = ing_req_valid && dir_init_done && request_use;
  wire take_decline = request_take && !request_use && request_prefetch_decline;
  wire take_new = request_take && !request_use && !request_prefetch_decline && request_new_ok;
  wire take_retry = request_take && !request_use && !request_prefetch_decline && !request_new_ok;
  wire take_late = request_take && request_credited && !use_hit;

  vh_arb_owed #(
      .QUEUE_N (QUEUE_N),
      .QUEUE_AW(QUEUE_AW),
      .OWED_W  (OWED_W)
  ) u_owed (
      .clk(clk),
      .rst_n(rst_n),
      .owed_add_valid(take_retry),
      .owed_add_class(request_qos),
      .owed_add_requester(request_requester),
      .owed_take_valid(grant_fire),
      .owed_take_room(grant_ok),
      .owed_take_aged(grant_aged),
      .owed_class_any(pending_valid),
      .owed_take_class(grant_class),
      .owed_take_requester(grant_requester),
      .owed_add_capped(owed_add_capped),
      .owed_class_count(owed_class_count),
      .owed_all_count(owed_all_count)
  );

  // Credited requests on their way from the REQ port
  wire [HOLD_SPAN-1:0] hold_busy;

  vh_arb_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_add_valid(ing_arb_hold_add_valid),
      .hold_add_requester(ing_arb_hold_add_requester),
      .hold_add_qos(ing_arb_hold_add_qos),
      .hold_drop_valid(ing_arb_hold_drop_valid),
      .hold_drop_requester(ing_arb_hold_drop_requester),
      .hold_drop_qos(ing_arb_hold_drop_qos),
      .hold_take_valid(request_take && request_credited),
      .hold_take_requester(request_requester),
      .hold_take_qos(request_qos),
      .hold_busy(hold_busy)
  );

  always @(posedge clk or negedge rst_n) begin : b_slot_hold
    integer i;
    if (!rst_n) begin
      slot_hold <= {SLOT_N{1'b0}};
    end else begin
      for (i = 0; i < SLOT_N; i = i + 1)
      slot_hold[i] <= hold_busy[{slot_requester[i], slot_qos[i]}];
    end
  end

  // Reclaim of expired grants; one per cycle, and not in a cycle that logs a late grant. A
  // credited request of the slot's requester and class counts from three cycles after it
  // arrived at the port, and the deadline check is registered, so a request that arrives by
  // the deadline keeps every grant of its key until the request is decided.
  reg [SLOT_N-1:0] slot_expired;
  always @* begin : b_expired
    integer i;
    for (i = 0; i < SLOT_N; i = i + 1)
    slot_expired[i] = slot_live[i] && slot_sent[i] && slot_lapsed[i] && !slot_hold[i];
  end

  wire [SLOT_N-1:0] use_mask = take_use ? use_onehot : {SLOT_N{1'b0}};

  // The lowest expired slot is reclaimed, or the next one when a credited request takes the
  // lowest in this cycle. Both are found apart from the request, which then only picks one.
  wire [SLOT_N-1:0] first_onehot;
  wire [SLOT_W-1:0] first_slot;
  wire first_any;
  wire [SLOT_N-1:0] second_onehot;
  wire [SLOT_W-1:0] second_slot;
  wire second_any;

  vh_ffs #(
      .N(SLOT_N)
  ) u_reclaim_first (
      .ffs_in(slot_expired),
      .ffs_onehot(first_onehot),
      .ffs_idx(first_slot),
      .ffs_any(first_any)
  );

  vh_ffs #(
      .N(SLOT_N)
  ) u_reclaim_second (
      .ffs_in(slot_expired & ~first_onehot),
      .ffs_onehot(second_onehot),
      .ffs_idx(second_slot),
      .ffs_any(second_any)
  );

  // The used slot is the lowest one in use_pool
  wire [SLOT_N-1:0] first_below = first_onehot - 1'b1;
  wire first_used = take_use && (|(use_pool & first_onehot)) && !(|(use_pool & first_below));

  wire [SLOT_N-1:0] reclaim_onehot = first_used ? second_onehot : first_onehot;
  wire [SLOT_W-1:0] reclaim_slot = first_used ? second_slot : first_slot;
  wire reclaim_any = first_used ? second_any : first_any;
  wire reclaim_fire = reclaim_any && !take_late;
  wire [VH_TRK_W-1:0] reclaim_trk = first_used ? slot_trk[second_slot] : slot_trk[first_slot];
  wire [VH_QOS_W-1:0] reclaim_qos = first_used ? slot_qos[second_slot] : slot_qos[first_slot];

  // PCrdGrant leaving egress starts the timer of one unsent slot of that requester and class
  wire [VH_RSP_OPC_W-1:0] observed_opc = rsp_out_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
  wire [VH_NODE_W-1:0] observed_tgt = rsp_out_flit[VH_RSP_TGT_LSB+:VH_NODE_W];
  wire [VH_QOS_W-1:0] observed_qos = rsp_out_flit[VH_RSP_QOS_LSB+:VH_QOS_W];
  wire observed_grant = rsp_out_valid && (observed_opc == VH_RSP_PCRD_GRANT);

  reg [SLOT_N-1:0] observed_key;
  reg [SLOT_N-1:0] observed_match;
  always @* begin : b_observed_match
    integer i;
    for (i = 0; i < SLOT_N; i = i + 1) begin
      observed_key[i] = slot_live[i] && ({1'b0, slot_requester[i]} == observed_tgt) && (slot_qos[i] == observed_qos);
      observed_match[i] = observed_grant && observed_key[i] && !slot_sent[i];
    end
  end

  wire [SLOT_N-1:0] observed_onehot;
  // Only the one-hot form of this search is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] observed_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire observed_any;

  vh_ffs #(
      .N(SLOT_N)
  ) u_observed (
      .ffs_in(observed_match),
      .ffs_onehot(observed_onehot),
      .ffs_idx(observed_slot),
      .ffs_any(observed_any)
  );

  // Free list update
  wire [VH_QOS_W-1:0] free_class = trk_class[trk_arb_free_idx];
  wire [COUNT_W-1:0] free_increment = {{(COUNT_W - 1) {1'b0}}, trk_arb_free_valid} +
      {{(COUNT_W - 1) {1'b0}}, reclaim_fire};
  wire [COUNT_W-1:0] free_decrement = {{(COUNT_W - 1) {1'b0}}, take_new} + {{(COUNT_W - 1) {1'b0}}, grant_fire};

  reg [VH_TRK_N-1:0] free_high_onehot;
  always @* begin : b_free_high
    integer i;
    for (i = 0; i < VH_TRK_N; i = i + 1) free_high_onehot[i] = free_reversed_onehot[VH_TRK_N-1-i];
  end

  wire [VH_TRK_N-1:0] free_take = (take_new ? free_low_onehot : {VH_TRK_N{1'b0}}) |
      (grant_fire ? free_high_onehot : {VH_TRK_N{1'b0}});
  wire [VH_TRK_N-1:0] free_give = (trk_arb_free_valid ? ({{(VH_TRK_N - 1) {1'b0}}, 1'b1} << trk_arb_free_idx) :
      {VH_TRK_N{1'b0}}) | (reclaim_fire ? ({{(VH_TRK_N - 1) {1'b0}}, 1'b1} << reclaim_trk) : {VH_TRK_N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_trackers <= {VH_TRK_N{1'b1}};
      free_count <= TRK_TOTAL;
    end else begin
      free_trackers <= (free_trackers & ~free_take) | free_give;
      free_count <= free_count + free_increment - free_decrement;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_trk_class
    integer i;
    if (!rst_n) begin
      for (i = 0; i < VH_TRK_N; i = i + 1) trk_class[i] <= {VH_QOS_W{1'b0}};
    end else begin
      if (take_new) trk_class[free_low_idx] <= request_qos;
      if (grant_fire) trk_class[free_high_idx] <= grant_class;
    end
  end

  // Pool use and class counts. The reclaim, the new request and the grant class all come
  // late, so the pool use is summed at the steps of the tracker frees alone. A reclaim then
  // lowers it by at most one, and a new request or a grant raises it by at most one for its
  // class, or two when both go to one class. Each class looks up its raises with and without
  // a reclaim of its own. The sum, its room against the pool size and the acceptance test
  // are worked out for every change from -1 to +2 and picked by the late change.
  reg [VH_QOS_N-1:0] trk_freed;
  reg [VH_QOS_N-1:0] reclaim_first_to;
  reg [VH_QOS_N-1:0] reclaim_second_to;
  reg [VH_QOS_N-1:0] reclaim_to;
  reg [VH_QOS_N-1:0] grant_to;
  reg [VH_QOS_N-1:0] new_to;
  reg [VH_QOS_N-1:0] down_one;
  reg [VH_QOS_N-1:0] up_one_kept;
  reg [VH_QOS_N-1:0] up_second_kept;
  reg [VH_QOS_N-1:0] up_second_reclaimed;
  reg [VH_QOS_N-1:0] up_one;
  reg [VH_QOS_N-1:0] up_after_new;
  reg [COUNT_W-1:0] held_next[0:VH_QOS_N-1];
  reg [VH_QOS_N-1:0] own_room_next;
  reg [VH_QOS_N-1:0] accept_own_next;
  reg [COUNT_W+1:0] used_base;
  reg [COUNT_W+1:0] used_try[0:POOL_STEP_N-1];
  reg [POOL_STEP_N-1:0] room_try;
  reg shared_room_next;
  reg accept_pool_next;
  wire retry_counted = take_retry && !owed_add_capped;
  wire [VH_QOS_W-1:0] reclaim_first_qos = slot_qos[first_slot];
  wire [VH_QOS_W-1:0] reclaim_second_qos = slot_qos[second_slot];

  always @* begin : b_pool_base
    integer i;
    integer k;
    reg [2:0] base;
    reg [4:0] pick;
    reg [COUNT_W-1:0] at_below;
    reg [COUNT_W-1:0] at_base;
    reg [COUNT_W-1:0] at_one;
    reg [1:0] at_two;
    used_base = {(COUNT_W + 2) {1'b0}};
    for (i = 0; i < VH_QOS_N; i = i + 1) begin
      trk_freed[i] = trk_arb_free_valid && (free_class == i[VH_QOS_W-1:0]);
      base = STEP_ZERO - {2'b00, trk_freed[i]};
      pick = i[4:0] * STEP_N[4:0] + {2'b00, base};
      at_below = over_step[pick-5'd1];
      at_base = over_step[pick];
      at_one = over_step[pick+5'd1];
      at_two = over_step[pick+5'd2][1:0];
      used_base = used_base + {2'b00, at_base};
      down_one[i] = (at_base != at_below);
      up_one_kept[i] = (at_one != at_base);
      up_second_kept[i] = ((at_two - at_base[1:0]) != {1'b0, up_one_kept[i]});
      up_second_reclaimed[i] = ((at_one[1:0] - at_below[1:0]) != {1'b0, down_one[i]});
    end
    for (k = 0; k < POOL_STEP_N; k = k + 1) begin
      used_try[k]  = used_base + k[COUNT_W+1:0] - 1'b1;
      room_try[k]  = (used_try[k] < {2'b00, shared_size_next});
      pool_fits[k] = !limit_negative[k] && (used_base < limit_low[k]);
    end
  end

  always @* begin : b_held_step
    integer i;
    reg [2:0] fixed;
    reg [2:0] step;
    reg up_second;
    reg rise_new;
    reg rise_grant;
    reg [1:0] freed;
    reg late;
    reg [1:0] pool_step;
    reg [1:0] use_step;
    for (i = 0; i < VH_QOS_N; i = i + 1) begin
      reclaim_first_to[i] = first_any && (reclaim_first_qos == i[VH_QOS_W-1:0]);
      reclaim_second_to[i] = second_any && (reclaim_second_qos == i[VH_QOS_W-1:0]);
      reclaim_to[i] = !take_late && (first_used ? reclaim_second_to[i] : reclaim_first_to[i]);
      freed = {1'b0, trk_freed[i]} + {1'b0, reclaim_to[i]};
      fixed = STEP_ZERO - {1'b0, freed};
      new_to[i] = take_new && (request_qos == i[VH_QOS_W-1:0]);
      grant_to[i] = grant_fire && (grant_class == i[VH_QOS_W-1:0]);
      step = fixed + {2'b00, new_to[i]} + {2'b00, grant_to[i]};
      held_next[i] = held_count[i] + {{(COUNT_W - 3) {1'b0}}, step} - {{(COUNT_W - 3) {1'b0}}, STEP_ZERO};
      own_room_next[i] = room_step[i][step];
      late = new_to[i] || (retry_counted && (request_qos == i[VH_QOS_W-1:0]));
      accept_own_next[i] = late ? accept_step[i][freed] : accept_step[i][freed+2'd1];
      up_one[i] = reclaim_to[i] ? down_one[i] : up_one_kept[i];
      up_second = reclaim_to[i] ? up_second_reclaimed[i] : up_second_kept[i];
      up_after_new[i] = (request_qos == i[VH_QOS_W-1:0]) ? up_second : up_one[i];
    end

    rise_new = take_new && up_one[request_qos];
    rise_grant = grant_fire && (take_new ? up_after_new[grant_class] : up_one[grant_class]);

    // Change of use plus one, from 0 for a reclaim alone to 3 for two raises
    use_step = {1'b0, rise_new} + {1'b0, rise_grant} + 2'd1 - {1'b0, |(reclaim_to & down_one)};
    shared_room_next = room_try[use_step];

    // A grant takes one owed count away as it raises the use, and a counted retry adds one
    if (grant_fire) pool_step = use_step;
    else if (retry_counted) pool_step = use_step + 2'd2;
    else pool_step = use_step + 2'd1;
    accept_pool_next = pool_fits[pool_step];
  end

  always @(posedge clk or negedge rst_n) begin : b_held
    integer i;
    if (!rst_n) begin
      for (i = 0; i < VH_QOS_N; i = i + 1) held_count[i] <= {COUNT_W{1'b0}};
      own_room    <= {VH_QOS_N{1'b0}};
      shared_room <= 1'b0;
      accept_own  <= {VH_QOS_N{1'b0}};
      accept_pool <= 1'b0;
    end else begin
      for (i = 0; i < VH_QOS_N; i = i + 1) held_count[i] <= held_next[i];
      own_room    <= own_room_next;
      shared_room <= shared_room_next;
      accept_own  <= accept_own_next;
      accept_pool <= accept_pool_next;
    end
  end

  // Aging counts the grants to other classes while a class could have taken one. The count
  // is not restarted by a grant to its own class, so every retry of the class sees it.
  always @(posedge clk or negedge rst_n) begin : b_age
    integer i;
    if (!rst_n) begin
      for (i = 0; i < VH_QOS_N; i = i + 1) age_count[i] <= {AGE_W{1'b0}};
    end else if (setting_change) begin
      for (i = 0; i < VH_QOS_N; i = i + 1) age_count[i] <= {AGE_W{1'b0}};
    end else begin
      for (i = 0; i < VH_QOS_N; i = i + 1) begin
        if (!pending_valid[i]) age_count[i] <= {AGE_W{1'b0}};
        else if (grant_fire && grant_ok[i] && (grant_class != i[VH_QOS_W-1:0]) &&
                 (age_count[i] != {AGE_W{1'b1}}))
          age_count[i] <= age_count[i] + 1'b1;
      end
    end
  end

  // Grant slot update
  always @(posedge clk or negedge rst_n) begin : b_slot_state
    integer i;
    if (!rst_n) begin
      slot_live <= {SLOT_N{1'b0}};
      slot_sent <= {SLOT_N{1'b0}};
    end else begin
      for (i = 0; i < SLOT_N; i = i + 1) begin
        if (grant_fire && slot_new_onehot[i]) begin
          slot_live[i] <= 1'b1;
          slot_sent[i] <= 1'b0;
        end else if (use_mask[i] || (reclaim_fire && reclaim_onehot[i])) begin
          slot_live[i] <= 1'b0;
          slot_sent[i] <= 1'b0;
        end else if (observed_any && observed_onehot[i]) begin
          slot_sent[i] <= 1'b1;
        end
      end
    end
  end

  // The grant just sent is younger than every sent grant of its key
  always @(posedge clk or negedge rst_n) begin : b_slot_older
    integer i;
    if (!rst_n) begin
      for (i = 0; i < SLOT_N; i = i + 1) slot_older[i] <= {SLOT_N{1'b0}};
    end else if (observed_any) begin
      for (i = 0; i < SLOT_N; i = i + 1) begin
        if (observed_onehot[i]) slot_older[i] <= observed_key & slot_sent;
        else slot_older[i] <= slot_older[i] & ~observed_onehot;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_fire) begin
      slot_requester[slot_new_idx] <= grant_requester;
      slot_qos[slot_new_idx] <= grant_class;
      slot_trk[slot_new_idx] <= free_high_idx;
    end
  end

  // Reclaim deadlines against one free-running count. A deadline is at most 65,537 cycles
  // ahead, so the count cannot wrap past it, and the lapsed flag holds a reclaim that waits.
  localparam [TIMER_W-1:0] RECLAIM_EXTRA = 2;
  wire [TIMER_W-1:0] reclaim_due = reclaim_now + {1'b0, cfg_grant_reclaim} + RECLAIM_EXTRA;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reclaim_now <= {TIMER_W{1'b0}};
    else reclaim_now <= reclaim_now + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin : b_slot_lapsed
    integer i;
    if (!rst_n) begin
      slot_lapsed <= {SLOT_N{1'b0}};
    end else begin
      for (i = 0; i < SLOT_N; i = i + 1) begin
        if (observed_any && observed_onehot[i]) slot_lapsed[i] <= 1'b0;
        else if (slot_sent[i] && (slot_due[i] == reclaim_now)) slot_lapsed[i] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_slot_due
    integer i;
    for (i = 0; i < SLOT_N; i = i + 1)
    if (observed_any && observed_onehot[i]) slot_due[i] <= reclaim_due;
  end

  // Tracker allocation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_trk_alloc_valid <= 1'b0;
    else arb_trk_alloc_valid <= take_use || take_new;
  end

  always @(posedge clk) begin
    if (take_use || take_new) begin
      arb_trk_alloc_idx  <= take_use ? slot_trk[use_slot] : free_low_idx;
      arb_trk_alloc_flit <= ing_req_flit;
    end
  end

  // Responses to the completion generator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_cmp_rsp_valid <= 1'b0;
    else if (grant_fire || take_retry || take_decline) arb_cmp_rsp_valid <= 1'b1;
    else if (cmp_arb_rsp_ready) arb_cmp_rsp_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (grant_fire) begin
      arb_cmp_rsp_opc   <= VH_RSP_PCRD_GRANT;
      arb_cmp_rsp_tgt   <= {1'b0, grant_requester};
      arb_cmp_rsp_txnid <= {VH_TXN_W{1'b0}};
      arb_cmp_rsp_qos   <= grant_class;
    end else if (take_retry || take_decline) begin
      arb_cmp_rsp_opc   <= take_retry ? VH_RSP_RETRY_ACK : VH_RSP_DECLINED;
      arb_cmp_rsp_tgt   <= request_src;
      arb_cmp_rsp_txnid <= request_txnid;
      arb_cmp_rsp_qos   <= request_qos;
    end
  end

  // Events and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ev_valid     <= 1'b0;
      arb_ev_cnt       <= {VH_EV_N{1'b0}};
      arb_perf_accept  <= 1'b0;
      arb_perf_retry   <= 1'b0;
      arb_perf_decline <= 1'b0;
    end else begin
      arb_ev_valid                    <= take_late || reclaim_fire;
      arb_ev_cnt                      <= {VH_EV_N{1'b0}};
      arb_ev_cnt[VH_EV_LATE_GRANT]    <= take_late;
      arb_ev_cnt[VH_EV_GRANT_RECLAIM] <= reclaim_fire;
      arb_perf_accept                 <= take_use || take_new;
      arb_perf_retry                  <= take_retry;
      arb_perf_decline                <= take_decline;
    end
  end

  always @(posedge clk) begin
    if (take_late) begin
      arb_ev_class <= VH_EV_LATE_GRANT;
      arb_ev_addr  <= request_addr;
      arb_ev_node  <= request_src;
      arb_ev_info  <= {request_qos, 1'b0, request_opc, request_txnid};
    end else if (reclaim_fire) begin
      arb_ev_class <= VH_EV_GRANT_RECLAIM;
      arb_ev_addr  <= {VH_PA_W{1'b0}};
      arb_ev_node  <= {1'b0, slot_requester[reclaim_slot]};
      arb_ev_info  <= {reclaim_qos, 8'h00, reclaim_trk};
    end
  end

endmodule

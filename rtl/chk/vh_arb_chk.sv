// Arbiter checks: handshakes, the tracker free list and grant bookkeeping
`default_nettype none
`include "vh_widths.vh"

module vh_arb_chk #(
    parameter SLOT_N = 32
) (
    input wire clk,
    input wire rst_n,
    input wire ing_req_valid,
    input wire [`VH_REQ_W-1:0] ing_req_flit,
    input wire arb_ing_req_ready,
    input wire trk_arb_free_valid,
    input wire [`VH_TRK_W-1:0] trk_arb_free_idx,
    input wire cmp_arb_rsp_ready,
    input wire dir_init_done,
    input wire arb_trk_alloc_valid,
    input wire [`VH_TRK_W-1:0] arb_trk_alloc_idx,
    input wire arb_cmp_rsp_valid,
    input wire [`VH_RSP_OPC_W-1:0] arb_cmp_rsp_opc,
    input wire [`VH_NODE_W-1:0] arb_cmp_rsp_tgt,
    input wire [`VH_TXN_W-1:0] arb_cmp_rsp_txnid,
    input wire [`VH_QOS_W-1:0] arb_cmp_rsp_qos,
    input wire arb_ev_valid,
    input wire [`VH_EV_W-1:0] arb_ev_class,
    input wire [`VH_EV_N-1:0] arb_ev_cnt,
    input wire [`VH_TRK_N-1:0] free_trackers,
    input wire [`VH_TRK_W+1-1:0] free_count,
    input wire [6:0] held_count[0:3],
    input wire [SLOT_N-1:0] slot_live,
    input wire [SLOT_N-1:0] slot_sent,
    input wire [`VH_TRK_W-1:0] slot_trk[0:SLOT_N-1],
    input wire [`VH_RQ_W-1:0] slot_requester[0:SLOT_N-1],
    input wire [`VH_QOS_W-1:0] slot_qos[0:SLOT_N-1],
    input wire take_use,
    input wire take_new,
    input wire [SLOT_N-1:0] use_onehot,
    input wire [`VH_TRK_W+1-1:0] shared_size_next,
    input wire [`VH_QOS_N*`VH_QOS_SHARE_W-1:0] cfg_qos_share,
    input wire [`VH_QOS_N-1:0] own_room,
    input wire shared_room,
    input wire [`VH_QOS_AGING_W-1:0] cfg_qos_aging,
    input wire [`VH_QOS_N*`VH_QOS_SHARE_W-1:0] share_applied,
    input wire [`VH_QOS_AGING_W-1:0] aging_applied,
    input wire grant_fire,
    input wire [`VH_QOS_W-1:0] grant_class,
    input wire [`VH_QOS_AGING_W-1:0] age_count[0:3],
    input wire [`VH_QOS_N-1:0] pending_valid,
    input wire [`VH_QOS_N-1:0] grant_ok,
    input wire [`VH_RQ_W-1:0] grant_requester,
    input wire take_retry,
    input wire [`VH_QOS_W-1:0] request_qos,
    input wire [`VH_RQ_W-1:0] request_requester,
    input wire setting_change,
    input wire [`VH_QOS_W-1:0] trk_class[0:`VH_TRK_N-1],
    input wire [`VH_QOS_N*15-1:0] owed_class_count,
    input wire [16:0] owed_all_count
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  // Trackers owned by the tracker unit, as seen at the ports
  reg [VH_TRK_N-1:0] trk_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trk_busy <= {VH_TRK_N{1'b0}};
    else begin
      if (arb_trk_alloc_valid) trk_busy[arb_trk_alloc_idx] <= 1'b1;
      if (trk_arb_free_valid) trk_busy[trk_arb_free_idx] <= 1'b0;
    end
  end

  reg [VH_TRK_N-1:0] slot_held;
  reg [VH_TRK_W+1:0] held_sum;
  integer i;
  integer j;
  reg slot_clash;
  reg [VH_QOS_N-1:0] room_direct;
  reg [VH_TRK_W+2:0] over_direct;
  reg [VH_TRK_W+2:0] room_size;
  always @* begin
    over_direct = '0;
    room_size   = '0;
    for (j = 0; j < VH_QOS_N; j = j + 1) room_size = room_size + share_applied[j*7+:7];
    room_size = (room_size >= VH_TRK_N - 1) ? 1 : VH_TRK_N - room_size;
    for (j = 0; j < VH_QOS_N; j = j + 1) begin
      room_direct[j] = held_count[j] < share_applied[j*7+:7];
      if (!room_direct[j])
        over_direct = over_direct + {2'b00, held_count[j] - share_applied[j*7+:7]};
    end
  end

  always @* begin
    slot_held  = {VH_TRK_N{1'b0}};
    slot_clash = 1'b0;
    for (i = 0; i < SLOT_N; i = i + 1) begin
      if (slot_live[i]) begin
        if (slot_held[slot_trk[i]]) slot_clash = 1'b1;
        slot_held[slot_trk[i]] = 1'b1;
      end
    end
    held_sum = {(VH_TRK_W + 2) {1'b0}};
    for (j = 0; j < VH_QOS_N; j = j + 1) held_sum = held_sum + {1'b0, held_count[j]};
  end

  // Handshakes
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_req_valid && !arb_ing_req_ready |=> ing_req_valid && $stable(
      ing_req_flit
  ));

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_cmp_rsp_valid && !cmp_arb_rsp_ready |=>
      arb_cmp_rsp_valid && $stable(
      {arb_cmp_rsp_opc, arb_cmp_rsp_tgt, arb_cmp_rsp_txnid, arb_cmp_rsp_qos}
  ));

  a_rsp_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_cmp_rsp_valid |-> (arb_cmp_rsp_opc == VH_RSP_RETRY_ACK) ||
      (arb_cmp_rsp_opc == VH_RSP_PCRD_GRANT) || (arb_cmp_rsp_opc == VH_RSP_DECLINED));

  a_rsp_target :
  assert property (@(posedge clk) disable iff (!rst_n) arb_cmp_rsp_valid |-> arb_cmp_rsp_tgt < VH_RQ_N);

  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_init_done |-> !arb_ing_req_ready);

  // Free list
  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_trk_alloc_valid |-> !trk_busy[arb_trk_alloc_idx] && !free_trackers[arb_trk_alloc_idx]);

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_arb_free_valid |-> trk_busy[trk_arb_free_idx] || (arb_trk_alloc_valid && arb_trk_alloc_idx == trk_arb_free_idx));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(free_trackers) == free_count);

  a_free_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (free_trackers & (trk_busy | slot_held)) == {VH_TRK_N{1'b0}});

  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      free_trackers
  ) + $countones(
      trk_busy
  ) + $countones(
      slot_live
  ) + (arb_trk_alloc_valid ? 1 : 0) == VH_TRK_N);

  a_class_sum :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + {1'b0, free_count} == VH_TRK_N);

  // The registered room flags match the class counts under the shares in use, from the
  // first cycle after reset
  reg settled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  reg [VH_QOS_N*`VH_QOS_SHARE_W-1:0] share_seen;
  reg [`VH_QOS_AGING_W-1:0] aging_seen;
  always @(posedge clk) begin
    share_seen <= cfg_qos_share;
    aging_seen <= cfg_qos_aging;
  end

  wire settings_moved = (cfg_qos_share != share_seen) || (cfg_qos_aging != aging_seen);

  a_room_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> own_room == room_direct && shared_room == (over_direct < room_size));

  a_settings_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> share_applied == share_seen && aging_applied == aging_seen);

  a_ages_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) settings_moved |=>
      age_count[0] == 0 && age_count[1] == 0 && age_count[2] == 0 && age_count[3] == 0);

  // Grants
  a_grant_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_clash);

  a_grant_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_held & trk_busy) == {VH_TRK_N{1'b0}});

  // A credited request takes the grant of its requester and class that left first. The
  // send cycle is stamped here from slot_sent, independently of the design's order matrix.
  reg [31:0] stamp_now;
  reg [SLOT_N-1:0] sent_seen;
  reg [31:0] sent_stamp[0:SLOT_N-1];
  reg use_not_first;

  always @(posedge clk or negedge rst_n) begin : b_stamp
    integer s;
    if (!rst_n) begin
      stamp_now <= 32'd0;
      sent_seen <= {SLOT_N{1'b0}};
    end else begin
      stamp_now <= stamp_now + 32'd1;
      sent_seen <= slot_sent;
      for (s = 0; s < SLOT_N; s = s + 1)
      if (slot_sent[s] && !sent_seen[s]) sent_stamp[s] <= stamp_now;
    end
  end

  // A slot that turned sent this cycle has no stamp yet and counts as sent now
  reg [31:0] stamp_of[0:SLOT_N-1];

  always @* begin : b_use_order
    integer s;
    integer t;
    for (s = 0; s < SLOT_N; s = s + 1) stamp_of[s] = sent_seen[s] ? sent_stamp[s] : stamp_now;
    use_not_first = 1'b0;
    for (s = 0; s < SLOT_N; s = s + 1)
    for (t = 0; t < SLOT_N; t = t + 1)
    if (take_use && use_onehot[s] && slot_sent[s] && slot_sent[t] && (t != s) &&
        (slot_requester[t] == slot_requester[s]) && (slot_qos[t] == slot_qos[s]) &&
        (stamp_of[t] < stamp_of[s]))
      use_not_first = 1'b1;
  end

  a_use_first :
  assert property (@(posedge clk) disable iff (!rst_n) !use_not_first);

  a_pool_floor :
  assert property (@(posedge clk) disable iff (!rst_n) shared_size_next != 0);

  // Grant order. A model of the retry queue counts, for every queued retry, the grants to
  // younger retries sent while its class could take one. No count may pass the aging setting
  // in use, and every count restarts when the arbiter takes up new settings.
  localparam QUEUE_N = 128;

  reg [VH_QOS_W-1:0] model_class[0:QUEUE_N-1];
  reg [VH_RQ_W-1:0] model_requester[0:QUEUE_N-1];
  reg [8:0] model_passed[0:QUEUE_N-1];
  integer model_level;
  integer model_over;
  integer model_over_count[0:VH_QOS_N-1][0:VH_RQ_N-1];
  integer pick;
  reg order_late;
  reg age_low;

  always @* begin : b_model_pick
    integer k;
    pick = -1;
    for (k = QUEUE_N - 1; k >= 0; k = k - 1)
    if (k < model_level && model_class[k] == grant_class) pick = k;
    order_late = 1'b0;
    if (grant_fire && !settings_moved)
      for (k = 0; k < QUEUE_N; k = k + 1)
      if (k < model_level && (pick < 0 || k < pick) && grant_ok[model_class[k]] &&
          model_passed[k] >= {1'b0, aging_applied})
        order_late = 1'b1;
    age_low = 1'b0;
    for (k = 0; k < QUEUE_N; k = k + 1)
    if (k < model_level && model_passed[k] > {1'b0, age_count[model_class[k]]}) age_low = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin : b_model
    integer k;
    integer r;
    if (!rst_n) begin
      model_level = 0;
      model_over  = 0;
      for (k = 0; k < VH_QOS_N; k = k + 1)
      for (r = 0; r < VH_RQ_N; r = r + 1) model_over_count[k][r] = 0;
    end else begin
      if (take_retry) begin
        if (model_level < QUEUE_N && model_over == 0) begin
          model_class[model_level] = request_qos;
          model_requester[model_level] = request_requester;
          model_passed[model_level] = 9'd0;
          model_level = model_level + 1;
        end else if (model_over_count[request_qos][request_requester] < 256) begin
          model_over = model_over + 1;
          model_over_count[request_qos][request_requester] += 1;
        end
      end
      if (grant_fire) begin
        for (k = 0; k < QUEUE_N; k = k + 1)
        if (k < model_level && (pick < 0 || k < pick) && grant_ok[model_class[k]] &&
            model_passed[k] != 9'h1ff)
          model_passed[k] = model_passed[k] + 9'd1;
        if (pick >= 0) begin
          for (k = 0; k < QUEUE_N - 1; k = k + 1)
          if (k >= pick) begin
            model_class[k] = model_class[k+1];
            model_requester[k] = model_requester[k+1];
            model_passed[k] = model_passed[k+1];
          end
          model_level = model_level - 1;
        end else if (model_over > 0) begin
          model_over = model_over - 1;
          model_over_count[grant_class][grant_requester] -= 1;
        end
      end
      if (setting_change) for (k = 0; k < QUEUE_N; k = k + 1) model_passed[k] = 9'd0;
    end
  end

  // Acceptance beside owed grants, from the trackers, the settings in use and the model of
  // the owed grants. A credited resend that uses its grant is not an acceptance here.
  integer owed_direct[0:VH_QOS_N-1];
  integer owed_sum;
  integer held_direct[0:VH_QOS_N-1];
  integer pool_direct;
  integer size_direct;
  reg [VH_QOS_N-1:0] accept_direct;
  reg owed_match;

  always @* begin : b_accept_direct
    integer c;
    integer k;
    integer r;
    integer share_total;
    owed_sum = 0;
    share_total = 0;
    pool_direct = 0;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      owed_direct[c] = 0;
      held_direct[c] = 0;
      share_total += share_applied[c*7+:7];
    end
    for (k = 0; k < model_level; k = k + 1) owed_direct[model_class[k]] += 1;
    for (c = 0; c < VH_QOS_N; c = c + 1)
    for (r = 0; r < VH_RQ_N; r = r + 1) owed_direct[c] += model_over_count[c][r];
    for (k = 0; k < VH_TRK_N; k = k + 1) if (!free_trackers[k]) held_direct[trk_class[k]] += 1;
    owed_match = 1'b1;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      owed_sum += owed_direct[c];
      if (held_direct[c] > share_applied[c*7+:7])
        pool_direct += held_direct[c] - share_applied[c*7+:7];
      if (owed_class_count[c*15+:15] != owed_direct[c]) owed_match = 1'b0;
    end
    if (owed_all_count != owed_sum) owed_match = 1'b0;
    size_direct = (share_total >= VH_TRK_N - 1) ? 1 : VH_TRK_N - share_total;
    for (c = 0; c < VH_QOS_N; c = c + 1)
    accept_direct[c] = (int'(share_applied[c*7+:7]) - held_direct[c] > owed_direct[c]) ||
        (size_direct - pool_direct > owed_sum);
  end

  a_arb_owed_model :
  assert property (@(posedge clk) disable iff (!rst_n) owed_match);

  a_arb_accept_rule :
  assert property (@(posedge clk) disable iff (!rst_n) take_new |-> accept_direct[request_qos]);

  c_accept_beside_owed :
  cover property (@(posedge clk) disable iff (!rst_n) take_new && owed_sum != 0);

  a_grant_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && pick >= 0 |-> grant_requester == model_requester[pick]);

  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_late);

  a_arb_passed_age :
  assert property (@(posedge clk) disable iff (!rst_n) !age_low);

  // A held grant's tracker counts against the grant's class
  reg slot_class_ok;
  always @* begin : b_slot_class
    integer s;
    slot_class_ok = 1'b1;
    for (s = 0; s < SLOT_N; s = s + 1)
    if (slot_live[s] && trk_class[slot_trk[s]] != slot_qos[s]) slot_class_ok = 1'b0;
  end

  a_arb_slot_class :
  assert property (@(posedge clk) disable iff (!rst_n) slot_class_ok);

  a_event_counted :
  assert property (@(posedge clk) disable iff (!rst_n) arb_ev_valid |-> arb_ev_cnt[arb_ev_class]);

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      arb_cmp_rsp_valid && arb_cmp_rsp_opc == VH_RSP_RETRY_ACK);

  c_grants_full :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_live);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == 0);

endmodule

bind vh_arb vh_arb_chk #(.SLOT_N(SLOT_N)) u_chk (.*);

`default_nettype wire

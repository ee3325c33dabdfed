// Owed-grant checks: one update per cycle, grants to owed requesters, queue levels, and the
// retry order of the owed-grant proof
`default_nettype none
`include "vh_widths.vh"

module vh_arb_owed_chk (
    input wire clk,
    input wire rst_n,
    input wire owed_add_valid,
    input wire [`VH_QOS_W-1:0] owed_add_class,
    input wire [`VH_RQ_W-1:0] owed_add_requester,
    input wire owed_take_valid,
    input wire [`VH_QOS_W-1:0] owed_take_class,
    input wire [`VH_QOS_N-1:0] owed_class_any,
    input wire [`VH_RQ_W-1:0] owed_take_requester,
    input wire take_queued,
    input wire add_queue,
    input wire [128*`VH_RQ_W-1:0] owed_queue[0:`VH_QOS_N-1],
    input wire [`VH_RQ_N-1:0] owed_live[0:`VH_QOS_N-1],
    input wire [`VH_RQ_N*`VH_TXN_W-1:0] owed_extra[0:`VH_QOS_N-1],
    input wire [`VH_RQ_W-1:0] owed_last[0:`VH_QOS_N-1],
    input wire [6:0] owed_head[0:`VH_QOS_N-1],
    input wire [6:0] owed_tail[0:`VH_QOS_N-1],
    input wire [7:0] owed_level[0:`VH_QOS_N-1],
    input wire [`VH_QOS_N-1:0] over_any
);

  `include "vh_params.vh"

  localparam QUEUE_N = 128;
  localparam QUEUE_AW = 7;
  localparam EXTRA_W = VH_TXN_W;
  localparam UNIT_W = EXTRA_W + 1;
  localparam LEFT_W = 16;
  localparam [VH_RQ_W-1:0] REQUESTER_LAST = VH_RQ_N - 1;

  integer c;
  integer k;
  integer idx;

  reg [VH_QOS_N-1:0] level_ok;
  always @* begin
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      level_ok[c] = (owed_level[c] <= QUEUE_N) &&
          ((owed_tail[c] - owed_head[c]) == owed_level[c][QUEUE_AW-1:0]);
    end
  end

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(owed_add_valid && owed_take_valid));

  a_take_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_take_valid |-> owed_class_any[owed_take_class] &&
      (take_queued || owed_live[owed_take_class][owed_take_requester]));

  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) &level_ok);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) over_any[0] && owed_level[0] == QUEUE_N);

  // Retry and grant rows
  wire [VH_RQ_N-1:0] add_live_row = owed_live[owed_add_class];
  wire [VH_RQ_N*EXTRA_W-1:0] add_extra_row = owed_extra[owed_add_class];
  wire add_live = add_live_row[owed_add_requester];
  wire [EXTRA_W-1:0] add_extra = add_extra_row[owed_add_requester*EXTRA_W+:EXTRA_W];
  wire [QUEUE_AW:0] add_level = owed_level[owed_add_class];
  wire [UNIT_W-1:0] add_units = add_live ? add_extra + 2'd2 : 1'b1;
  wire add_counted = add_queue || !(add_live && add_extra == {EXTRA_W{1'b1}});

  wire take_from_queue = owed_level[owed_take_class] != 0;
  wire take_over = owed_take_valid && !take_from_queue;
  wire [VH_RQ_N-1:0] take_live_row = owed_live[owed_take_class];

  // Round robin by node after the last overflow grant of the class
  reg [VH_RQ_W-1:0] model_last[0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] rr_next;
  reg rr_found;

  always @* begin
    rr_next  = {VH_RQ_W{1'b0}};
    rr_found = 1'b0;
    for (k = 1; k <= VH_RQ_N; k = k + 1) begin
      idx = model_last[owed_take_class] + k;
      if (idx >= VH_RQ_N) idx = idx - VH_RQ_N;
      if (!rr_found && take_live_row[idx]) begin
        rr_found = 1'b1;
        rr_next  = idx[VH_RQ_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) model_last[c] <= REQUESTER_LAST;
    end else if (take_over) begin
      model_last[owed_take_class] <= owed_take_requester;
    end
  end

  // Watched retry, the next counted one whenever none is watched
  reg w_pend;
  reg w_over;
  reg [VH_QOS_W-1:0] w_class;
  reg [VH_RQ_W-1:0] w_req;
  reg [QUEUE_AW-1:0] w_ahead;
  reg [UNIT_W-1:0] w_units;
  reg [VH_RQ_W-1:0] w_passed;
  reg [LEFT_W-1:0] w_left;

  wire w_take = w_pend && owed_take_valid && owed_take_class == w_class;
  wire w_turn = w_take && !w_over && w_ahead == {QUEUE_AW{1'b0}};
  wire w_take_over = w_take && w_over && !take_from_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pend   <= 1'b0;
      w_over   <= 1'b0;
      w_class  <= {VH_QOS_W{1'b0}};
      w_req    <= {VH_RQ_W{1'b0}};
      w_ahead  <= {QUEUE_AW{1'b0}};
      w_units  <= {UNIT_W{1'b0}};
      w_passed <= {VH_RQ_W{1'b0}};
      w_left   <= {LEFT_W{1'b0}};
    end else if (!w_pend) begin
      if (owed_add_valid && add_counted) begin
        w_pend   <= 1'b1;
        w_over   <= !add_queue;
        w_class  <= owed_add_class;
        w_req    <= owed_add_requester;
        w_ahead  <= add_level[QUEUE_AW-1:0];
        w_units  <= add_units;
        w_passed <= {VH_RQ_W{1'b0}};
        w_left   <= add_level + add_units * VH_RQ_N;
      end
    end else if (w_take) begin
      w_left <= w_left - 1'b1;
      if (!w_over) begin
        if (w_turn) w_pend <= 1'b0;
        else w_ahead <= w_ahead - 1'b1;
      end else if (w_take_over) begin
        if (owed_take_requester == w_req) begin
          if (w_units == 1) w_pend <= 1'b0;
          w_units  <= w_units - 1'b1;
          w_passed <= {VH_RQ_W{1'b0}};
        end else begin
          w_passed <= w_passed + 1'b1;
        end
      end
    end
  end

  wire [QUEUE_AW:0] w_level = owed_level[w_class];
  wire [QUEUE_AW-1:0] w_head = owed_head[w_class];
  wire [QUEUE_N*VH_RQ_W-1:0] w_queue = owed_queue[w_class];
  wire [VH_RQ_N-1:0] w_live_row = owed_live[w_class];
  wire [VH_RQ_N*EXTRA_W-1:0] w_extra_row = owed_extra[w_class];
  wire [VH_RQ_W-1:0] w_last = owed_last[w_class];
  wire [EXTRA_W-1:0] w_extra = w_extra_row[w_req*EXTRA_W+:EXTRA_W];
  wire [QUEUE_AW-1:0] w_slot = w_head + w_ahead;
  wire [VH_RQ_W-1:0] w_slot_req = w_queue[w_slot*VH_RQ_W+:VH_RQ_W];
  wire [VH_RQ_W-1:0] w_dist = (w_last >= w_req) ? w_last - w_req : w_last + VH_RQ_N - w_req;

  reg last_ok;
  always @* begin
    last_ok = 1'b1;
    for (c = 0; c < VH_QOS_N; c = c + 1)
    if (model_last[c] != owed_last[c] || model_last[c] >= VH_RQ_N) last_ok = 1'b0;
  end

  // Twins of the owed-grant proof
  a_owed_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_turn |-> owed_take_requester == w_req);

  a_owed_over_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_over |-> rr_found && owed_take_requester == rr_next);

  a_owed_over_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w_pend && w_over) |-> w_left != {LEFT_W{1'b0}});

  a_owed_level :
  assert property (@(posedge clk) disable iff (!rst_n) &level_ok);

  a_owed_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_ok);

  a_owed_watch_req :
  assert property (@(posedge clk) disable iff (!rst_n) w_pend |-> w_req < VH_RQ_N);

  a_owed_watch_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w_pend && !w_over) |-> w_ahead < w_level && w_slot_req == w_req);

  a_owed_watch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w_pend && w_over) |->
      w_live_row[w_req] && w_units != 0 && w_units <= w_extra + 1'b1 && w_passed <= w_dist);

  a_owed_watch_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      (w_pend && w_over && w_units != 0) |->
      w_left >= w_level + (VH_RQ_N - w_passed) + (w_units - 1'b1) * VH_RQ_N);

endmodule

bind vh_arb_owed vh_arb_owed_chk u_chk (.*);

`default_nettype wire

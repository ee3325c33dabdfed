// Owed-grant checks: one update per cycle, grants to owed requesters, the retry queue, and
// the overflow turns
`default_nettype none
`include "vh_widths.vh"

module vh_arb_owed_chk (
    input wire clk,
    input wire rst_n,
    input wire owed_add_valid,
    input wire [`VH_QOS_W-1:0] owed_add_class,
    input wire [`VH_RQ_W-1:0] owed_add_requester,
    input wire owed_take_valid,
    input wire [`VH_QOS_N-1:0] owed_take_room,
    input wire [`VH_QOS_N-1:0] owed_take_aged,
    input wire [`VH_QOS_W-1:0] owed_take_class,
    input wire [`VH_QOS_N-1:0] owed_class_any,
    input wire [`VH_RQ_W-1:0] owed_take_requester,
    input wire take_queued,
    input wire take_over,
    input wire add_queue,
    input wire [7:0] queue_level,
    input wire [128*`VH_RQ_W-1:0] queue_requester,
    input wire [128*`VH_QOS_W-1:0] queue_class,
    input wire [6:0] pick_idx,
    input wire [`VH_RQ_N-1:0] owed_live[0:`VH_QOS_N-1],
    input wire [`VH_RQ_W-1:0] owed_last[0:`VH_QOS_N-1],
    input wire [`VH_QOS_W-1:0] over_class_last,
    input wire [7:0] class_level[0:`VH_QOS_N-1],
    input wire [`VH_QOS_N-1:0] queue_any,
    input wire [`VH_QOS_N-1:0] over_any
);

  `include "vh_params.vh"

  localparam QUEUE_N = 128;
  localparam [VH_RQ_W-1:0] REQUESTER_LAST = VH_RQ_N - 1;

  integer c;
  integer k;
  integer idx;

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(owed_add_valid && owed_take_valid));

  a_take_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_take_valid |-> owed_class_any[owed_take_class] && owed_take_room[owed_take_class] &&
      (take_queued || owed_live[owed_take_class][owed_take_requester]));

  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= QUEUE_N);

  // Class levels count the queued retries of each class
  reg [7:0] queued[0:VH_QOS_N-1];
  reg levels_ok;

  always @* begin
    for (c = 0; c < VH_QOS_N; c = c + 1) queued[c] = 8'd0;
    for (k = 0; k < QUEUE_N; k = k + 1)
    if (k < queue_level) queued[queue_class[k*VH_QOS_W+:VH_QOS_W]] += 8'd1;
    levels_ok = 1'b1;
    for (c = 0; c < VH_QOS_N; c = c + 1) if (class_level[c] != queued[c]) levels_ok = 1'b0;
  end

  a_class_level :
  assert property (@(posedge clk) disable iff (!rst_n) levels_ok);

  // Queued retries are all older than the overflow, so none joins while any overflow is left
  a_overflow_last :
  assert property (@(posedge clk) disable iff (!rst_n) add_queue |-> over_any == 0);

  a_overflow_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_over |-> (owed_take_room & queue_any) == 0);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) over_any != 0 && queue_level == QUEUE_N);

  // The pick is the oldest queued retry of its class, and of every aged class that can take
  // a grant. Without such a class it is of the highest class that can take one.
  wire [VH_QOS_W-1:0] pick_class = queue_class[pick_idx*VH_QOS_W+:VH_QOS_W];
  wire [VH_QOS_N-1:0] aged_room = owed_take_room & owed_take_aged;
  reg pick_first;
  reg [VH_QOS_N-1:0] top_room;

  always @* begin
    pick_first = 1'b1;
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      if (k < pick_idx && k < queue_level && (queue_class[k*VH_QOS_W+:VH_QOS_W] == pick_class ||
          aged_room[queue_class[k*VH_QOS_W+:VH_QOS_W]]))
        pick_first = 1'b0;
    end
    top_room = {VH_QOS_N{1'b0}};
    for (c = 0; c < VH_QOS_N; c = c + 1)
    if (owed_take_room[c] && queue_any[c]) top_room = {{(VH_QOS_N - 1) {1'b0}}, 1'b1} << c;
  end

  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_take_valid && take_queued |-> pick_idx < queue_level && pick_first &&
      owed_take_requester == queue_requester[pick_idx*VH_RQ_W+:VH_RQ_W]);

  a_pick_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_take_valid && take_queued |->
      ((aged_room & queue_any) != 0 ? aged_room[pick_class] :
       top_room[pick_class]));

  // Overflow classes take turns downward from the one served last, and the requesters of a
  // class round robin by node after the one served last
  reg [VH_RQ_W-1:0] model_last[0:VH_QOS_N-1];
  reg [VH_QOS_W-1:0] model_class_last;
  reg [VH_RQ_W-1:0] rr_next;
  reg rr_found;
  reg [VH_QOS_W-1:0] turn_next;
  reg turn_found;
  wire [VH_RQ_N-1:0] take_live_row = owed_live[owed_take_class];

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
    turn_next  = {VH_QOS_W{1'b0}};
    turn_found = 1'b0;
    for (k = 1; k <= VH_QOS_N; k = k + 1) begin
      idx = (model_class_last + VH_QOS_N - k) % VH_QOS_N;
      if (!turn_found && owed_take_room[idx] && over_any[idx]) begin
        turn_found = 1'b1;
        turn_next  = idx[VH_QOS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) model_last[c] <= REQUESTER_LAST;
      model_class_last <= {VH_QOS_W{1'b0}};
    end else if (take_over) begin
      model_last[owed_take_class] <= owed_take_requester;
      model_class_last <= owed_take_class;
    end
  end

  reg last_ok;
  always @* begin
    last_ok = model_class_last == over_class_last;
    for (c = 0; c < VH_QOS_N; c = c + 1)
    if (model_last[c] != owed_last[c] || model_last[c] >= VH_RQ_N) last_ok = 1'b0;
  end

  a_owed_over_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_over |-> rr_found && owed_take_requester == rr_next && turn_found &&
      owed_take_class == turn_next);

  a_owed_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_ok);

endmodule

bind vh_arb_owed vh_arb_owed_chk u_chk (.*);

`default_nettype wire

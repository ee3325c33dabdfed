// Owed grants in retry order, watched for any one counted retry. A queued retry is granted
// before every younger queued retry of its class, and one in overflow within the queued
// retries of its class plus R grants of the class for each unit its requester then owes.
`include "vh_widths.vh"

module vh_arb_owed_formal (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 add_valid,
    input wire [`VH_QOS_W-1:0] add_class,
    input wire [ `VH_RQ_W-1:0] add_requester,
    input wire                 take_valid,
    input wire [`VH_QOS_N-1:0] take_room,
    input wire [`VH_QOS_N-1:0] take_aged,
    input wire                 watch_pick
);

  `include "vh_params.vh"

  localparam QUEUE_N = 4;
  localparam QUEUE_AW = 2;
  localparam EXTRA_W = VH_TXN_W;
  localparam UNIT_W = EXTRA_W + 1;
  localparam LEFT_W = 12;
  localparam [VH_RQ_W-1:0] REQUESTER_LAST = VH_RQ_N - 1;

  wire [VH_QOS_N-1:0] class_any;
  wire [VH_QOS_W-1:0] take_class;
  wire [ VH_RQ_W-1:0] take_requester;

  vh_arb_owed #(
      .QUEUE_N (QUEUE_N),
      .QUEUE_AW(QUEUE_AW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .owed_add_valid(add_valid),
      .owed_add_class(add_class),
      .owed_add_requester(add_requester),
      .owed_take_valid(take_valid),
      .owed_take_room(take_room),
      .owed_take_aged(take_aged),
      .owed_class_any(class_any),
      .owed_take_class(take_class),
      .owed_take_requester(take_requester)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // A retry and a grant share the reply register, and a grant goes out only while a class
  // that can take it is owed one
  always @* begin
    assume (!(add_valid && take_valid));
    assume (!take_valid || (class_any & take_room) != 0);
    assume (add_requester < VH_RQ_N);
  end

  integer k;
  integer idx;

  wire [QUEUE_AW:0] level = u_dut.queue_level;
  wire [QUEUE_N*VH_RQ_W-1:0] queue_requester = u_dut.queue_requester;
  wire [QUEUE_N*VH_QOS_W-1:0] queue_class = u_dut.queue_class;
  wire take_queued = u_dut.take_queued;
  wire [QUEUE_AW-1:0] pick_idx = u_dut.pick_idx;
  wire add_queued = u_dut.add_queue;
  wire take_over = take_valid && !take_queued;

  // Queued retries of a class
  function automatic [QUEUE_AW:0] queued_of(input [VH_QOS_W-1:0] c);
    integer i;
    queued_of = 0;
    for (i = 0; i < QUEUE_N; i = i + 1)
    if (i < level && queue_class[i*VH_QOS_W+:VH_QOS_W] == c) queued_of = queued_of + 1'b1;
  endfunction

  // Class rows
  reg w_pend;
  reg w_over;
  reg [VH_QOS_W-1:0] w_class;
  reg [VH_RQ_W-1:0] w_req;

  wire [VH_RQ_N-1:0] w_live_row = u_dut.owed_live[w_class];
  wire [VH_RQ_N*EXTRA_W-1:0] w_extra_row = u_dut.owed_extra[w_class];
  wire [VH_RQ_W-1:0] w_last = u_dut.owed_last[w_class];
  wire [EXTRA_W-1:0] w_extra = w_extra_row[w_req*EXTRA_W+:EXTRA_W];

  wire [VH_RQ_N-1:0] add_live_row = u_dut.owed_live[add_class];
  wire [VH_RQ_N*EXTRA_W-1:0] add_extra_row = u_dut.owed_extra[add_class];
  wire add_live = add_live_row[add_requester];
  wire [EXTRA_W-1:0] add_extra = add_extra_row[add_requester*EXTRA_W+:EXTRA_W];
  wire [UNIT_W-1:0] add_units = add_live ? add_extra + 2'd2 : 1'b1;

  // A retry past 256 owed in overflow is not counted, so it is never watched
  wire add_counted = add_queued || !(add_live && add_extra == {EXTRA_W{1'b1}});

  wire [VH_RQ_N-1:0] take_live_row = u_dut.owed_live[take_class];

  // Round robin by node after the last overflow grant of the class
  reg [VH_RQ_W-1:0] model_last[0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] rr_next;
  reg rr_found;

  always @* begin
    rr_next  = {VH_RQ_W{1'b0}};
    rr_found = 1'b0;
    for (k = 1; k <= VH_RQ_N; k = k + 1) begin
      idx = model_last[take_class] + k;
      if (idx >= VH_RQ_N) idx = idx - VH_RQ_N;
      if (!rr_found && take_live_row[idx]) begin
        rr_found = 1'b1;
        rr_next  = idx[VH_RQ_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < VH_QOS_N; k = k + 1) model_last[k] <= REQUESTER_LAST;
    end else if (take_over) begin
      model_last[take_class] <= take_requester;
    end
  end

  // Watched retry, with its place in the queue, or its requester's units up to it, the
  // other overflow grants since that requester's last one and the class grants left
  reg [QUEUE_AW-1:0] w_place;
  reg [UNIT_W-1:0] w_units;
  reg [VH_RQ_W-1:0] w_passed;
  reg [LEFT_W-1:0] w_left;

  wire w_take = w_pend && take_valid && take_class == w_class;
  wire w_turn = w_pend && !w_over && take_valid && take_queued && pick_idx == w_place;
  wire w_take_over = w_take && w_over && !take_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pend   <= 1'b0;
      w_over   <= 1'b0;
      w_class  <= {VH_QOS_W{1'b0}};
      w_req    <= {VH_RQ_W{1'b0}};
      w_place  <= {QUEUE_AW{1'b0}};
      w_units  <= {UNIT_W{1'b0}};
      w_passed <= {VH_RQ_W{1'b0}};
      w_left   <= {LEFT_W{1'b0}};
    end else if (!w_pend) begin
      if (add_valid && watch_pick && add_counted) begin
        w_pend   <= 1'b1;
        w_over   <= !add_queued;
        w_class  <= add_class;
        w_req    <= add_requester;
        w_place  <= level[QUEUE_AW-1:0];
        w_units  <= add_units;
        w_passed <= {VH_RQ_W{1'b0}};
        w_left   <= queued_of(add_class) + add_units * VH_RQ_N;
      end
    end else begin
      if (w_take) w_left <= w_left - 1'b1;
      if (!w_over) begin
        if (w_turn) w_pend <= 1'b0;
        else if (take_valid && take_queued && pick_idx < w_place) w_place <= w_place - 1'b1;
      end else if (w_take_over) begin
        if (take_requester == w_req) begin
          if (w_units == 1) w_pend <= 1'b0;
          w_units  <= w_units - 1'b1;
          w_passed <= {VH_RQ_W{1'b0}};
        end else begin
          w_passed <= w_passed + 1'b1;
        end
      end
    end
  end

  // Queue entry of the watched retry and its requester's distance behind the last grant
  wire [VH_RQ_W-1:0] w_place_req = queue_requester[w_place*VH_RQ_W+:VH_RQ_W];
  wire [VH_QOS_W-1:0] w_place_class = queue_class[w_place*VH_QOS_W+:VH_QOS_W];
  wire [VH_RQ_W-1:0] w_dist = (w_last >= w_req) ? w_last - w_req : w_last + VH_RQ_N - w_req;
  wire [QUEUE_AW:0] w_queued = queued_of(w_class);

  reg last_ok;
  reg class_ok;
  always @* begin
    last_ok  = (u_dut.over_class_last < VH_QOS_N);
    class_ok = 1'b1;
    for (k = 0; k < VH_QOS_N; k = k + 1)
    if (model_last[k] != u_dut.owed_last[k] || model_last[k] >= VH_RQ_N) last_ok = 1'b0;
    for (k = 0; k < QUEUE_N; k = k + 1)
    if (k < level && queue_class[k*VH_QOS_W+:VH_QOS_W] >= VH_QOS_N) class_ok = 1'b0;
    for (k = 0; k < VH_QOS_N; k = k + 1)
    if (u_dut.class_level[k] != queued_of(k[VH_QOS_W-1:0])) class_ok = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_owed_queue_order : assert (!w_turn || (take_requester == w_req && take_class == w_class));
      a_owed_class_order :
      assert (!(w_pend && !w_over && take_valid && take_queued && take_class == w_class) ||
          pick_idx <= w_place);
      a_owed_over_order : assert (!take_over || (rr_found && take_requester == rr_next));
      a_owed_over_bound : assert (!(w_pend && w_over) || w_left != {LEFT_W{1'b0}});
      a_owed_level : assert (level <= QUEUE_N && class_ok);
      a_owed_over_last : assert (!add_queued || u_dut.over_any == 0);
      a_owed_last : assert (last_ok);
      a_owed_watch_req : assert (!w_pend || w_req < VH_RQ_N);
      a_owed_watch_queue :
      assert (!(w_pend && !w_over) ||
          (w_place < level && w_place_req == w_req && w_place_class == w_class));
      a_owed_watch_count :
      assert (!(w_pend && w_over) ||
          (w_live_row[w_req] && w_units != 0 && w_units <= w_extra + 1'b1 && w_passed <= w_dist &&
           u_dut.over_any != 0));
      a_owed_watch_budget :
      assert (!(w_pend && w_over && w_units != 0) ||
          w_left >= w_queued + (VH_RQ_N - w_passed) + (w_units - 1'b1) * VH_RQ_N);
    end
  end

endmodule

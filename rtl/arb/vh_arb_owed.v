// Grants owed to retried requesters. Each class queues up to 128 retries in the order they
// came, and further retries only add to an overflow count per requester, kept as a live bit
// and the count less one. While a class has any overflow, its new retries go there too, so
// the queue drains first and the overflow is then granted round robin by node number.
// A retry and a grant never come in the same cycle because both need the reply register.
`include "vh_widths.vh"

module vh_arb_owed #(
    parameter QUEUE_N  = 128,
    parameter QUEUE_AW = 7
) (
    input wire clk,
    input wire rst_n,
    input wire owed_add_valid,
    input wire [`VH_QOS_W-1:0] owed_add_class,
    input wire [`VH_RQ_W-1:0] owed_add_requester,
    input wire owed_take_valid,
    input wire [`VH_QOS_W-1:0] owed_take_class,
    output wire [`VH_QOS_N-1:0] owed_class_any,
    output wire [`VH_RQ_W-1:0] owed_take_requester
);

  `include "vh_params.vh"

  localparam QUEUE_W = QUEUE_N * VH_RQ_W;
  localparam EXTRA_W = VH_TXN_W;
  localparam ROW_W = VH_RQ_N * EXTRA_W;
  localparam [VH_RQ_W-1:0] REQUESTER_LAST = VH_RQ_N - 1;
  localparam [QUEUE_AW:0] QUEUE_FULL = QUEUE_N;

  genvar gc;

  // Queues and overflow, one row per class
  reg [QUEUE_W-1:0] owed_queue[0:VH_QOS_N-1];
  reg [QUEUE_AW-1:0] owed_head[0:VH_QOS_N-1];
  reg [QUEUE_AW-1:0] owed_tail[0:VH_QOS_N-1];
  reg [QUEUE_AW:0] owed_level[0:VH_QOS_N-1];
  reg [VH_RQ_N-1:0] owed_live[0:VH_QOS_N-1];
  reg [ROW_W-1:0] owed_extra[0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] owed_last[0:VH_QOS_N-1];

  wire [VH_QOS_N-1:0] queue_any;
  wire [VH_QOS_N-1:0] over_any;

  generate
    for (gc = 0; gc < VH_QOS_N; gc = gc + 1) begin : g_any
      assign queue_any[gc] = (owed_level[gc] != {(QUEUE_AW + 1) {1'b0}});
      assign over_any[gc] = |owed_live[gc];
      assign owed_class_any[gc] = queue_any[gc] || over_any[gc];
    end
  endgenerate

  // Front of the queue of the class offered for a grant
  wire [QUEUE_W-1:0] take_queue = owed_queue[owed_take_class];
  wire [QUEUE_AW-1:0] take_head = owed_head[owed_take_class];
  wire [VH_RQ_W-1:0] queue_requester = take_queue[take_head*VH_RQ_W+:VH_RQ_W];
  wire take_queued = queue_any[owed_take_class];

  // Next overflow requester of that class, after the one granted last
  wire [VH_RQ_N-1:0] take_live = owed_live[owed_take_class];
  wire [VH_RQ_W-1:0] take_last = owed_last[owed_take_class];
  reg [VH_RQ_N-1:0] take_after;

  always @* begin : b_after
    integer r;
    for (r = 0; r < VH_RQ_N; r = r + 1)
    take_after[r] = take_live[r] && (r[VH_RQ_W-1:0] > take_last);
  end

  // Only the index and the any flag of these searches are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VH_RQ_N-1:0] after_onehot;
  wire [VH_RQ_N-1:0] wrap_onehot;
  wire wrap_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VH_RQ_W-1:0] after_idx;
  wire [VH_RQ_W-1:0] wrap_idx;
  wire after_any;

  vh_ffs #(
      .N(VH_RQ_N)
  ) u_after (
      .ffs_in(take_after),
      .ffs_onehot(after_onehot),
      .ffs_idx(after_idx),
      .ffs_any(after_any)
  );

  vh_ffs #(
      .N(VH_RQ_N)
  ) u_wrap (
      .ffs_in(take_live),
      .ffs_onehot(wrap_onehot),
      .ffs_idx(wrap_idx),
      .ffs_any(wrap_any)
  );

  wire [VH_RQ_W-1:0] over_requester = after_any ? after_idx : wrap_idx;
  assign owed_take_requester = take_queued ? queue_requester : over_requester;

  // Where this cycle's retry or grant goes
  wire add_queue = owed_add_valid && (owed_level[owed_add_class] != QUEUE_FULL) &&
      !over_any[owed_add_class];
  wire take_queue_pop = owed_take_valid && !owed_add_valid && take_queued;
  wire take_over = owed_take_valid && !owed_add_valid && !take_queued;
  wire over_valid = (owed_add_valid && !add_queue) || take_over;

  // Queue update
  always @(posedge clk or negedge rst_n) begin : b_queue_ptr
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) begin
        owed_head[c]  <= {QUEUE_AW{1'b0}};
        owed_tail[c]  <= {QUEUE_AW{1'b0}};
        owed_level[c] <= {(QUEUE_AW + 1) {1'b0}};
      end
    end else begin
      if (add_queue) begin
        owed_tail[owed_add_class]  <= owed_tail[owed_add_class] + 1'b1;
        owed_level[owed_add_class] <= owed_level[owed_add_class] + 1'b1;
      end
      if (take_queue_pop) begin
        owed_head[owed_take_class]  <= take_head + 1'b1;
        owed_level[owed_take_class] <= owed_level[owed_take_class] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_queue
    integer c;
    integer k;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        if (add_queue && (owed_add_class == c[VH_QOS_W-1:0]) && (owed_tail[c] == k[QUEUE_AW-1:0]))
          owed_queue[c][k*VH_RQ_W+:VH_RQ_W] <= owed_add_requester;
      end
    end
  end

  // Overflow count update
  wire [VH_QOS_W-1:0] update_class = owed_add_valid ? owed_add_class : owed_take_class;
  wire [VH_RQ_W-1:0] update_requester = owed_add_valid ? owed_add_requester : over_requester;
  wire [VH_RQ_N-1:0] update_row_live = owed_live[update_class];
  wire [ROW_W-1:0] update_row_extra = owed_extra[update_class];
  wire update_live = update_row_live[update_requester];
  wire [EXTRA_W-1:0] update_extra = update_row_extra[update_requester*EXTRA_W+:EXTRA_W];

  // A count past 256 needs more transaction IDs than a requester has, so it saturates
  reg update_live_next;
  reg [EXTRA_W-1:0] update_extra_next;

  always @* begin
    if (owed_add_valid) begin
      update_live_next = 1'b1;
      if (!update_live) update_extra_next = {EXTRA_W{1'b0}};
      else if (update_extra == {EXTRA_W{1'b1}}) update_extra_next = update_extra;
      else update_extra_next = update_extra + 1'b1;
    end else begin
      update_live_next  = (update_extra != {EXTRA_W{1'b0}});
      update_extra_next = update_live_next ? update_extra - 1'b1 : {EXTRA_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_over
    integer c;
    integer r;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) begin
        owed_live[c]  <= {VH_RQ_N{1'b0}};
        owed_extra[c] <= {ROW_W{1'b0}};
      end
    end else begin
      for (c = 0; c < VH_QOS_N; c = c + 1) begin
        for (r = 0; r < VH_RQ_N; r = r + 1) begin
          if (over_valid && (update_class == c[VH_QOS_W-1:0]) && (update_requester == r[VH_RQ_W-1:0])) begin
            owed_live[c][r] <= update_live_next;
            owed_extra[c][r*EXTRA_W+:EXTRA_W] <= update_extra_next;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_last
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) owed_last[c] <= REQUESTER_LAST;
    end else if (take_over) begin
      owed_last[owed_take_class] <= over_requester;
    end
  end

endmodule

// Grants owed to retried requesters. Retries of every class join one 128-entry queue in the
// order they were sent, and once the queue is full they only add to an overflow count per
// requester and class. While any overflow remains, every new retry goes there too, so every
// queued retry is older than every overflow one, and the overflow is served when no class
// that can take a grant has a queued retry. A retry and a grant never come in the same cycle.
`include "vh_widths.vh"

module vh_arb_owed #(
    parameter QUEUE_N  = 128,
    parameter QUEUE_AW = 7,
    parameter OWED_W   = `VH_RQ_W + `VH_TXN_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire owed_add_valid,
    input wire [`VH_QOS_W-1:0] owed_add_class,
    input wire [`VH_RQ_W-1:0] owed_add_requester,
    input wire owed_take_valid,
    input wire [`VH_QOS_N-1:0] owed_take_room,
    input wire [`VH_QOS_N-1:0] owed_take_aged,
    output wire [`VH_QOS_N-1:0] owed_class_any,
    output wire [`VH_QOS_W-1:0] owed_take_class,
    output wire [`VH_RQ_W-1:0] owed_take_requester,
    output wire owed_add_capped,
    output wire [`VH_QOS_N*OWED_W-1:0] owed_class_count,
    output reg [OWED_W+`VH_QOS_W-1:0] owed_all_count
);

  `include "vh_params.vh"

  localparam EXTRA_W = VH_TXN_W;
  localparam ROW_W = VH_RQ_N * EXTRA_W;
  localparam [VH_RQ_W-1:0] REQUESTER_LAST = VH_RQ_N - 1;
  localparam [QUEUE_AW:0] QUEUE_FULL = QUEUE_N;

  genvar gc;

  // Retry queue, oldest entry at position 0
  reg [QUEUE_N*VH_RQ_W-1:0] queue_requester;
  reg [QUEUE_N*VH_QOS_W-1:0] queue_class;
  reg [QUEUE_AW:0] queue_level;

  reg [QUEUE_N-1:0] entry_valid;

  always @* begin : b_entries
    integer i;
    for (i = 0; i < QUEUE_N; i = i + 1) entry_valid[i] = (i[QUEUE_AW:0] < queue_level);
  end

  // Queued retries per class, so that the owed flags come straight from flops
  reg [QUEUE_AW:0] class_level[0:VH_QOS_N-1];
  wire [VH_QOS_N-1:0] queue_any;

  // Overflow counts, one row per class, kept as a live bit and the count less one
  reg [VH_RQ_N-1:0] owed_live[0:VH_QOS_N-1];
  reg [ROW_W-1:0] owed_extra[0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] owed_last[0:VH_QOS_N-1];
  reg [VH_QOS_W-1:0] over_class_last;

  wire [VH_QOS_N-1:0] over_any;

  generate
    for (gc = 0; gc < VH_QOS_N; gc = gc + 1) begin : g_any
      assign queue_any[gc] = (class_level[gc] != {(QUEUE_AW + 1) {1'b0}});
      assign over_any[gc] = |owed_live[gc];
      assign owed_class_any[gc] = queue_any[gc] || over_any[gc];
    end
  endgenerate

  wire over_mode = |over_any;

  // Queued candidates: the oldest entry of an aged class, else the oldest of the highest class
  wire [VH_QOS_N-1:0] cand_queue = owed_take_room & queue_any;
  wire [VH_QOS_N-1:0] cand_aged = cand_queue & owed_take_aged;
  reg [VH_QOS_N-1:0] cand_top;

  always @* begin : b_top
    integer c;
    cand_top = {VH_QOS_N{1'b0}};
    for (c = 0; c < VH_QOS_N; c = c + 1)
    if (cand_queue[c]) cand_top = {{(VH_QOS_N - 1) {1'b0}}, 1'b1} << c;
  end

  wire [VH_QOS_N-1:0] pick_classes = (|cand_aged) ? cand_aged : cand_top;
  reg  [ QUEUE_N-1:0] pick_match;

  always @* begin : b_pick_match
    integer i;
    for (i = 0; i < QUEUE_N; i = i + 1)
    pick_match[i] = entry_valid[i] && pick_classes[queue_class[i*VH_QOS_W+:VH_QOS_W]];
  end

  // Oldest match by a prefix OR, and its entry by an AND-OR select
  reg [QUEUE_N-1:0] pick_seen;

  always @* begin : b_pick_seen
    integer s;
    pick_seen = pick_match;
    for (s = 1; s < QUEUE_N; s = s * 2) pick_seen = pick_seen | (pick_seen << s);
  end

  // A class with a queued retry always has an entry in the queue, so the candidate classes
  // tell whether a grant comes from the queue without the search across its entries
  wire [QUEUE_N-1:0] pick_onehot = pick_match & ~(pick_seen << 1);
  wire take_queued = |cand_queue;
  reg [VH_QOS_W-1:0] queue_take_class;
  reg [VH_RQ_W-1:0] queue_take_requester;

  always @* begin : b_take_entry
    integer i;
    queue_take_class = {VH_QOS_W{1'b0}};
    queue_take_requester = {VH_RQ_W{1'b0}};
    for (i = 0; i < QUEUE_N; i = i + 1) begin
      queue_take_class = queue_take_class |
          ({VH_QOS_W{pick_onehot[i]}} & queue_class[i*VH_QOS_W+:VH_QOS_W]);
      queue_take_requester = queue_take_requester |
          ({VH_RQ_W{pick_onehot[i]}} & queue_requester[i*VH_RQ_W+:VH_RQ_W]);
    end
  end

  // The index is only watched by the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [QUEUE_AW-1:0] pick_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : b_pick_idx
    integer i;
    pick_idx = {QUEUE_AW{1'b0}};
    for (i = 0; i < QUEUE_N; i = i + 1)
    pick_idx = pick_idx | ({QUEUE_AW{pick_onehot[i]}} & i[QUEUE_AW-1:0]);
  end

  // Overflow classes take turns downward from the one served last, wrapping from 0 to 3
  wire [VH_QOS_N-1:0] cand_over = owed_take_room & over_any;
  reg  [VH_QOS_W-1:0] over_class;

  always @* begin : b_over_class
    integer k;
    reg [VH_QOS_W-1:0] c;
    over_class = {VH_QOS_W{1'b0}};
    for (k = VH_QOS_N; k >= 1; k = k - 1) begin
      c = over_class_last - k[VH_QOS_W-1:0];
      if (cand_over[c]) over_class = c;
    end
  end

  assign owed_take_class = take_queued ? queue_take_class : over_class;

  // Next overflow requester of the overflow class, after the one granted last. This uses
  // over_class rather than owed_take_class to keep the queue search off the overflow path.
  wire [VH_RQ_N-1:0] take_live = owed_live[over_class];
  wire [VH_RQ_W-1:0] take_last = owed_last[over_class];
  reg  [VH_RQ_N-1:0] take_after;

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
  assign owed_take_requester = take_queued ? queue_take_requester : over_requester;

  // Where this cycle's retry or grant goes
  wire add_queue = owed_add_valid && (queue_level != QUEUE_FULL) && !over_mode;
  wire take_queue_pop = owed_take_valid && !owed_add_valid && take_queued;
  wire take_over = owed_take_valid && !owed_add_valid && !take_queued;

  // Queue update. A grant takes its entry out and the younger ones move up by one.
  wire [QUEUE_N-1:0] shift_up = take_queue_pop ? pick_seen : {QUEUE_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_level <= {(QUEUE_AW + 1) {1'b0}};
    else if (add_queue) queue_level <= queue_level + 1'b1;
    else if (take_queue_pop) queue_level <= queue_level - 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin : b_class_level
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) class_level[c] <= {(QUEUE_AW + 1) {1'b0}};
    end else begin
      for (c = 0; c < VH_QOS_N; c = c + 1) begin
        if (add_queue && (owed_add_class == c[VH_QOS_W-1:0]))
          class_level[c] <= class_level[c] + 1'b1;
        else if (take_queue_pop && (queue_take_class == c[VH_QOS_W-1:0]))
          class_level[c] <= class_level[c] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_queue
    integer i;
    for (i = 0; i < QUEUE_N; i = i + 1) begin
      if (shift_up[i]) begin
        if (i < QUEUE_N - 1) begin
          queue_requester[i*VH_RQ_W+:VH_RQ_W] <= queue_requester[(i+1)*VH_RQ_W+:VH_RQ_W];
          queue_class[i*VH_QOS_W+:VH_QOS_W]   <= queue_class[(i+1)*VH_QOS_W+:VH_QOS_W];
        end
      end else if (add_queue && (queue_level == i[QUEUE_AW:0])) begin
        queue_requester[i*VH_RQ_W+:VH_RQ_W] <= owed_add_requester;
        queue_class[i*VH_QOS_W+:VH_QOS_W]   <= owed_add_class;
      end
    end
  end

  // A count past 256 needs more transaction IDs than a requester has, so it saturates.
  // The capped flag is looked up from the adding key alone to keep it off the grant path.
  wire [VH_RQ_N-1:0] add_row_live = owed_live[owed_add_class];
  wire [ROW_W-1:0] add_row_extra = owed_extra[owed_add_class];
  wire add_live = add_row_live[owed_add_requester];
  wire [EXTRA_W-1:0] add_extra = add_row_extra[owed_add_requester*EXTRA_W+:EXTRA_W];
  assign owed_add_capped = add_live && (add_extra == {EXTRA_W{1'b1}});

  // Overflow count update. The retry and the grant each work out their next count apart,
  // and only the write enables see which of them came, to keep the grant decision at the end.
  reg [EXTRA_W-1:0] add_extra_next;

  always @* begin
    if (!add_live) add_extra_next = {EXTRA_W{1'b0}};
    else if (owed_add_capped) add_extra_next = add_extra;
    else add_extra_next = add_extra + 1'b1;
  end

  wire [ROW_W-1:0] take_row_extra = owed_extra[over_class];
  wire [EXTRA_W-1:0] take_extra = take_row_extra[over_requester*EXTRA_W+:EXTRA_W];
  wire take_live_next = (take_extra != {EXTRA_W{1'b0}});
  wire [EXTRA_W-1:0] take_extra_next = take_live_next ? take_extra - 1'b1 : {EXTRA_W{1'b0}};
  wire add_over = owed_add_valid && !add_queue;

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
          if (add_over && (owed_add_class == c[VH_QOS_W-1:0]) &&
              (owed_add_requester == r[VH_RQ_W-1:0])) begin
            owed_live[c][r] <= 1'b1;
            owed_extra[c][r*EXTRA_W+:EXTRA_W] <= add_extra_next;
          end else if (take_over && (over_class == c[VH_QOS_W-1:0]) &&
                       (over_requester == r[VH_RQ_W-1:0])) begin
            owed_live[c][r] <= take_live_next;
            owed_extra[c][r*EXTRA_W+:EXTRA_W] <= take_extra_next;
          end
        end
      end
    end
  end

  // Grants owed per class and in all, counting a capped retry as nothing
  reg [OWED_W-1:0] owed_count[0:VH_QOS_N-1];
  wire count_add = owed_add_valid && !owed_add_capped;

  generate
    for (gc = 0; gc < VH_QOS_N; gc = gc + 1) begin : g_count
      assign owed_class_count[gc*OWED_W+:OWED_W] = owed_count[gc];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : b_count
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) owed_count[c] <= {OWED_W{1'b0}};
      owed_all_count <= {(OWED_W + VH_QOS_W) {1'b0}};
    end else begin
      for (c = 0; c < VH_QOS_N; c = c + 1) begin
        if (count_add && (owed_add_class == c[VH_QOS_W-1:0])) owed_count[c] <= owed_count[c] + 1'b1;
        else if (owed_take_valid && (owed_take_class == c[VH_QOS_W-1:0]))
          owed_count[c] <= owed_count[c] - 1'b1;
      end
      if (count_add) owed_all_count <= owed_all_count + 1'b1;
      else if (owed_take_valid) owed_all_count <= owed_all_count - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_last
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) owed_last[c] <= REQUESTER_LAST;
      over_class_last <= {VH_QOS_W{1'b0}};
    end else if (take_over) begin
      owed_last[over_class] <= over_requester;
      over_class_last <= over_class;
    end
  end

endmodule

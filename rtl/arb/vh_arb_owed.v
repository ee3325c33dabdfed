// Grants owed to retried requesters: one count per requester and class, kept as a live bit
// and the count less one. Within a class the grants go round robin by node number, starting
// after the requester granted last. A retry and a grant never come in the same cycle because
// both need the reply register, so we make one update per cycle through one shared adder.
module vh_arb_owed (
    clk,
    rst_n,
    owed_add_valid,
    owed_add_class,
    owed_add_rq,
    owed_take_valid,
    owed_take_class,
    owed_class_any,
    owed_take_rq
);

  `include "vh_params.vh"

  localparam EXTRA_W = VH_TXN_W;
  localparam ROW_W = VH_RQ_N * EXTRA_W;
  localparam [VH_RQ_W-1:0] RQ_LAST = VH_RQ_N - 1;

  input wire clk;
  input wire rst_n;
  input wire owed_add_valid;
  input wire [VH_QOS_W-1:0] owed_add_class;
  input wire [VH_RQ_W-1:0] owed_add_rq;
  input wire owed_take_valid;
  input wire [VH_QOS_W-1:0] owed_take_class;
  output wire [VH_QOS_N-1:0] owed_class_any;
  output wire [VH_RQ_W-1:0] owed_take_rq;

  genvar gc;

  // One row per class
  reg [VH_RQ_N-1:0] owed_live [0:VH_QOS_N-1];
  reg [  ROW_W-1:0] owed_extra[0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] owed_last [0:VH_QOS_N-1];

  generate
    for (gc = 0; gc < VH_QOS_N; gc = gc + 1) begin : g_any
      assign owed_class_any[gc] = |owed_live[gc];
    end
  endgenerate

  // Next requester of the class offered for a grant
  wire [VH_RQ_N-1:0] take_live = owed_live[owed_take_class];
  wire [VH_RQ_W-1:0] take_last = owed_last[owed_take_class];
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

  assign owed_take_rq = after_any ? after_idx : wrap_idx;

  // Entry of this cycle's update
  wire op_valid = owed_add_valid || owed_take_valid;
  wire [VH_QOS_W-1:0] op_class = owed_add_valid ? owed_add_class : owed_take_class;
  wire [VH_RQ_W-1:0] op_rq = owed_add_valid ? owed_add_rq : owed_take_rq;
  wire [VH_RQ_N-1:0] op_row_live = owed_live[op_class];
  wire [ROW_W-1:0] op_row_extra = owed_extra[op_class];
  wire op_live = op_row_live[op_rq];
  wire [EXTRA_W-1:0] op_extra = op_row_extra[op_rq*EXTRA_W+:EXTRA_W];

  // A count past 256 needs more transaction IDs than a requester has, so it saturates
  reg op_live_next;
  reg [EXTRA_W-1:0] op_extra_next;

  always @* begin
    if (owed_add_valid) begin
      op_live_next = 1'b1;
      if (!op_live) op_extra_next = {EXTRA_W{1'b0}};
      else if (op_extra == {EXTRA_W{1'b1}}) op_extra_next = op_extra;
      else op_extra_next = op_extra + 1'b1;
    end else begin
      op_live_next  = (op_extra != {EXTRA_W{1'b0}});
      op_extra_next = op_live_next ? op_extra - 1'b1 : {EXTRA_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_owed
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
          if (op_valid && (op_class == c[VH_QOS_W-1:0]) && (op_rq == r[VH_RQ_W-1:0])) begin
            owed_live[c][r] <= op_live_next;
            owed_extra[c][r*EXTRA_W+:EXTRA_W] <= op_extra_next;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_last
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) owed_last[c] <= RQ_LAST;
    end else if (owed_take_valid && !owed_add_valid) begin
      owed_last[owed_take_class] <= owed_take_rq;
    end
  end

endmodule

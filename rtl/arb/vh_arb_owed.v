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
    owed_pick
);

  `include "vh_params.vh"

  localparam ENT_N = VH_QOS_N * VH_RQ_N;
  localparam EXTRA_W = VH_TXN_W;
  localparam [VH_RQ_W-1:0] RQ_LAST = VH_RQ_N - 1;

  input wire clk;
  input wire rst_n;
  input wire owed_add_valid;
  input wire [VH_QOS_W-1:0] owed_add_class;
  input wire [VH_RQ_W-1:0] owed_add_rq;
  input wire owed_take_valid;
  input wire [VH_QOS_W-1:0] owed_take_class;
  output wire [VH_QOS_N-1:0] owed_class_any;
  output wire [VH_QOS_N*VH_RQ_W-1:0] owed_pick;

  genvar gc;

  reg [ENT_N-1:0] owed_live;
  reg [EXTRA_W-1:0] owed_extra[0:ENT_N-1];
  reg [VH_RQ_W-1:0] owed_last[0:VH_QOS_N-1];

  // Next requester of each class
  generate
    for (gc = 0; gc < VH_QOS_N; gc = gc + 1) begin : g_pick
      wire [VH_RQ_N-1:0] class_live = owed_live[gc*VH_RQ_N+:VH_RQ_N];
      reg [VH_RQ_N-1:0] class_after;
      // Only the index and the any flag of these searches are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VH_RQ_N-1:0] after_onehot;
      wire [VH_RQ_N-1:0] wrap_onehot;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [VH_RQ_W-1:0] after_idx;
      wire [VH_RQ_W-1:0] wrap_idx;
      wire after_any;

      always @* begin : b_after
        integer r;
        for (r = 0; r < VH_RQ_N; r = r + 1)
        class_after[r] = class_live[r] && (r[VH_RQ_W-1:0] > owed_last[gc]);
      end

      vh_ffs #(
          .N(VH_RQ_N)
      ) u_after (
          .ffs_in(class_after),
          .ffs_onehot(after_onehot),
          .ffs_idx(after_idx),
          .ffs_any(after_any)
      );

      vh_ffs #(
          .N(VH_RQ_N)
      ) u_wrap (
          .ffs_in(class_live),
          .ffs_onehot(wrap_onehot),
          .ffs_idx(wrap_idx),
          .ffs_any(owed_class_any[gc])
      );

      assign owed_pick[gc*VH_RQ_W+:VH_RQ_W] = after_any ? after_idx : wrap_idx;
    end
  endgenerate

  // Entry of this cycle's update
  wire op_valid = owed_add_valid || owed_take_valid;
  wire [VH_QOS_W-1:0] op_class = owed_add_valid ? owed_add_class : owed_take_class;
  wire [VH_RQ_W-1:0] op_rq = owed_add_valid ? owed_add_rq :
      owed_pick[owed_take_class*VH_RQ_W+:VH_RQ_W];

  reg [ENT_N-1:0] op_sel;
  reg op_live;
  reg [EXTRA_W-1:0] op_extra;

  always @* begin : b_op_read
    integer c;
    integer r;
    op_live  = 1'b0;
    op_extra = {EXTRA_W{1'b0}};
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      for (r = 0; r < VH_RQ_N; r = r + 1) begin
        op_sel[c*VH_RQ_N+r] = op_valid && (op_class == c[VH_QOS_W-1:0]) &&
            (op_rq == r[VH_RQ_W-1:0]);
        op_live = op_live | (owed_live[c*VH_RQ_N+r] & op_sel[c*VH_RQ_N+r]);
        op_extra = op_extra | (owed_extra[c*VH_RQ_N+r] & {EXTRA_W{op_sel[c*VH_RQ_N+r]}});
      end
    end
  end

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
    integer e;
    if (!rst_n) begin
      owed_live <= {ENT_N{1'b0}};
      for (e = 0; e < ENT_N; e = e + 1) owed_extra[e] <= {EXTRA_W{1'b0}};
    end else begin
      for (e = 0; e < ENT_N; e = e + 1) begin
        if (op_sel[e]) begin
          owed_live[e]  <= op_live_next;
          owed_extra[e] <= op_extra_next;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_last
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) owed_last[c] <= RQ_LAST;
    end else if (owed_take_valid && !owed_add_valid) begin
      owed_last[owed_take_class] <= op_rq;
    end
  end

endmodule

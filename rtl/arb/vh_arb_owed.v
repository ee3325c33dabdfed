// Grants owed to retried requesters: one count per requester and class, kept as a live bit
// and the count less one, and per class the order of the requesters owed a grant. A requester
// joins the back of its class order at its first RetryAck, and after a grant it goes to the
// back again while it is still owed one. A retry and a grant never come in the same cycle
// because both need the reply register, so we make one update per cycle.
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
  localparam ORDER_W = VH_RQ_N * VH_RQ_W;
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

  // One row per class. A class order holds each requester at most once, so it cannot fill.
  reg [VH_RQ_N-1:0] owed_live [0:VH_QOS_N-1];
  reg [  ROW_W-1:0] owed_extra[0:VH_QOS_N-1];
  reg [ORDER_W-1:0] owed_order[0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] owed_head [0:VH_QOS_N-1];
  reg [VH_RQ_W-1:0] owed_tail [0:VH_QOS_N-1];

  generate
    for (gc = 0; gc < VH_QOS_N; gc = gc + 1) begin : g_any
      assign owed_class_any[gc] = |owed_live[gc];
    end
  endgenerate

  function [VH_RQ_W-1:0] ptr_inc;
    input [VH_RQ_W-1:0] ptr;
    begin
      ptr_inc = (ptr == RQ_LAST) ? {VH_RQ_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Front of the class offered for a grant
  wire [ORDER_W-1:0] take_order = owed_order[owed_take_class];
  wire [VH_RQ_W-1:0] take_head = owed_head[owed_take_class];
  assign owed_take_rq = take_order[take_head*VH_RQ_W+:VH_RQ_W];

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

  // A new requester or one still owed after its grant goes to the back of the order
  wire order_pop = owed_take_valid && !owed_add_valid;
  wire order_push = owed_add_valid ? !op_live : (owed_take_valid && op_live_next);
  wire [VH_RQ_W-1:0] push_tail = owed_tail[op_class];

  always @(posedge clk or negedge rst_n) begin : b_order_ptr
    integer c;
    if (!rst_n) begin
      for (c = 0; c < VH_QOS_N; c = c + 1) begin
        owed_head[c] <= {VH_RQ_W{1'b0}};
        owed_tail[c] <= {VH_RQ_W{1'b0}};
      end
    end else begin
      if (order_pop) owed_head[op_class] <= ptr_inc(owed_head[op_class]);
      if (order_push) owed_tail[op_class] <= ptr_inc(push_tail);
    end
  end

  always @(posedge clk) begin : b_order
    integer c;
    integer k;
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      for (k = 0; k < VH_RQ_N; k = k + 1) begin
        if (order_push && (op_class == c[VH_QOS_W-1:0]) && (push_tail == k[VH_RQ_W-1:0]))
          owed_order[c][k*VH_RQ_W+:VH_RQ_W] <= op_rq;
      end
    end
  end

endmodule

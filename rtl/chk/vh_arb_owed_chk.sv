// Owed-grant checks: one update per cycle and class orders that match the live counts
module vh_arb_owed_chk (
    clk,
    rst_n,
    owed_add_valid,
    owed_take_valid,
    owed_take_class,
    owed_class_any,
    owed_take_rq,
    owed_live,
    owed_order,
    owed_head,
    owed_tail
);

  `include "vh_params.vh"

  localparam ORDER_W = VH_RQ_N * VH_RQ_W;

  input wire clk;
  input wire rst_n;
  input wire owed_add_valid;
  input wire owed_take_valid;
  input wire [VH_QOS_W-1:0] owed_take_class;
  input wire [VH_QOS_N-1:0] owed_class_any;
  input wire [VH_RQ_W-1:0] owed_take_rq;
  input wire [VH_RQ_N-1:0] owed_live[0:VH_QOS_N-1];
  input wire [ORDER_W-1:0] owed_order[0:VH_QOS_N-1];
  input wire [VH_RQ_W-1:0] owed_head[0:VH_QOS_N-1];
  input wire [VH_RQ_W-1:0] owed_tail[0:VH_QOS_N-1];

  // Order length from the pointers, and the live requesters of each class
  reg [VH_QOS_N-1:0] len_ok;
  reg [VH_QOS_N-1:0] front_ok;
  integer c;
  always @* begin
    for (c = 0; c < VH_QOS_N; c = c + 1) begin
      int live_n;
      int span;
      live_n = $countones(owed_live[c]);
      span = (int'(owed_tail[c]) - int'(owed_head[c]) + VH_RQ_N) % VH_RQ_N;
      len_ok[c] = (live_n == VH_RQ_N) ? (span == 0) : (span == live_n);
      front_ok[c] = (live_n == 0) || owed_live[c][owed_order[c][owed_head[c]*VH_RQ_W+:VH_RQ_W]];
    end
  end

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(owed_add_valid && owed_take_valid));

  a_take_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_take_valid |-> owed_class_any[owed_take_class] && owed_live[owed_take_class][owed_take_rq]);

  a_order_length :
  assert property (@(posedge clk) disable iff (!rst_n) &len_ok);

  a_order_front :
  assert property (@(posedge clk) disable iff (!rst_n) &front_ok);

  c_order_full :
  cover property (@(posedge clk) disable iff (!rst_n) owed_live[0] == {VH_RQ_N{1'b1}});

endmodule

bind vh_arb_owed vh_arb_owed_chk u_chk (.*);

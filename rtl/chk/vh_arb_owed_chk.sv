// Owed-grant checks: one update per cycle, grants to owed requesters and queue levels
`default_nettype none
`include "vh_widths.vh"

module vh_arb_owed_chk (
    input wire clk,
    input wire rst_n,
    input wire owed_add_valid,
    input wire owed_take_valid,
    input wire [`VH_QOS_W-1:0] owed_take_class,
    input wire [`VH_QOS_N-1:0] owed_class_any,
    input wire [`VH_RQ_W-1:0] owed_take_requester,
    input wire take_queued,
    input wire [39:0] owed_live[0:3],
    input wire [6:0] owed_head[0:3],
    input wire [6:0] owed_tail[0:3],
    input wire [7:0] owed_level[0:3],
    input wire [`VH_QOS_N-1:0] over_any
);

  `include "vh_params.vh"

  localparam QUEUE_N = 128;
  localparam QUEUE_AW = 7;

  reg [VH_QOS_N-1:0] level_ok;
  integer c;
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

endmodule

bind vh_arb_owed vh_arb_owed_chk u_chk (.*);

`default_nettype wire

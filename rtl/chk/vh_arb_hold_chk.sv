// Grant hold checks: the per-key counts against a model of their own
`default_nettype none
`include "vh_widths.vh"

module vh_arb_hold_chk (
    input wire clk,
    input wire rst_n,
    input wire hold_add_valid,
    input wire [`VH_RQ_W-1:0] hold_add_requester,
    input wire [`VH_QOS_W-1:0] hold_add_qos,
    input wire hold_drop_valid,
    input wire [`VH_RQ_W-1:0] hold_drop_requester,
    input wire [`VH_QOS_W-1:0] hold_drop_qos,
    input wire hold_take_valid,
    input wire [`VH_RQ_W-1:0] hold_take_requester,
    input wire [`VH_QOS_W-1:0] hold_take_qos,
    input wire [(1<<(`VH_RQ_W+`VH_QOS_W))-1:0] hold_busy
);

  `include "vh_params.vh"

  localparam KEY_SPAN = 1 << (VH_RQ_W + VH_QOS_W);
  localparam KEY_N = VH_RQ_N * VH_QOS_N;
  // The REQ buffer and the request register
  localparam HOLD_MAX = VH_ING_DEPTH + 1;

  wire [7:0] add_key = 8'({hold_add_requester, hold_add_qos});
  wire [7:0] drop_key = 8'({hold_drop_requester, hold_drop_qos});
  wire [7:0] take_key = 8'({hold_take_requester, hold_take_qos});

  // Model counts, signed so that an extra drop or take shows
  int model[KEY_SPAN];
  int model_next[KEY_SPAN];
  reg count_bad;
  reg busy_bad;

  always @* begin : b_model_next
    integer k;
    count_bad = 1'b0;
    busy_bad  = 1'b0;
    for (k = 0; k < KEY_SPAN; k = k + 1) begin
      model_next[k] = model[k] + ((hold_add_valid && add_key == k) ? 1 : 0) -
          ((hold_drop_valid && drop_key == k) ? 1 : 0) - ((hold_take_valid && take_key == k) ? 1 : 0);
      if (model_next[k] < 0 || model_next[k] > HOLD_MAX) count_bad = 1'b1;
      if (hold_busy[k] != (model[k] != 0)) busy_bad = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_model
    integer k;
    if (!rst_n) for (k = 0; k < KEY_SPAN; k = k + 1) model[k] <= 0;
    else for (k = 0; k < KEY_SPAN; k = k + 1) model[k] <= model_next[k];
  end

  // Every credited request taken or dropped was counted at the port
  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) !count_bad);

  a_hold_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_bad);

  a_hold_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!hold_add_valid || add_key < KEY_N) && (!hold_take_valid || take_key < KEY_N));

endmodule

bind vh_arb_hold vh_arb_hold_chk u_chk (.*);

`default_nettype wire

// Credited requests between the REQ port and the arbiter, counted per requester and class.
// A grant of a requester and class whose count is nonzero is not reclaimed, so a resend that
// arrived in time finds its grant however long it then waits in the REQ buffer.
`include "vh_widths.vh"

module vh_arb_hold (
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
    output wire [(1<<(`VH_RQ_W+`VH_QOS_W))-1:0] hold_busy
);

  `include "vh_params.vh"

  localparam KEY_W = VH_RQ_W + VH_QOS_W;
  localparam KEY_SPAN = 1 << KEY_W;
  localparam KEY_N = VH_RQ_N * VH_QOS_N;

  // The REQ buffer and the request register hold at most VH_ING_DEPTH + 1 requests
  localparam HOLD_W = 4;

  wire [KEY_W-1:0] add_key = {hold_add_requester, hold_add_qos};
  wire [KEY_W-1:0] drop_key = {hold_drop_requester, hold_drop_qos};
  wire [KEY_W-1:0] take_key = {hold_take_requester, hold_take_qos};

  genvar g;
  generate
    for (g = 0; g < KEY_SPAN; g = g + 1) begin : g_key
      if (g < KEY_N) begin : g_count
        reg [HOLD_W-1:0] count;
        wire add = hold_add_valid && (add_key == g[KEY_W-1:0]);
        wire drop = hold_drop_valid && (drop_key == g[KEY_W-1:0]);
        wire take = hold_take_valid && (take_key == g[KEY_W-1:0]);
        wire [HOLD_W-1:0] leave = {{(HOLD_W - 1) {1'b0}}, drop} + {{(HOLD_W - 1) {1'b0}}, take};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) count <= {HOLD_W{1'b0}};
          else count <= count + {{(HOLD_W - 1) {1'b0}}, add} - leave;
        end

        assign hold_busy[g] = (count != {HOLD_W{1'b0}});
      end else begin : g_none
        assign hold_busy[g] = 1'b0;
      end
    end
  endgenerate

endmodule

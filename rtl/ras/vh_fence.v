// Failed-node fence. A node that still owes a late SnpResp or data after a timeout runs its own
// fence clock, which counts 256-cycle ticks from when the node starts to owe and clears once
// it has owed nothing for four cycles. A node whose clock reaches its limit is fenced until
// reset, one node per cycle and lowest first, and the other units drop their holds on it.
`include "vh_widths.vh"

module vh_fence (
    input wire clk,
    input wire rst_n,

    input wire [`VH_FENCE_LIMIT_W-1:0] cfg_fence_limit,

    // Debts by node
    input wire [`VH_CORE_N-1:0] snp_fence_owed,
    input wire [`VH_CORE_N-1:0] sf_fence_owed,
    input wire [  `VH_RQ_N-1:0] dbuf_fence_owed,

    output reg [  `VH_RQ_N-1:0] fence_nodes,
    output reg                  fence_new_valid,
    output reg [`VH_NODE_W-1:0] fence_new_node,

    output reg                      fence_ev_valid,
    output wire [     `VH_EV_W-1:0] fence_ev_class,
    output wire [     `VH_PA_W-1:0] fence_ev_addr,
    output wire [   `VH_NODE_W-1:0] fence_ev_node,
    output wire [`VH_EV_INFO_W-1:0] fence_ev_info,
    output reg  [     `VH_EV_N-1:0] fence_ev_cnt
);

  `include "vh_params.vh"

  localparam TICK_W = 8;
  localparam LIMIT_W = VH_FENCE_LIMIT_W;
  localparam [VH_EV_INFO_W-1:0] FENCE_INFO = 16'h8000;
  localparam [LIMIT_W-1:0] LIMIT_ONE = {{(LIMIT_W - 1) {1'b0}}, 1'b1};

  // Prescaler
  reg [TICK_W-1:0] prescale;
  wire tick = &prescale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prescale <= {TICK_W{1'b0}};
    else prescale <= prescale + 1'b1;
  end

  // Debts by node, registered
  reg [VH_RQ_N-1:0] owes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owes <= {VH_RQ_N{1'b0}};
    else
      owes <= ({{VH_IO_N{1'b0}}, snp_fence_owed | sf_fence_owed} | dbuf_fence_owed) & ~fence_nodes;
  end

  // Fence clocks. A debt can take a cycle or two to move from one unit to another (the owed
  // cores of a back-invalidation go from its job slot to the entry's generation), so a clock
  // stops only after four cycles without a debt.
  localparam QUIET_W = 2;
  localparam [QUIET_W-1:0] QUIET_ONE = {{(QUIET_W - 1) {1'b0}}, 1'b1};

  reg [VH_RQ_N-1:0] running;
  reg [VH_RQ_N-1:0] expired;
  reg [LIMIT_W-1:0] remain[0:VH_RQ_N-1];
  reg [QUIET_W-1:0] quiet[0:VH_RQ_N-1];

  genvar n;
  generate
    for (n = 0; n < VH_RQ_N; n = n + 1) begin : g_node
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          running[n] <= 1'b0;
          expired[n] <= 1'b0;
          remain[n]  <= {LIMIT_W{1'b0}};
          quiet[n]   <= {QUIET_W{1'b0}};
        end else begin
          if (owes[n]) quiet[n] <= {QUIET_W{1'b0}};
          else if (running[n]) quiet[n] <= quiet[n] + QUIET_ONE;

          if (fence_nodes[n] || (!owes[n] && (!running[n] || &quiet[n]))) begin
            running[n] <= 1'b0;
          end else if (!running[n]) begin
            running[n] <= 1'b1;
            remain[n]  <= cfg_fence_limit;
          end else if (tick) begin
            remain[n] <= remain[n] - LIMIT_ONE;
          end

          // An expired clock waits for its turn even if the node pays meanwhile
          if (fence_nodes[n]) expired[n] <= 1'b0;
          else if (running[n] && tick && remain[n] == LIMIT_ONE) expired[n] <= 1'b1;
        end
      end
    end
  endgenerate

  // One fence per cycle, lowest node first
  wire [VH_RQ_N-1:0] pick_onehot;
  wire [VH_RQ_W-1:0] pick_idx;
  wire pick_any;

  vh_ffs #(
      .N (VH_RQ_N),
      .IW(VH_RQ_W)
  ) u_pick (
      .ffs_in(expired & ~fence_nodes),
      .ffs_onehot(pick_onehot),
      .ffs_idx(pick_idx),
      .ffs_any(pick_any)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_nodes     <= {VH_RQ_N{1'b0}};
      fence_new_valid <= 1'b0;
      fence_ev_valid  <= 1'b0;
      fence_ev_cnt    <= {VH_EV_N{1'b0}};
    end else begin
      fence_nodes <= fence_nodes | pick_onehot;
      fence_new_valid <= pick_any;
      fence_ev_valid <= pick_any;
      fence_ev_cnt    <= pick_any ? ({{(VH_EV_N - 1) {1'b0}}, 1'b1} << VH_EV_UNCONTAINED) :
          {VH_EV_N{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (pick_any) fence_new_node <= {{(VH_NODE_W - VH_RQ_W) {1'b0}}, pick_idx};
  end

  assign fence_ev_class = VH_EV_UNCONTAINED;
  assign fence_ev_addr  = {VH_PA_W{1'b0}};
  assign fence_ev_node  = fence_new_node;
  assign fence_ev_info  = FENCE_INFO;

endmodule

// Fence checks: fences are sticky and one per cycle, a fenced node owes nothing, and the limit
// never drops below its floor
`default_nettype none
module vh_fence_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] cfg_fence_limit,
    input wire [31:0] snp_fence_owed,
    input wire [31:0] sf_fence_owed,
    input wire [39:0] dbuf_fence_owed,
    input wire [39:0] fence_nodes,
    input wire        fence_new_valid,
    input wire [ 6:0] fence_new_node,
    input wire        fence_ev_valid,
    input wire [39:0] running,
    input wire [39:0] expired
);

  a_limit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_fence_limit >= 12'h040);

  a_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(fence_nodes) & ~fence_nodes) == '0);

  a_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fence_nodes & ~$past(fence_nodes)));

  a_new_named :
  assert property (@(posedge clk) disable iff (!rst_n) (fence_nodes != $past(
      fence_nodes
  )) |-> fence_new_valid && fence_nodes == ($past(
      fence_nodes
  ) | (40'd1 << fence_new_node)));

  a_new_logged :
  assert property (@(posedge clk) disable iff (!rst_n) fence_new_valid == fence_ev_valid);

  // Only a node whose clock ran out is fenced
  logic [39:0] expired_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expired_q <= '0;
    else expired_q <= expired;
  end

  a_new_expired :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_new_valid |-> ((40'd1 << fence_new_node) & expired_q) != '0);

  a_expired_running :
  assert property (@(posedge clk) disable iff (!rst_n) (expired & ~$past(
      expired
  ) & ~$past(
      running
  )) == '0);

  // Every hold on a fenced node has ended within three cycles of its fence
  logic [39:0] fenced_before;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fenced_before <= '0;
    else fenced_before <= $past(fence_nodes, 2);
  end

  a_fenced_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (({8'd0, snp_fence_owed | sf_fence_owed} | dbuf_fence_owed) & fenced_before) == '0);

endmodule

bind vh_fence vh_fence_chk u_vh_fence_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_fence_limit(cfg_fence_limit),
    .snp_fence_owed(snp_fence_owed),
    .sf_fence_owed(sf_fence_owed),
    .dbuf_fence_owed(dbuf_fence_owed),
    .fence_nodes(fence_nodes),
    .fence_new_valid(fence_new_valid),
    .fence_new_node(fence_new_node),
    .fence_ev_valid(fence_ev_valid),
    .running(running),
    .expired(expired)
);

`default_nettype wire

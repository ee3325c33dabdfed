// Tracker CAM checks: chain tails and links, and the properties of the CAM proof over every
// pair of trackers
`default_nettype none
module vh_trk_cam_chk (
    input wire clk,
    input wire rst_n,

    input wire [64*37-1:0] cam_sla_flat,
    input wire [     63:0] cam_live,
    input wire             alloc_valid,
    input wire [      5:0] alloc_idx,
    input wire [     36:0] alloc_sla,
    input wire             leave_valid,
    input wire [      5:0] leave_idx,
    input wire             alloc_match,
    input wire             alloc_wait,
    input wire [     63:0] match_vec,
    input wire [     63:0] tail_vec,
    input wire             link,
    input wire [     63:0] cam_wait,
    input wire [     63:0] cam_has_succ,
    input wire [      5:0] succ        [0:63],
    input wire             wake_valid,
    input wire [      5:0] wake_idx
);

  localparam N = 64;
  localparam SLA_W = 37;

  integer i;
  integer j;

  // Acceptance order, older[i][j] when i owned j's line as j was accepted and stayed
  reg [N-1:0] older[0:N-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) older[i] <= {N{1'b0}};
    end else if (alloc_valid) begin
      for (i = 0; i < N; i = i + 1)
      older[i][alloc_idx] <= cam_live[i] && cam_sla_flat[i*SLA_W+:SLA_W] == alloc_sla &&
          !(leave_valid && leave_idx == i);
      older[alloc_idx] <= {N{1'b0}};
    end
  end

  // Owner beside each tracker, the request's line in the CAM, wake-up order
  reg [N-1:0] peer_owner;
  reg         line_in_cam;
  reg         line_in_cam_staying;
  reg         wake_order_ok;

  always @* begin
    peer_owner = {N{1'b0}};
    line_in_cam = 1'b0;
    line_in_cam_staying = 1'b0;
    wake_order_ok = 1'b1;
    for (i = 0; i < N; i = i + 1) begin
      if (cam_live[i]) begin
        for (j = 0; j < N; j = j + 1) begin
          if (j != i && cam_live[j] && !cam_wait[j] &&
              cam_sla_flat[j*SLA_W+:SLA_W] == cam_sla_flat[i*SLA_W+:SLA_W])
            peer_owner[i] = 1'b1;
        end
        if (cam_sla_flat[i*SLA_W+:SLA_W] == alloc_sla) begin
          line_in_cam = 1'b1;
          if (!(leave_valid && leave_idx == i)) line_in_cam_staying = 1'b1;
        end
        if (wake_valid && cam_live[wake_idx] && cam_wait[i] && older[i][wake_idx] &&
            cam_sla_flat[i*SLA_W+:SLA_W] == cam_sla_flat[wake_idx*SLA_W+:SLA_W])
          wake_order_ok = 1'b0;
      end
    end
  end

  // Chain shape, the strengthening that closes the CAM induction. A link joins two trackers
  // of one line from older to younger and skips none of the line, every waiting tracker has
  // one link in, each line has one tail, and the owner is the oldest tracker of its line.
  reg links_ok;
  reg preds_ok;
  reg tails_ok;
  reg order_ok;
  reg owner_oldest;
  reg links_next;
  reg [N-1:0] link_in;
  reg [N-1:0] link_twice;

  always @* begin
    links_ok = 1'b1;
    tails_ok = 1'b1;
    order_ok = 1'b1;
    owner_oldest = 1'b1;
    links_next = 1'b1;
    link_in = {N{1'b0}};
    link_twice = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (cam_has_succ[i]) begin
        if (link_in[succ[i]]) link_twice[succ[i]] = 1'b1;
        link_in[succ[i]] = 1'b1;
        if (!(cam_live[i] && cam_live[succ[i]] && cam_wait[succ[i]] && succ[i] != i[5:0] &&
            older[i][succ[i]] &&
            cam_sla_flat[i*SLA_W+:SLA_W] == cam_sla_flat[succ[i]*SLA_W+:SLA_W]))
          links_ok = 1'b0;
      end
      if (cam_live[i]) begin
        if (older[i][i]) order_ok = 1'b0;
        for (j = 0; j < N; j = j + 1) begin
          if (j != i && cam_live[j] &&
              cam_sla_flat[j*SLA_W+:SLA_W] == cam_sla_flat[i*SLA_W+:SLA_W]) begin
            if (!cam_has_succ[i] && !cam_has_succ[j]) tails_ok = 1'b0;
            if (older[i][j] == older[j][i]) order_ok = 1'b0;
            if (!cam_wait[i] && !older[i][j]) owner_oldest = 1'b0;
            if (cam_has_succ[i] && j != succ[i] && older[j][succ[i]] && !older[j][i])
              links_next = 1'b0;
          end
        end
      end
    end
    preds_ok = ((cam_live & cam_wait) == link_in) && (link_twice == {N{1'b0}});
  end

  a_cam_links :
  assert property (@(posedge clk) disable iff (!rst_n) links_ok);

  a_cam_one_pred :
  assert property (@(posedge clk) disable iff (!rst_n) preds_ok);

  a_cam_line_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tails_ok);

  a_cam_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_cam_owner_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) owner_oldest);

  a_cam_link_next :
  assert property (@(posedge clk) disable iff (!rst_n) links_next);

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && (match_vec != 64'd0)) |-> $onehot(
      tail_vec
  ));

  a_link_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid && link) |-> (match_vec != 64'd0));

  // Twins of the CAM proof, each watched pair widened to every pair
  a_cam_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_live & ~cam_wait & peer_owner) == 64'd0);

  a_cam_waiter_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_live & cam_wait & ~peer_owner) == 64'd0);

  a_cam_match :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_match == (alloc_valid && line_in_cam));

  a_cam_wait_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_wait == (alloc_valid && line_in_cam_staying));

  a_cam_wake_waiter :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid |-> cam_live[wake_idx] && cam_wait[wake_idx]);

  a_cam_wake_order :
  assert property (@(posedge clk) disable iff (!rst_n) wake_order_ok);

  a_cam_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (cam_wait & ~cam_live) == 64'd0);

  // What the CAM proof assumes of the trackers
  a_env_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !cam_live[alloc_idx]);

  a_env_leave_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_valid |-> cam_live[leave_idx] && !cam_wait[leave_idx]);

endmodule

bind vh_trk_cam vh_trk_cam_chk u_vh_trk_cam_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cam_sla_flat(cam_sla_flat),
    .cam_live(cam_live),
    .alloc_valid(alloc_valid),
    .alloc_idx(alloc_idx),
    .alloc_sla(alloc_sla),
    .leave_valid(leave_valid),
    .leave_idx(leave_idx),
    .alloc_match(alloc_match),
    .alloc_wait(alloc_wait),
    .match_vec(match_vec),
    .tail_vec(tail_vec),
    .link(link),
    .cam_wait(cam_wait),
    .cam_has_succ(cam_has_succ),
    .succ(succ),
    .wake_valid(wake_valid),
    .wake_idx(wake_idx)
);

`default_nettype wire

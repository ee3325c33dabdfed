// Tracker address CAM and per-line wait chains.
// A new tracker compares its line with every live tracker. With a match it links behind the
// chain tail and waits, otherwise it owns the line at once. When a tracker hands its line
// on, its successor stops waiting in the next cycle.
`include "vh_widths.vh"

module vh_trk_cam (
    input wire clk,
    input wire rst_n,

    input wire [`VH_TRK_N*`VH_SLA_W-1:0] cam_sla_flat,
    input wire [`VH_TRK_N-1:0] cam_live,

    input wire                 alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire [`VH_SLA_W-1:0] alloc_sla,
    input wire                 alloc_atomic,

    input wire                 leave_valid,
    input wire [`VH_TRK_W-1:0] leave_idx,

    output wire                 alloc_match,
    output wire                 alloc_wait,
    output reg  [`VH_TRK_N-1:0] cam_wait,
    output reg  [`VH_TRK_N-1:0] cam_has_succ,
    output wire [`VH_TRK_N-1:0] cam_succ_atomic,
    output wire [`VH_TRK_W-1:0] cam_handoff_succ,
    input  wire [`VH_TRK_W-1:0] cam_handoff_idx,
    output wire                 wake_valid,
    output wire [`VH_TRK_W-1:0] wake_idx
);

  localparam N = 64;

  reg     [  5:0] succ        [0:N-1];
  reg     [N-1:0] succ_atomic;
  reg     [N-1:0] match_vec;
  reg     [N-1:0] tail_vec;
  reg     [  5:0] tail_idx;

  // Compare against every owning tracker. The owners of one line form one chain, so exactly
  // one match has no successor, and its index is an OR rather than a priority search. The
  // match stops the new-request bypass even when the chain's only tracker leaves now, which
  // keeps the leave arbiter off the bypass path. The new tracker then owns the line at once
  // and waits in the pool instead of linking.
  integer         i;
  always @* begin
    match_vec = {N{1'b0}};
    tail_vec  = {N{1'b0}};
    tail_idx  = 6'd0;
    for (i = 0; i < N; i = i + 1) begin
      match_vec[i] = cam_live[i] && (cam_sla_flat[i*37+:37] == alloc_sla);
      tail_vec[i]  = match_vec[i] && !cam_has_succ[i];
      tail_idx     = tail_idx | ({6{tail_vec[i]}} & i[5:0]);
    end
  end

  wire link = (|match_vec) && !(leave_valid && (leave_idx == tail_idx));
  assign alloc_match = alloc_valid && (|match_vec);
  assign alloc_wait = alloc_valid && link;

  assign wake_valid = leave_valid && cam_has_succ[leave_idx];
  assign wake_idx = succ[leave_idx];
  assign cam_handoff_succ = succ[cam_handoff_idx];

  // Chain links
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_wait <= {N{1'b0}};
      cam_has_succ <= {N{1'b0}};
    end else begin
      if (leave_valid) begin
        cam_has_succ[leave_idx] <= 1'b0;
        cam_wait[leave_idx] <= 1'b0;
        if (cam_has_succ[leave_idx]) cam_wait[succ[leave_idx]] <= 1'b0;
      end
      if (alloc_valid) begin
        cam_wait[alloc_idx] <= link;
        cam_has_succ[alloc_idx] <= 1'b0;
        if (link) cam_has_succ[tail_idx] <= 1'b1;
      end
    end
  end

  assign cam_succ_atomic = cam_has_succ & succ_atomic;

  always @(posedge clk) begin
    if (alloc_valid && link) begin
      succ[tail_idx] <= alloc_idx;
      succ_atomic[tail_idx] <= alloc_atomic;
    end
  end

endmodule

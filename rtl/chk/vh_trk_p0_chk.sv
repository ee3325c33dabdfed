// P0 issue checks: turn order of the pool and the wait of a tracker pass
`default_nettype none
`include "vh_widths.vh"

module vh_trk_p0_chk #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [`VH_TRK_N-1:0] ent_ready,
    input wire [`VH_TRK_N-1:0] ent_open,
    input wire [`VH_TRK_N-1:0] ent_amo_ready,
    input wire amo_done_valid,
    input wire [`VH_TRK_W-1:0] amo_done_idx,
    input wire handoff_valid,
    input wire [`VH_TRK_W-1:0] handoff_succ,
    input wire issue_valid,
    input wire [`VH_TRK_W-1:0] issue_idx,
    input wire sel_pool,
    input wire p3_valid,
    input wire [`VH_OPK_W-1:0] p3_kind,
    input wire [`VH_TRK_W-1:0] p3_idx,
    input wire p3_replay,
    input wire [`VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,
    input wire alloc_valid,
    input wire [`VH_TRK_W-1:0] byp_idx,
    input wire [`VH_SLA_W-1:0] byp_sla,
    input wire [`VH_TRK_N-1:0] ent_busy,
    input wire [4:1] lock_valid,
    input wire [SET_W-1:0] lock_p1_set,
    input wire [SET_W-1:0] lock_p2_set,
    input wire [SET_W-1:0] lock_p3_set,
    input wire [SET_W-1:0] lock_p4_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = `VH_TRK_N;

  // Trackers that issued in a cycle in which tracker x was ready, outside the interlock and
  // not issued. The record is cleared when x issues or stops being ready. Cycles in which x
  // is held by the interlock are not counted, because the pipe serves other sets then. The
  // two single-entry ports (the final pass of an atomic and the successor of a leaving
  // tracker) go ahead of the pool, so only a second pass from the pool is an error.
  reg [N-1:0] passed_by[0:N-1];
  reg [N-1:0] passed_twice;

  always @* begin : b_twice
    integer x;
    for (x = 0; x < N; x = x + 1)
    passed_twice[x] = ent_open[x] && sel_pool && (issue_idx != x[`VH_TRK_W-1:0]) &&
        passed_by[x][issue_idx];
  end

  always @(posedge clk or negedge rst_n) begin : b_passed
    integer x;
    if (!rst_n) begin
      for (x = 0; x < N; x = x + 1) passed_by[x] <= {N{1'b0}};
    end else begin
      for (x = 0; x < N; x = x + 1) begin
        if (!ent_ready[x] || (issue_valid && (issue_idx == x[`VH_TRK_W-1:0])))
          passed_by[x] <= {N{1'b0}};
        else if (ent_open[x] && issue_valid) passed_by[x][issue_idx] <= 1'b1;
      end
    end
  end

  // A ready tracker issues before the pool lets any other tracker pass it twice
  a_p0_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !(|passed_twice));

  // The registered interlock relies on a tracker set changing only in the cycle after an
  // allocation of its entry, to the allocated line
  reg [SET_W-1:0] set_seen[0:N-1];
  reg [N-1:0] set_moved;
  reg [N-1:0] busy_now;

  always @* begin : b_busy
    integer x;
    for (x = 0; x < N; x = x + 1) begin
      set_moved[x] = (ent_sla_flat[x*`VH_SLA_W+:SET_W] != set_seen[x]);
      busy_now[x] = (lock_valid[1] && (lock_p1_set == ent_sla_flat[x*`VH_SLA_W+:SET_W])) ||
          (lock_valid[2] && (lock_p2_set == ent_sla_flat[x*`VH_SLA_W+:SET_W])) ||
          (lock_valid[3] && (lock_p3_set == ent_sla_flat[x*`VH_SLA_W+:SET_W])) ||
          (lock_valid[4] && (lock_p4_set == ent_sla_flat[x*`VH_SLA_W+:SET_W]));
    end
  end

  always @(posedge clk) begin : b_seen
    integer x;
    for (x = 0; x < N; x = x + 1)
    set_seen[x] <= (alloc_valid && (byp_idx == x[`VH_TRK_W-1:0])) ? byp_sla[SET_W-1:0] :
        ent_sla_flat[x*`VH_SLA_W+:SET_W];
  end

  reg out_of_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  a_p0_set_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_of_reset && (|set_moved)));

  a_p0_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ent_busy == busy_now);

  // Completion bound of the interface specification: a pass waits at most 734 cycles in P0
  localparam [15:0] P0_WAIT_MAX = 16'd734;

  // A pass asks from the first cycle it is ready in the pool, or from the cycle its atomic
  // result or its hand-over reaches its own port, until the cycle it issues. The wait is the
  // issue cycle less the first cycle, so a pass that issues at once waits 0 cycles.
  reg [N-1:0] asking;
  reg [N-1:0] issued;
  reg [15:0] waited[0:N-1];
  reg over_wait;

  always @* begin : b_asking
    integer x;
    over_wait = 1'b0;
    for (x = 0; x < N; x = x + 1) begin
      issued[x] = issue_valid && (issue_idx == x[`VH_TRK_W-1:0]);
      asking[x] = ent_ready[x] ||
          (amo_done_valid && (amo_done_idx == x[`VH_TRK_W-1:0]) && ent_amo_ready[x]) ||
          (handoff_valid && (handoff_succ == x[`VH_TRK_W-1:0]));
      if (asking[x] && (waited[x] > P0_WAIT_MAX)) over_wait = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_waited
    integer x;
    if (!rst_n) begin
      for (x = 0; x < N; x = x + 1) waited[x] <= 16'd0;
    end else begin
      for (x = 0; x < N; x = x + 1)
      if (!asking[x] || issued[x]) waited[x] <= 16'd0;
      else if (waited[x] != 16'hffff) waited[x] <= waited[x] + 16'd1;
    end
  end

  a_p0_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !over_wait);

  // Replays in a row of one tracker pass. The specification gives them no count, because a
  // pass replays until its resource is free, so the longest run is only kept as a figure.
  // A replayed tracker cannot free before a pass of it passes P3 without a replay, so the
  // run ends there.
  reg [15:0] replays[0:N-1];
  wire p3_req = p3_valid && (p3_kind == VH_OPK_REQ);

  always @(posedge clk or negedge rst_n) begin : b_replays
    integer x;
    if (!rst_n) begin
      for (x = 0; x < N; x = x + 1) replays[x] <= 16'd0;
    end else if (p3_req) begin
      if (!p3_replay) replays[p3_idx] <= 16'd0;
      else if (replays[p3_idx] != 16'hffff) replays[p3_idx] <= replays[p3_idx] + 16'd1;
    end
  end

  // Longest P0 wait and replay run, printed at the end of a simulation. Cycles are counted
  // from the first clock edge, reset or not, as the reference monitor counts them.
  longint now;
  reg [15:0] wait_longest;
  reg [`VH_TRK_W-1:0] wait_longest_idx;
  longint wait_longest_at;
  reg [15:0] replay_longest;
  reg [`VH_TRK_W-1:0] replay_longest_idx;
  longint replay_longest_at;
  reg seen_issue;

  initial begin
    now = 0;
    wait_longest = 16'd0;
    wait_longest_idx = '0;
    wait_longest_at = 0;
    replay_longest = 16'd0;
    replay_longest_idx = '0;
    replay_longest_at = 0;
    seen_issue = 1'b0;
  end

  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n && issue_valid) begin
      seen_issue <= 1'b1;
      if (waited[issue_idx] > wait_longest) begin
        wait_longest <= waited[issue_idx];
        wait_longest_idx <= issue_idx;
        wait_longest_at <= now + 1;
      end
    end
    if (rst_n && p3_req && p3_replay && (replays[p3_idx] + 16'd1 > replay_longest)) begin
      replay_longest <= replays[p3_idx] + 16'd1;
      replay_longest_idx <= p3_idx;
      replay_longest_at <= now + 1;
    end
  end

  final begin
    if (seen_issue) begin
      $display("BOUND longest P0 wait %0d cycles against a bound of %0d (tracker %0d, cycle %0d)",
               wait_longest, P0_WAIT_MAX, wait_longest_idx, wait_longest_at);
      $display("BOUND longest replay run %0d passes (tracker %0d, cycle %0d)", replay_longest,
               replay_longest_idx, replay_longest_at);
    end
  end

endmodule

bind vh_trk_p0 vh_trk_p0_chk #(.SET_W(SET_W)) u_chk (.*);

`default_nettype wire

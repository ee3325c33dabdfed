// P0 issue checks: a tracker waiting in P0 loses its turn to each other tracker at most once
`default_nettype none
`include "vh_widths.vh"

module vh_trk_p0_chk (
    input wire clk,
    input wire rst_n,
    input wire [`VH_TRK_N-1:0] ent_ready,
    input wire [`VH_TRK_N-1:0] ent_open,
    input wire issue_valid,
    input wire [`VH_TRK_W-1:0] issue_idx,
    input wire sel_pool
);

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

endmodule

bind vh_trk_p0 vh_trk_p0_chk u_chk (.*);

`default_nettype wire

// A B-error restore pass that was replayed waits outside the pipeline. Requests of its line
// replay behind it, or a read could be granted the line from memory just before the LLC
// takes it dirty. One register is enough, because P0 takes no other restore pass until
// this one has passed P3 without a replay.
`include "vh_widths.vh"

module vh_trk_restore (
    input wire clk,
    input wire rst_n,

    // Ops in P2 and P3
    input wire                 p2_valid,
    input wire [`VH_OPK_W-1:0] p2_kind,
    input wire [`VH_SLA_W-1:0] p2_sla,
    input wire                 p3_valid,
    input wire [`VH_OPK_W-1:0] p3_kind,
    input wire [`VH_SLA_W-1:0] p3_sla,
    input wire                 dec_p3_replay,

    output reg trk_p3_restore_wait
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg                 restore_held;
  reg [`VH_SLA_W-1:0] restore_sla;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_held <= 1'b0;
      trk_p3_restore_wait <= 1'b0;
    end else begin
      if (p3_valid && (p3_kind == VH_OPK_BERR)) restore_held <= dec_p3_replay;
      trk_p3_restore_wait <= restore_held && p2_valid && (p2_kind == VH_OPK_REQ) &&
          (p2_sla == restore_sla);
    end
  end

  always @(posedge clk) begin
    if (p3_valid && (p3_kind == VH_OPK_BERR)) restore_sla <= p3_sla;
  end

endmodule

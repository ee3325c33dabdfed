// Pool arbiter and issue outputs of the P0 issue stage. The open tracker that passed P0
// longest ago wins the pool. One bit per pair of trackers records which of the two passed
// last, so a grant bit is an AND-OR over the open trackers. The module also repeats the
// choice of vh_trk_p0 for the grant outputs, from the go terms of every source.
`include "vh_widths.vh"

module vh_trk_p0_choice (
    input wire [                `VH_TRK_N-1:0] ent_open,
    input wire [`VH_TRK_N*(`VH_TRK_N-1)/2-1:0] pair_low_last,

    // go terms of the other sources
    input wire                 dir_init_done,
    input wire                 bia_go,
    input wire                 berr_go,
    input wire                 sf_go,
    input wire                 mem_go,
    input wire                 scrub_go,
    input wire                 scrub_urgent,
    input wire                 amo_go,
    input wire                 succ_go,
    input wire                 byp_go,
    input wire [`VH_TRK_W-1:0] amo_done_idx,
    input wire [`VH_TRK_W-1:0] handoff_succ,

    output reg  [`VH_TRK_N-1:0] pool_gnt,
    output reg  [`VH_TRK_W-1:0] pool_idx,
    output wire                 issue_valid,
    output wire [`VH_TRK_W-1:0] issue_idx,
    output wire                 byp_take,
    output wire                 trk_sf_p0_gnt,
    output wire                 trk_mem_p0_gnt,
    output wire                 trk_ras_p0_gnt
);

  localparam N = `VH_TRK_N;

  // Pool arbiter
  reg [N-1:0] older_open;
  integer a;
  integer b;
  integer pair;
  always @* begin
    for (a = 0; a < N; a = a + 1) older_open[a] = 1'b0;
    pair = 0;
    for (a = 0; a < N; a = a + 1) begin
      for (b = a + 1; b < N; b = b + 1) begin
        if (pair_low_last[pair]) older_open[a] = older_open[a] | ent_open[b];
        else older_open[b] = older_open[b] | ent_open[a];
        pair = pair + 1;
      end
    end
    for (a = 0; a < N; a = a + 1) pool_gnt[a] = ent_open[a] && !older_open[a];
  end

  integer k;
  always @* begin
    pool_idx = {`VH_TRK_W{1'b0}};
    for (k = 0; k < N; k = k + 1) pool_idx = pool_idx | ({`VH_TRK_W{pool_gnt[k]}} & k[5:0]);
  end

  wire pool_any = |ent_open;

  // Choice, highest first
  wire side_any = bia_go || berr_go;
  wire side_req = side_any || sf_go || mem_go;
  wire tracker_turn = dir_init_done && !side_req && !scrub_urgent;
  wire tracker_any = amo_go || succ_go || pool_any;
  wire port_sel = tracker_turn && (amo_go || succ_go);
  wire [5:0] port_idx = amo_go ? amo_done_idx : handoff_succ;

  assign issue_valid = tracker_turn && tracker_any;
  assign issue_idx = ({6{port_sel}} & port_idx) | ({6{!port_sel}} & pool_idx);
  assign byp_take = tracker_turn && !tracker_any && byp_go;
  assign trk_sf_p0_gnt = dir_init_done && !side_any && sf_go;
  assign trk_mem_p0_gnt = dir_init_done && !side_any && !sf_go && mem_go;
  assign trk_ras_p0_gnt = (dir_init_done && !side_req && scrub_urgent) ||
      (tracker_turn && !tracker_any && !byp_go && scrub_go);

endmodule

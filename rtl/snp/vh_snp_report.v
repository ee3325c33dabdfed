// Snoop job reports: one round-robin pick per cycle among the finished tracker jobs and one
// among the finished back-invalidation jobs. The pick goes back to the job table, which frees
// the slot and returns its fields, and the report is registered from those fields. A job whose
// fenced owner was answered for is also logged.
`include "vh_widths.vh"

module vh_snp_report (
    input wire clk,
    input wire rst_n,

    // Job table
    input  wire [`VH_TRK_N+`VH_BI_N-1:0] slot_done,
    output wire [`VH_TRK_N+`VH_BI_N-1:0] slot_report,
    input  wire [        `VH_CORE_N-1:0] trk_report_unanswered,
    input  wire [        `VH_CORE_N-1:0] trk_report_sent,
    input  wire [        `VH_CORE_W-1:0] trk_report_owner,
    input  wire                          trk_report_owner_valid,
    input  wire                          trk_report_owner_dirty,
    input  wire                          trk_report_fwd,
    input  wire                          trk_report_dhome,
    input  wire                          trk_report_pdirty,
    input  wire [        `VH_CORE_N-1:0] bi_report_unanswered,
    input  wire [        `VH_CORE_N-1:0] bi_report_late,
    input  wire [        `VH_CORE_N-1:0] bi_report_sent,
    input  wire                          bi_report_dhome,
    input  wire                          bi_report_pdirty,
    input  wire                          trk_report_lost,
    input  wire                          bi_report_lost,
    input  wire [`VH_TRK_N+`VH_BI_N-1:0] slot_lost,
    input  wire [        `VH_CORE_W-1:0] trk_report_sf_owner,
    input  wire [        `VH_CORE_W-1:0] bi_report_sf_owner,

    // Tracker completion
    output reg                  snp_trk_done_valid,
    output reg [ `VH_TRK_W-1:0] snp_trk_done_trk,
    output reg [`VH_CORE_N-1:0] snp_trk_done_keep_vec,
    output reg                  snp_trk_done_owner_valid,
    output reg [`VH_CORE_W-1:0] snp_trk_done_owner,
    output reg                  snp_trk_done_owner_dirty,
    output reg                  snp_trk_done_fwd,
    output reg                  snp_trk_done_dhome,
    output reg                  snp_trk_done_pdirty,
    output reg [`VH_CORE_N-1:0] snp_trk_done_unanswered,
    output reg                  snp_trk_done_lost,

    // Back-invalidation completion
    output reg                  snp_sf_done_valid,
    output reg [  `VH_BI_W-1:0] snp_sf_done_bi,
    output reg                  snp_sf_done_dhome,
    output reg                  snp_sf_done_pdirty,
    output reg [`VH_CORE_N-1:0] snp_sf_done_unanswered,
    output reg [`VH_CORE_N-1:0] snp_sf_done_owed,

    // Fenced owner events
    output reg                     report_ev_valid,
    output reg [   `VH_NODE_W-1:0] report_ev_node,
    output reg [`VH_EV_INFO_W-1:0] report_ev_info
);

  `include "vh_params.vh"

  localparam SLOT_N = VH_TRK_N + VH_BI_N;

  // Completion pick
  wire trk_report_any;
  wire [VH_TRK_N-1:0] trk_report_onehot;
  wire [VH_TRK_W-1:0] trk_report_idx;
  wire bi_report_any;
  wire [VH_BI_N-1:0] bi_report_onehot;
  wire [VH_BI_W-1:0] bi_report_idx;
  assign slot_report = {
    bi_report_onehot & {VH_BI_N{bi_report_any}}, trk_report_onehot & {VH_TRK_N{trk_report_any}}
  };

  vh_rr_arb #(
      .N (VH_TRK_N),
      .IW(VH_TRK_W)
  ) u_trk_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (slot_done[VH_TRK_N-1:0]),
      .arb_take   (trk_report_any),
      .arb_gnt    (trk_report_onehot),
      .arb_gnt_idx(trk_report_idx),
      .arb_any    (trk_report_any)
  );

  // One fenced-owner event per cycle, so a back-invalidation with a fenced owner waits while a
  // tracker report of the same kind goes out
  wire trk_pick_lost = trk_report_any && |(trk_report_onehot & slot_lost[VH_TRK_N-1:0]);
  wire [VH_BI_N-1:0] bi_report_req = slot_done[SLOT_N-1:VH_TRK_N] &
      ~(slot_lost[SLOT_N-1:VH_TRK_N] & {VH_BI_N{trk_pick_lost}});

  vh_rr_arb #(
      .N (VH_BI_N),
      .IW(VH_BI_W)
  ) u_bi_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (bi_report_req),
      .arb_take   (bi_report_any),
      .arb_gnt    (bi_report_onehot),
      .arb_gnt_idx(bi_report_idx),
      .arb_any    (bi_report_any)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_done_valid <= 1'b0;
      snp_sf_done_valid  <= 1'b0;
    end else begin
      snp_trk_done_valid <= trk_report_any;
      snp_sf_done_valid  <= bi_report_any;
    end
  end

  always @(posedge clk) begin
    if (trk_report_any) begin
      snp_trk_done_trk         <= trk_report_idx;
      snp_trk_done_keep_vec    <= trk_report_unanswered | trk_report_sent;
      snp_trk_done_owner_valid <= trk_report_owner_valid;
      snp_trk_done_owner       <= trk_report_owner;
      snp_trk_done_owner_dirty <= trk_report_owner_dirty;
      snp_trk_done_fwd         <= trk_report_fwd;
      snp_trk_done_dhome       <= trk_report_dhome || trk_report_lost;
      snp_trk_done_pdirty      <= trk_report_pdirty;
      snp_trk_done_unanswered  <= trk_report_unanswered;
      snp_trk_done_lost        <= trk_report_lost;
    end
    // A fenced owner counts as having promised its data home. A core heard late goes back
    // into the SF like a silent one, but it owes nothing.
    if (bi_report_any) begin
      snp_sf_done_bi         <= bi_report_idx;
      snp_sf_done_dhome      <= bi_report_dhome || bi_report_lost;
      snp_sf_done_pdirty     <= bi_report_pdirty;
      snp_sf_done_unanswered <= bi_report_unanswered | bi_report_late;
      snp_sf_done_owed       <= bi_report_unanswered & bi_report_sent;
    end
  end

  // Fenced owner events
  wire trk_ev = trk_report_any && trk_report_lost;
  wire bi_ev = bi_report_any && bi_report_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) report_ev_valid <= 1'b0;
    else report_ev_valid <= trk_ev || bi_ev;
  end

  always @(posedge clk) begin
    if (trk_ev) begin
      report_ev_node <= {{(VH_NODE_W - VH_CORE_W) {1'b0}}, trk_report_sf_owner};
      report_ev_info <= {7'd0, 1'b0, 2'd0, trk_report_idx};
    end else if (bi_ev) begin
      report_ev_node <= {{(VH_NODE_W - VH_CORE_W) {1'b0}}, bi_report_sf_owner};
      report_ev_info <= {7'd0, 1'b1, 5'd0, bi_report_idx};
    end
  end

endmodule

// Return of freed trackers to the arbiter. A tracker whose wait timed out may still get late
// SnpResps or data beats with its old HTID, and its generation comes round again after four
// frees, so we hold it back from allocation until every node that owes it has paid or been
// fenced. Held trackers go back one per cycle ahead of the ones freeing now, and a free that
// meets a return joins the held set for a cycle.
`include "vh_widths.vh"

module vh_trk_hold (
    input wire clk,
    input wire rst_n,

    input wire                 release_valid,
    input wire [`VH_TRK_W-1:0] release_idx,
    input wire [`VH_TRK_N-1:0] trk_owed,

    output reg                 trk_arb_free_valid,
    output reg [`VH_TRK_W-1:0] trk_arb_free_idx
);

  `include "vh_params.vh"

  reg [VH_TRK_N-1:0] held;

  wire [VH_TRK_N-1:0] release_onehot = {{(VH_TRK_N - 1) {1'b0}}, release_valid} << release_idx;
  wire release_owed = |(release_onehot & trk_owed);

  // Held trackers that nobody owes any more
  wire [VH_TRK_N-1:0] ready = held & ~trk_owed;
  wire [VH_TRK_N-1:0] return_onehot;
  wire [VH_TRK_W-1:0] return_idx;
  wire return_any;

  vh_rr_arb #(
      .N (VH_TRK_N),
      .IW(VH_TRK_W)
  ) u_return_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (ready),
      .arb_take   (return_any),
      .arb_gnt    (return_onehot),
      .arb_gnt_idx(return_idx),
      .arb_any    (return_any)
  );

  wire pass = release_valid && !release_owed && !return_any;
  wire [VH_TRK_N-1:0] hold_set = (release_valid && !pass) ? release_onehot : {VH_TRK_N{1'b0}};
  wire [VH_TRK_N-1:0] hold_clr = return_any ? return_onehot : {VH_TRK_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {VH_TRK_N{1'b0}};
      trk_arb_free_valid <= 1'b0;
    end else begin
      held <= (held & ~hold_clr) | hold_set;
      trk_arb_free_valid <= pass || return_any;
    end
  end

  always @(posedge clk) begin
    if (return_any) trk_arb_free_idx <= return_idx;
    else trk_arb_free_idx <= release_idx;
  end

endmodule

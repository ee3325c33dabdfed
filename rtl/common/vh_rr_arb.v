// Round-robin arbiter; the pointer moves past the winner when the grant is taken
module vh_rr_arb #(
    parameter N  = 4,
    parameter IW = (N > 1) ? $clog2(N) : 1
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [ N-1:0] arb_req,
    input  wire          arb_take,
    output wire [ N-1:0] arb_gnt,
    output reg  [IW-1:0] arb_gnt_idx,
    output wire          arb_any
);

  reg  [N-1:0] arb_mask;
  wire [N-1:0] arb_req_hi = arb_req & arb_mask;
  wire [N-1:0] arb_pick_src = (|arb_req_hi) ? arb_req_hi : arb_req;
  wire [N-1:0] arb_onehot = arb_pick_src & ~(arb_pick_src - 1'b1);

  assign arb_gnt = arb_onehot;
  assign arb_any = |arb_req;

  integer k;
  always @* begin
    arb_gnt_idx = {IW{1'b0}};
    for (k = 0; k < N; k = k + 1) if (arb_onehot[k]) arb_gnt_idx = k[IW-1:0];
  end

  // Mask keeps requesters above the last winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_mask <= {N{1'b1}};
    else if (arb_take && arb_any) arb_mask <= ~((arb_onehot << 1) - 1'b1);
  end

endmodule

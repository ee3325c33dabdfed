// Round-robin arbiter checks: one grant to a requester, and a bounded wait
`default_nettype none
module vh_rr_arb_chk #(
    parameter N  = 4,
    parameter IW = 2
) (
    input wire          clk,
    input wire          rst_n,
    input wire [ N-1:0] arb_req,
    input wire          arb_take,
    input wire [ N-1:0] arb_gnt,
    input wire [IW-1:0] arb_gnt_idx,
    input wire          arb_any
);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_gnt));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & ~arb_req) == '0);

  a_any_granted :
  assert property (@(posedge clk) disable iff (!rst_n) arb_any == (arb_gnt != '0));

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) arb_any |-> arb_gnt[arb_gnt_idx]);

  // Grants taken by others while a requester keeps asking
  genvar r;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_wait
      int unsigned passed;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) passed <= 0;
        else if (!arb_req[r] || (arb_take && arb_gnt[r])) passed <= 0;
        else if (arb_take && arb_any) passed <= passed + 1;
      end

      a_bounded_wait :
      assert property (@(posedge clk) disable iff (!rst_n) passed <= N - 1);
    end
  endgenerate

endmodule

bind vh_rr_arb vh_rr_arb_chk #(
    .N (N),
    .IW(IW)
) u_vh_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_req(arb_req),
    .arb_take(arb_take),
    .arb_gnt(arb_gnt),
    .arb_gnt_idx(arb_gnt_idx),
    .arb_any(arb_any)
);

`default_nettype wire

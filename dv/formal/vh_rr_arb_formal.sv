// Round-robin arbiter: one grant among requesters, and a requester that keeps asking
// is passed over by at most N - 1 taken grants
module vh_rr_arb_formal #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] arb_req,
    input wire         arb_take
);

  localparam IW = (N > 1) ? $clog2(N) : 1;
  localparam CNT_W = IW + 1;

  wire [ N-1:0] arb_gnt;
  wire [IW-1:0] arb_gnt_idx;
  wire          arb_any;

  vh_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(arb_req),
      .arb_take(arb_take),
      .arb_gnt(arb_gnt),
      .arb_gnt_idx(arb_gnt_idx),
      .arb_any(arb_any)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Watched requester, any of them: a register without reset keeps its first value
  reg [IW-1:0] watch;
  always @(posedge clk) watch <= watch;
  always @* assume (watch < N);

  // Grants taken by others while the watched requester kept asking
  reg [CNT_W-1:0] passed;
  wire watch_req = arb_req[watch];
  wire other_taken = arb_take && arb_any && !arb_gnt[watch];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed <= {CNT_W{1'b0}};
    else if (!watch_req || (arb_take && arb_gnt[watch])) passed <= {CNT_W{1'b0}};
    else if (other_taken) passed <= passed + 1'b1;
  end

  // Requesters still ahead of the watched one in the current round
  reg [CNT_W-1:0] ahead;
  integer k;
  always @* begin
    ahead = {CNT_W{1'b0}};
    for (k = 0; k < N; k = k + 1)
    if (u_dut.arb_mask[watch] ? (k < watch && u_dut.arb_mask[k]) : (u_dut.arb_mask[k] || k < watch))
      ahead = ahead + 1'b1;
  end

  // Masks the arbiter can reach: every requester above some point
  reg mask_ok;
  always @* begin
    mask_ok = 1'b1;
    for (k = 1; k < N; k = k + 1) if (u_dut.arb_mask[k-1] && !u_dut.arb_mask[k]) mask_ok = 1'b0;
  end

  reg onehot_ok;
  always @* begin
    onehot_ok = 1'b1;
    for (k = 0; k < N; k = k + 1) begin
      if (arb_gnt[k] && !arb_req[k]) onehot_ok = 1'b0;
      if (arb_gnt[k] && arb_gnt_idx != k) onehot_ok = 1'b0;
    end
    if (((arb_gnt - 1'b1) & arb_gnt) != {N{1'b0}}) onehot_ok = 1'b0;
    if (arb_any != (arb_gnt != {N{1'b0}})) onehot_ok = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_rr_one_grant : assert (onehot_ok);
      a_rr_bound : assert (passed <= N - 1);
      a_rr_mask : assert (mask_ok);
      a_rr_ahead : assert (!watch_req || passed + ahead <= N - 1);
    end
  end

endmodule

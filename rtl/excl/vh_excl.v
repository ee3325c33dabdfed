// Exclusive monitors, one per requester, each a valid bit and a slice-local line address.
// The query for the op in P1 is answered in P3, and in both P2 and P3 we fold in the P4
// write of that cycle, so the answer sees every op ahead of it in the pipeline. At P4 a
// clear drops every monitor that holds the op's line before a set loads one monitor.
`include "vh_widths.vh"

module vh_excl (
    input wire clk,
    input wire rst_n,

    input wire                  dir_p1_valid,
    input wire [ `VH_SLA_W-1:0] dir_p1_sla,
    input wire [`VH_NODE_W-1:0] dir_p1_src,

    input wire                 dir_p4_valid,
    input wire [`VH_SLA_W-1:0] dir_p4_sla,
    input wire                 dir_p4_excl_set_valid,
    input wire [ `VH_RQ_W-1:0] dir_p4_excl_set_rq,
    input wire                 dir_p4_excl_clr_valid,

    output wire excl_p3_ok
);

  `include "vh_params.vh"

  reg  [         VH_RQ_N-1:0] monitor_valid;
  reg  [VH_RQ_N*VH_SLA_W-1:0] monitor_sla;

  wire                        p4_set = dir_p4_valid && dir_p4_excl_set_valid;
  wire                        p4_clear = dir_p4_valid && dir_p4_excl_clr_valid;
  wire [         VH_RQ_N-1:0] p4_set_onehot;
  wire [         VH_RQ_N-1:0] p4_match;

  // Requesters 40 to 63 have no monitor, so their bits of the decode are dropped
  localparam RQ_SPACE = 1 << VH_RQ_W;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RQ_SPACE-1:0] p4_set_decode = {{(RQ_SPACE - 1) {1'b0}}, p4_set} << dir_p4_excl_set_rq;
  /* verilator lint_on UNUSEDSIGNAL */
  assign p4_set_onehot = p4_set_decode[VH_RQ_N-1:0];

  // Monitor update
  genvar m;
  generate
    for (m = 0; m < VH_RQ_N; m = m + 1) begin : g_mon
      assign p4_match[m] = monitor_sla[m*VH_SLA_W+:VH_SLA_W] == dir_p4_sla;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) monitor_valid[m] <= 1'b0;
        else if (p4_set_onehot[m]) monitor_valid[m] <= 1'b1;
        else if (p4_clear && p4_match[m]) monitor_valid[m] <= 1'b0;
      end

      always @(posedge clk) begin
        if (p4_set_onehot[m]) monitor_sla[m*VH_SLA_W+:VH_SLA_W] <= dir_p4_sla;
      end
    end
  endgenerate

  // P1 to P2
  reg                p2_valid;
  reg                p2_src_ok;
  reg [ VH_RQ_W-1:0] p2_rq;
  reg [VH_SLA_W-1:0] p2_sla;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p2_valid <= 1'b0;
    else p2_valid <= dir_p1_valid;
  end

  always @(posedge clk) begin
    if (dir_p1_valid) begin
      p2_src_ok <= dir_p1_src < VH_RQ_N;
      p2_rq     <= dir_p1_src[VH_RQ_W-1:0];
      p2_sla    <= dir_p1_sla;
    end
  end

  // P2 lookup, with this cycle's P4 write applied
  wire                p2_monitor_valid = monitor_valid[p2_rq];
  wire [VH_SLA_W-1:0] p2_monitor_sla = monitor_sla[p2_rq*VH_SLA_W+:VH_SLA_W];
  wire                p2_set_own = p4_set && dir_p4_excl_set_rq == p2_rq;
  wire                p2_clear_own = p4_clear && p2_monitor_sla == dir_p4_sla;
  wire                p2_next_valid = p2_set_own || (p2_monitor_valid && !p2_clear_own);
  wire [VH_SLA_W-1:0] p2_next_sla = p2_set_own ? dir_p4_sla : p2_monitor_sla;
  wire                p2_ok = p2_src_ok && p2_next_valid && p2_next_sla == p2_sla;

  // P2 to P3
  reg                 p3_ok;
  reg  [ VH_RQ_W-1:0] p3_rq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p3_ok <= 1'b0;
    else p3_ok <= p2_valid && p2_ok;
  end

  always @(posedge clk) begin
    if (p2_valid) p3_rq <= p2_rq;
  end

  // The op in P4 now is a different set, so only a set of this requester's monitor can
  // change the answer. A clear of another line leaves it alone.
  assign excl_p3_ok = p3_ok && !(p4_set && dir_p4_excl_set_rq == p3_rq);

endmodule

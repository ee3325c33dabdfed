// Request address of every tracker, written once at allocation
`include "vh_widths.vh"

module vh_trk_address (
    input wire clk,

    // allocation
    input wire                 alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire [ `VH_PA_W-1:0] alloc_addr,

    // line and offset of every entry
    output wire [`VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,
    output wire [`VH_TRK_N*`VH_OFFSET_W-1:0] ent_offset_flat,

    // entry whose timeout is sent
    input  wire [`VH_TRK_W-1:0] timeout_pick,
    output wire [ `VH_PA_W-1:0] timeout_address,

    // view of one entry for the op in P2
    input  wire [`VH_TRK_W-1:0] view_idx,
    output wire [ `VH_PA_W-1:0] ent_p2_address,

    // entry of a fenced-owner record
    input  wire [ `VH_TRK_W-1:0] owner_event_pick,
    output wire [`VH_LINE_W-1:0] owner_event_line
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = VH_TRK_N;

  reg [`VH_PA_W-1:0] e_addr[0:N-1];

  always @(posedge clk) begin
    if (alloc_valid) e_addr[alloc_idx] <= alloc_addr;
  end

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_flat
      assign ent_sla_flat[gi*`VH_SLA_W+:`VH_SLA_W] = e_addr[gi][`VH_PA_W-1:VH_SLA_LSB];
      assign ent_offset_flat[gi*`VH_OFFSET_W+:`VH_OFFSET_W] = e_addr[gi][`VH_OFFSET_W-1:0];
    end
  endgenerate

  assign timeout_address  = e_addr[timeout_pick];
  assign ent_p2_address   = e_addr[view_idx];
  assign owner_event_line = e_addr[owner_event_pick][`VH_PA_W-1:VH_LINE_LSB];

endmodule

// Requester, opcode and size of every tracker, written once at allocation
`include "vh_widths.vh"

module vh_trk_request (
    input wire clk,

    // allocation
    input wire alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire [`VH_REQ_OPC_W-1:0] alloc_opc,
    input wire [`VH_NODE_W-1:0] alloc_src,
    input wire [`VH_TXN_W-1:0] alloc_txnid,
    input wire [`VH_REQ_SIZE_W-1:0] alloc_size,

    // fields of every entry
    output wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,
    output wire [`VH_TRK_N*`VH_TXN_W-1:0] ent_txnid_flat,
    output wire [`VH_TRK_N*`VH_REQ_OPC_W-1:0] ent_opc_flat,
    output wire [`VH_TRK_N*`VH_REQ_SIZE_W-1:0] ent_size_flat,

    // entry whose timeout is sent
    input  wire [ `VH_TRK_W-1:0] timeout_pick,
    output wire [`VH_NODE_W-1:0] timeout_node,

    // view of one entry for the op in P2
    input  wire [    `VH_TRK_W-1:0] view_idx,
    output wire [`VH_REQ_OPC_W-1:0] ent_p2_opcode,
    output wire [   `VH_NODE_W-1:0] ent_p2_source,
    output wire [    `VH_TXN_W-1:0] ent_p2_txnid
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = VH_TRK_N;

  reg [`VH_REQ_OPC_W-1:0] e_opc[0:N-1];
  reg [`VH_NODE_W-1:0] e_src[0:N-1];
  reg [`VH_TXN_W-1:0] e_txnid[0:N-1];
  reg [`VH_REQ_SIZE_W-1:0] e_size[0:N-1];

  always @(posedge clk) begin
    if (alloc_valid) begin
      e_opc[alloc_idx]   <= alloc_opc;
      e_src[alloc_idx]   <= alloc_src;
      e_txnid[alloc_idx] <= alloc_txnid;
      e_size[alloc_idx]  <= alloc_size;
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_flat
      assign ent_src_flat[gi*`VH_NODE_W+:`VH_NODE_W] = e_src[gi];
      assign ent_txnid_flat[gi*`VH_TXN_W+:`VH_TXN_W] = e_txnid[gi];
      assign ent_opc_flat[gi*`VH_REQ_OPC_W+:`VH_REQ_OPC_W] = e_opc[gi];
      assign ent_size_flat[gi*`VH_REQ_SIZE_W+:`VH_REQ_SIZE_W] = e_size[gi];
    end
  endgenerate

  assign timeout_node  = e_src[timeout_pick];

  // View for the op in P2
  assign ent_p2_opcode = e_opc[view_idx];
  assign ent_p2_source = e_src[view_idx];
  assign ent_p2_txnid  = e_txnid[view_idx];

endmodule

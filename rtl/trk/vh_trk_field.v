// Tracker field store.
// We keep each entry's request fields, written once at allocation, and the results its
// passes leave for later ones: the marks and snoop target of the decision and what the
// snoops answered. The entry in P2 is read out for the decision, and the fields the sends
// need are laid out flat for every entry.
`include "vh_widths.vh"

module vh_trk_field (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire [`VH_REQ_OPC_W-1:0] alloc_opc,
    input wire [`VH_NODE_W-1:0] alloc_src,
    input wire [`VH_TXN_W-1:0] alloc_txnid,
    input wire [`VH_REQ_SIZE_W-1:0] alloc_size,
    input wire [`VH_PA_W-1:0] alloc_addr,
    input wire [`VH_TRK_N-1:0] ent_live,

    // decision for the request op in P3
    input wire upd_valid,
    input wire [`VH_TRK_W-1:0] upd_idx,
    input wire upd_replay,
    input wire dec_p3_mark_forward,
    input wire dec_p3_mark_read_unique,
    input wire [`VH_CORE_W-1:0] dec_p3_snoop_target,

    // snoop results
    input wire [`VH_TRK_N-1:0] ent_wait_snoop,
    input wire snp_trk_done_valid,
    input wire [`VH_TRK_W-1:0] snp_trk_done_trk,
    input wire [`VH_CORE_N-1:0] snp_trk_done_keep_vec,
    input wire snp_trk_done_owner_valid,
    input wire [`VH_CORE_W-1:0] snp_trk_done_owner,
    input wire snp_trk_done_owner_dirty,
    input wire snp_trk_done_fwd,
    input wire snp_trk_done_dhome,
    input wire snp_trk_done_pdirty,

    // fields of every entry
    output wire [`VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,
    output wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,
    output wire [`VH_TRK_N*`VH_TXN_W-1:0] ent_txnid_flat,
    output wire [`VH_TRK_N*`VH_REQ_OPC_W-1:0] ent_opc_flat,
    output wire [`VH_TRK_N*`VH_REQ_SIZE_W-1:0] ent_size_flat,
    output wire [`VH_TRK_N*`VH_OFFSET_W-1:0] ent_offset_flat,

    // entry whose timeout is sent
    input  wire                  timeout_valid,
    input  wire [ `VH_TRK_W-1:0] timeout_pick,
    output wire [  `VH_PA_W-1:0] timeout_address,
    output wire [`VH_NODE_W-1:0] timeout_node,

    // view of one entry for the op in P2
    input wire [`VH_TRK_W-1:0] view_idx,
    output wire [`VH_REQ_OPC_W-1:0] ent_p2_opcode,
    output wire [`VH_NODE_W-1:0] ent_p2_source,
    output wire [`VH_TXN_W-1:0] ent_p2_txnid,
    output wire [`VH_PA_W-1:0] ent_p2_address,
    output wire ent_p2_mark_forward,
    output wire ent_p2_mark_read_unique,
    output wire [`VH_CORE_W-1:0] ent_p2_snoop_target,
    output wire [`VH_CORE_N-1:0] ent_p2_keep_sharers,
    output wire ent_p2_owner_valid,
    output wire [`VH_CORE_W-1:0] ent_p2_owner,
    output wire ent_p2_owner_dirty,
    output wire ent_p2_forwarded,
    output wire ent_p2_data_home,
    output wire ent_p2_passed_dirty,
    output wire ent_p2_snoop_lost
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = VH_TRK_N;

  // Request fields
  reg [4:0] e_opc[0:N-1];
  reg [6:0] e_src[0:N-1];
  reg [7:0] e_txnid[0:N-1];
  reg [2:0] e_size[0:N-1];
  reg [47:0] e_addr[0:N-1];

  // Results kept for later passes
  reg [N-1:0] e_mark_forward;
  reg [N-1:0] e_mark_read_unique;
  reg [4:0] e_snoop_target[0:N-1];
  reg [31:0] e_keep[0:N-1];
  reg [N-1:0] e_owner_valid;
  reg [4:0] e_owner[0:N-1];
  reg [N-1:0] e_owner_dirty;
  reg [N-1:0] e_fwd;
  reg [N-1:0] e_data_home;
  reg [N-1:0] e_passed_dirty;
  reg [N-1:0] e_snoop_lost;

  // Request fields are written once per transaction
  always @(posedge clk) begin
    if (alloc_valid) begin
      e_opc[alloc_idx]   <= alloc_opc;
      e_src[alloc_idx]   <= alloc_src;
      e_txnid[alloc_idx] <= alloc_txnid;
      e_size[alloc_idx]  <= alloc_size;
      e_addr[alloc_idx]  <= alloc_addr;
    end
  end

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_mark_forward <= {N{1'b0}};
      e_mark_read_unique <= {N{1'b0}};
      e_owner_valid <= {N{1'b0}};
      e_owner_dirty <= {N{1'b0}};
      e_fwd <= {N{1'b0}};
      e_data_home <= {N{1'b0}};
      e_passed_dirty <= {N{1'b0}};
      e_snoop_lost <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) begin
        e_snoop_target[e] <= 5'd0;
        e_keep[e] <= 32'd0;
        e_owner[e] <= 5'd0;
      end
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[5:0])) begin
          e_mark_forward[e] <= 1'b0;
          e_mark_read_unique[e] <= 1'b0;
          e_keep[e] <= 32'd0;
          e_owner_valid[e] <= 1'b0;
          e_owner_dirty[e] <= 1'b0;
          e_fwd[e] <= 1'b0;
          e_data_home[e] <= 1'b0;
          e_passed_dirty[e] <= 1'b0;
          e_snoop_lost[e] <= 1'b0;
        end else if (ent_live[e]) begin
          if (upd_valid && (upd_idx == e[5:0]) && !upd_replay) begin
            e_mark_forward[e] <= dec_p3_mark_forward;
            e_mark_read_unique[e] <= dec_p3_mark_read_unique;
            e_snoop_target[e] <= dec_p3_snoop_target;
          end

          if (snp_trk_done_valid && (snp_trk_done_trk == e[5:0]) && ent_wait_snoop[e]) begin
            e_keep[e] <= snp_trk_done_keep_vec;
            e_owner_valid[e] <= snp_trk_done_owner_valid;
            e_owner[e] <= snp_trk_done_owner;
            e_owner_dirty[e] <= snp_trk_done_owner_dirty;
            e_fwd[e] <= snp_trk_done_fwd;
            e_data_home[e] <= snp_trk_done_dhome;
            e_passed_dirty[e] <= snp_trk_done_pdirty;
          end

          // Snoop job still running when the timeout closed it
          if (timeout_valid && (timeout_pick == e[5:0]) && ent_wait_snoop[e])
            e_snoop_lost[e] <= 1'b1;
        end
      end
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_flat
      assign ent_sla_flat[gi*37+:37]  = e_addr[gi][47:11];
      assign ent_src_flat[gi*7+:7]    = e_src[gi];
      assign ent_txnid_flat[gi*8+:8]  = e_txnid[gi];
      assign ent_opc_flat[gi*5+:5]    = e_opc[gi];
      assign ent_size_flat[gi*3+:3]   = e_size[gi];
      assign ent_offset_flat[gi*6+:6] = e_addr[gi][5:0];
    end
  endgenerate

  assign timeout_address = e_addr[timeout_pick];
  assign timeout_node = e_src[timeout_pick];

  // View for the op in P2
  assign ent_p2_opcode = e_opc[view_idx];
  assign ent_p2_source = e_src[view_idx];
  assign ent_p2_txnid = e_txnid[view_idx];
  assign ent_p2_address = e_addr[view_idx];
  assign ent_p2_mark_forward = e_mark_forward[view_idx];
  assign ent_p2_mark_read_unique = e_mark_read_unique[view_idx];
  assign ent_p2_snoop_target = e_snoop_target[view_idx];
  assign ent_p2_keep_sharers = e_keep[view_idx];
  assign ent_p2_owner_valid = e_owner_valid[view_idx];
  assign ent_p2_owner = e_owner[view_idx];
  assign ent_p2_owner_dirty = e_owner_dirty[view_idx];
  assign ent_p2_forwarded = e_fwd[view_idx];
  assign ent_p2_data_home = e_data_home[view_idx];
  assign ent_p2_passed_dirty = e_passed_dirty[view_idx];
  assign ent_p2_snoop_lost = e_snoop_lost[view_idx];

endmodule

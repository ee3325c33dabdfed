// Decision marks and snoop results of every tracker, kept for its later passes
`include "vh_widths.vh"

module vh_trk_result (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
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
    input wire snp_trk_done_lost,

    // entry whose timeout is sent
    input wire                 timeout_valid,
    input wire [`VH_TRK_W-1:0] timeout_pick,

    // view of one entry for the op in P2
    input wire [`VH_TRK_W-1:0] view_idx,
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

  reg [N-1:0] e_mark_forward;
  reg [N-1:0] e_mark_read_unique;
  reg [`VH_CORE_W-1:0] e_snoop_target[0:N-1];
  reg [`VH_CORE_N-1:0] e_keep[0:N-1];
  reg [N-1:0] e_owner_valid;
  reg [`VH_CORE_W-1:0] e_owner[0:N-1];
  reg [N-1:0] e_owner_dirty;
  reg [N-1:0] e_fwd;
  reg [N-1:0] e_data_home;
  reg [N-1:0] e_passed_dirty;
  reg [N-1:0] e_snoop_lost;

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
        e_snoop_target[e] <= {`VH_CORE_W{1'b0}};
        e_keep[e] <= {`VH_CORE_N{1'b0}};
        e_owner[e] <= {`VH_CORE_W{1'b0}};
      end
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[`VH_TRK_W-1:0])) begin
          e_mark_forward[e] <= 1'b0;
          e_mark_read_unique[e] <= 1'b0;
          e_keep[e] <= {`VH_CORE_N{1'b0}};
          e_owner_valid[e] <= 1'b0;
          e_owner_dirty[e] <= 1'b0;
          e_fwd[e] <= 1'b0;
          e_data_home[e] <= 1'b0;
          e_passed_dirty[e] <= 1'b0;
          e_snoop_lost[e] <= 1'b0;
        end else if (ent_live[e]) begin
          if (upd_valid && (upd_idx == e[`VH_TRK_W-1:0]) && !upd_replay) begin
            e_mark_forward[e] <= dec_p3_mark_forward;
            e_mark_read_unique[e] <= dec_p3_mark_read_unique;
            e_snoop_target[e] <= dec_p3_snoop_target;
          end

          if (snp_trk_done_valid && (snp_trk_done_trk == e[`VH_TRK_W-1:0]) && ent_wait_snoop[e]) begin
            e_keep[e] <= snp_trk_done_keep_vec;
            e_owner_valid[e] <= snp_trk_done_owner_valid;
            e_owner[e] <= snp_trk_done_owner;
            e_owner_dirty[e] <= snp_trk_done_owner_dirty;
            e_fwd[e] <= snp_trk_done_fwd;
            e_data_home[e] <= snp_trk_done_dhome;
            e_passed_dirty[e] <= snp_trk_done_pdirty;
          end

          // Snoop job still running when the timeout closed it, or ended with a fenced owner
          if (timeout_valid && (timeout_pick == e[`VH_TRK_W-1:0]) && ent_wait_snoop[e])
            e_snoop_lost[e] <= 1'b1;
          if (snp_trk_done_valid && (snp_trk_done_trk == e[`VH_TRK_W-1:0]) && ent_wait_snoop[e] &&
              snp_trk_done_lost)
            e_snoop_lost[e] <= 1'b1;
        end
      end
    end
  end

  // View for the op in P2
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

// Snoop engine checks: egress and job handshakes, one live job per slot, each target
// answered at most once, snooped at most once per HTID, no snoop to a fenced core, and each
// job reported exactly once
`default_nettype none
module vh_snp_chk (
    input wire clk,
    input wire rst_n,

    input wire        dir_p4_snp_valid,
    input wire [ 8:0] dir_p4_snp_htid,
    input wire [31:0] dir_p4_snp_vec,
    input wire        sf_snp_job_valid,
    input wire [ 2:0] sf_snp_job_bi,
    input wire [ 1:0] sf_snp_job_gen,
    input wire [41:0] sf_snp_job_line,
    input wire [31:0] sf_snp_job_vec,
    input wire        snp_sf_job_ready,
    input wire        snp_egr_valid,
    input wire [83:0] snp_egr_flit,
    input wire        egr_snp_ready,
    input wire        snp_trk_done_valid,
    input wire [ 5:0] snp_trk_done_trk,
    input wire        snp_sf_done_valid,
    input wire [ 2:0] snp_sf_done_bi,
    input wire [63:0] snp_trk_owed,
    input wire        ing_rsp_valid,
    input wire [45:0] ing_rsp_flit,
    input wire [39:0] fence_nodes,

    // Internal state
    input wire [     71:0] slot_live,
    input wire [     71:0] slot_aborted,
    input wire [     71:0] job_abort,
    input wire [72*32-1:0] slot_unanswered,
    input wire [72*32-1:0] slot_sent,
    input wire [     71:0] slot_to_send,
    input wire [     71:0] slot_report,
    input wire             rsp_take,
    input wire             rsp_late,
    input wire [      1:0] rsp_gen,
    input wire [      6:0] rsp_slot,
    input wire [      6:0] rsp_src
);

  localparam SLOT_N = 72;
  localparam TRK_N = 64;

  // Handshakes
  a_egr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_egr_valid && !egr_snp_ready |=> snp_egr_valid && $stable(
      snp_egr_flit
  ));

  a_sf_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_snp_job_valid && !snp_sf_job_ready |=> sf_snp_job_valid
      && $stable(
      {sf_snp_job_bi, sf_snp_job_gen, sf_snp_job_line, sf_snp_job_vec}
  ));

  a_dir_job_bi_clear :
  assert property (@(posedge clk) disable iff (!rst_n) dir_p4_snp_valid |-> !dir_p4_snp_htid[8]);

  // A tracker starts a job only when its previous one has been reported
  a_dir_job_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_snp_valid |-> !slot_live[dir_p4_snp_htid[5:0]] || slot_report[dir_p4_snp_htid[5:0]]);

  // A tracker slot still owed late SnpResps takes no job, because its tracker is not
  // given out again until they have come
  a_dir_job_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_snp_valid |-> !snp_trk_owed[dir_p4_snp_htid[5:0]]);

  // Nothing is taken for a job in the cycle of its abort
  a_rsp_abort_late :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> !job_abort[rsp_slot]);

  a_rsp_core :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> rsp_src < 7'd32);

  // Shadow of started jobs, their targets and the answers counted
  logic [SLOT_N-1:0] open_job;
  logic [SLOT_N*32-1:0] target;
  logic [SLOT_N*32-1:0] answered;
  logic [SLOT_N*2-1:0] job_gen;
  logic [SLOT_N-1:0] start;

  always_comb begin
    start = '0;
    if (dir_p4_snp_valid) start[dir_p4_snp_htid[5:0]] = 1'b1;
    if (sf_snp_job_valid && snp_sf_job_ready) start[TRK_N+sf_snp_job_bi] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_job <= '0;
    end else begin
      for (int s = 0; s < SLOT_N; s++) begin
        if (start[s]) begin
          open_job[s] <= 1'b1;
          answered[s*32+:32] <= ((s < TRK_N) ? dir_p4_snp_vec : sf_snp_job_vec) & fence_nodes[31:0];
          target[s*32+:32] <= (s < TRK_N) ? dir_p4_snp_vec : sf_snp_job_vec;
          job_gen[s*2+:2] <= (s < TRK_N) ? dir_p4_snp_htid[7:6] : sf_snp_job_gen;
        end else begin
          if (slot_report[s]) open_job[s] <= 1'b0;
          // The engine answers for a fenced core of a running job. A SnpResp that comes with
          // the abort is heard late.
          if (slot_live[s] && !slot_aborted[s])
            answered[s*32+:32] <= answered[s*32+:32] | (target[s*32+:32] & fence_nodes[31:0]) |
                ((rsp_take && rsp_slot == s) ? (32'd1 << rsp_src[4:0]) : 32'd0) |
                ((rsp_late && rsp_slot == s && job_abort[s] && job_gen[s*2+:2] == rsp_gen &&
                  slot_sent[s*32+rsp_src[4:0]]) ? (32'd1 << rsp_src[4:0]) : 32'd0);
          else if (rsp_take && rsp_slot == s) answered[s*32+rsp_src[4:0]] <= 1'b1;
          // An aborted job hears a late answer from a core it has sent a snoop
          else if (rsp_late && rsp_slot == s && slot_live[s] && slot_aborted[s] &&
                   job_gen[s*2+:2] == rsp_gen && slot_sent[s*32+rsp_src[4:0]])
            answered[s*32+rsp_src[4:0]] <= 1'b1;
        end
      end
    end
  end

  a_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_take |-> open_job[rsp_slot] && target[rsp_slot*32+rsp_src[4:0]]
      && !answered[rsp_slot*32+rsp_src[4:0]]);

  // Cores that were sent a tracker snoop and have not answered it, by HTID. A core must
  // never be snooped with an HTID whose SnpResp it still owes, or the late answer would
  // count for the newer job.
  wire snp_out = snp_egr_valid && egr_snp_ready;
  wire [8:0] out_htid = snp_egr_flit[26:18];
  wire [6:0] out_tgt = snp_egr_flit[17:11];
  wire rsp_in = ing_rsp_valid && ing_rsp_flit[3:0] == 4'h1;
  wire [8:0] in_htid = ing_rsp_flit[34:26];
  wire [6:0] in_src = ing_rsp_flit[10:4];
  logic [256*32-1:0] owes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owes <= '0;
    else begin
      if (rsp_in && !in_htid[8] && in_src < 7'd32) owes[in_htid[7:0]*32+in_src[4:0]] <= 1'b0;
      if (snp_out && !out_htid[8] && out_tgt < 7'd32) owes[out_htid[7:0]*32+out_tgt[4:0]] <= 1'b1;
    end
  end

  a_snoop_not_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_egr_valid |-> !fence_nodes[out_tgt[5:0]]);

  a_snoop_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_out && !out_htid[8] |-> !owes[out_htid[7:0]*32+out_tgt[4:0]]);

  // Cores snooped with each HTID since a job of that HTID started. An answer, late ones
  // included, never makes a core a target again.
  logic [31:0] snooped[512];
  logic [8:0] start_htid_trk;
  logic [8:0] start_htid_bi;

  always_comb begin
    start_htid_trk = {1'b0, dir_p4_snp_htid[7:0]};
    start_htid_bi  = {1'b1, sf_snp_job_gen, 3'b000, sf_snp_job_bi};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 512; h++) snooped[h] <= '0;
    end else begin
      if (dir_p4_snp_valid) snooped[start_htid_trk] <= '0;
      if (sf_snp_job_valid && snp_sf_job_ready) snooped[start_htid_bi] <= '0;
      if (snp_out && out_tgt < 7'd32) snooped[out_htid][out_tgt[4:0]] <= 1'b1;
    end
  end

  a_snoop_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_out && out_tgt < 7'd32 |-> !snooped[out_htid][out_tgt[4:0]]);

  a_trk_done_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      |slot_report[TRK_N-1:0] |=> snp_trk_done_valid);

  a_sf_done_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      |slot_report[SLOT_N-1:TRK_N] |=> snp_sf_done_valid);

  a_trk_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_report[TRK_N-1:0]));

  a_sf_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_report[SLOT_N-1:TRK_N]));

  genvar s;
  generate
    for (s = 0; s < SLOT_N; s = s + 1) begin : g_slot
      // Unanswered cores are exactly the targets that have not answered
      a_unanswered_shadow :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_live[s] |-> slot_unanswered[s*32+:32] == (target[s*32+:32] & ~answered[s*32+:32]));

      // The to-send flag follows the vectors
      a_to_send :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_live[s] |-> slot_to_send[s] == |(slot_unanswered[s*32+:32] & ~slot_sent[s*32+:32]));

      a_live_shadow :
      assert property (@(posedge clk) disable iff (!rst_n) slot_live[s] == open_job[s]);

      // Reported exactly once, and only when every target answered unless aborted
      a_report_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_report[s] && !slot_aborted[s] |-> answered[s*32+:32] == target[s*32+:32]);

      // An aborted job reports only once its last snoop has been picked
      a_report_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_report[s] && slot_aborted[s] |->
          ~|(slot_unanswered[s*32+:32] & ~slot_sent[s*32+:32]));

      a_report_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_report[s] |-> slot_live[s] ##1 (!slot_live[s] || $past(
          start[s]
      )));

      if (s < TRK_N) begin : g_trk
        a_trk_done_idx :
        assert property (@(posedge clk) disable iff (!rst_n)
            slot_report[s] |=> snp_trk_done_trk == s);
      end else begin : g_bi
        a_sf_done_idx :
        assert property (@(posedge clk) disable iff (!rst_n)
            slot_report[s] |=> snp_sf_done_bi == s - TRK_N);
      end
    end
  endgenerate

endmodule

bind vh_snp vh_snp_chk u_chk (
    .*,
    .rsp_src(u_rsp.rsp_src),
    .slot_live({u_jobs_bi.slot_live, u_jobs_high.slot_live, u_jobs_low.slot_live}),
    .slot_aborted({u_jobs_bi.slot_aborted, u_jobs_high.slot_aborted, u_jobs_low.slot_aborted}),
    .slot_unanswered({
      u_jobs_bi.slot_unanswered, u_jobs_high.slot_unanswered, u_jobs_low.slot_unanswered
    }),
    .slot_sent({u_jobs_bi.slot_sent, u_jobs_high.slot_sent, u_jobs_low.slot_sent}),
    .slot_to_send({u_jobs_bi.slot_to_send, u_jobs_high.slot_to_send, u_jobs_low.slot_to_send})
);

`default_nettype wire

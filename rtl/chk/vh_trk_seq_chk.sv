// Tracker entry checks: idle state of free entries, close and arm handshakes, return of
// freed trackers
`default_nettype none
module vh_trk_seq_chk (
    input wire clk,
    input wire rst_n,

    input wire [63:0] e_valid,
    input wire [63:0] e_need_pass,
    input wire [63:0] e_in_pipe,
    input wire [63:0] e_wait_snp,
    input wire [63:0] e_dat_wait,
    input wire [63:0] e_closing,
    input wire [63:0] e_wait_rd,
    input wire [63:0] e_wait_wr,
    input wire [63:0] e_wait_ack,
    input wire [63:0] e_wait_amo,
    input wire [63:0] e_wait_sent,
    input wire [63:0] e_wait_rsp_sent,
    input wire [63:0] e_amo_pend,
    input wire [63:0] e_cdat_pend,
    input wire [63:0] e_rsp_pend,
    input wire [63:0] e_rsp_end,
    input wire [63:0] e_arm_req,
    input wire [63:0] e_close_req,
    input wire [63:0] e_hdr_rewrite,
    input wire [63:0] e_tmo_pend,

    input wire       trk_dbuf_arm_valid,
    input wire [5:0] trk_dbuf_arm_trk,
    input wire       trk_dbuf_close_valid,
    input wire [5:0] trk_dbuf_close_trk,

    input wire [63:0] snp_trk_owed,
    input wire [63:0] held,
    input wire        release_valid,
    input wire [ 5:0] release_idx,
    input wire        trk_arb_free_valid,
    input wire [ 5:0] trk_arb_free_idx,

    input wire [ 63:0] e_wr_mem,
    input wire [ 63:0] e_wr_err,
    input wire [127:0] e_rsp_err,
    input wire         timeout_valid,
    input wire [  5:0] timeout_pick
);

  // Every wait and every pending send of an entry ends before it frees
  wire [63:0] busy = e_need_pass | e_in_pipe | e_wait_snp | e_dat_wait | e_closing |
      e_wait_rd | e_wait_wr | e_wait_ack | e_wait_amo | e_wait_sent | e_wait_rsp_sent |
      e_amo_pend | e_cdat_pend | e_rsp_pend | e_rsp_end | e_arm_req | e_close_req |
      e_hdr_rewrite | e_tmo_pend;

  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (busy & ~e_valid) == 64'd0);

  // A close is only asked while the entry still waits for its buffer
  a_close_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (e_close_req & ~(e_dat_wait & e_closing)) == 64'd0);

  // A close goes out only after the arm it ends, never together with a new one
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_dbuf_close_valid && trk_dbuf_arm_valid) |-> (trk_dbuf_close_trk != trk_dbuf_arm_trk));

  // Return to the arbiter. A tracker owed late SnpResps or data is never given out, a freed
  // one that is owed is held, and a held one is not live.
  a_free_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_arb_free_valid |-> !snp_trk_owed[trk_arb_free_idx]);

  logic owed_release;
  logic [5:0] owed_release_idx;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_release <= 1'b0;
    else owed_release <= release_valid && snp_trk_owed[release_idx];
  end

  always_ff @(posedge clk) owed_release_idx <= release_idx;

  a_owed_held :
  assert property (@(posedge clk) disable iff (!rst_n) owed_release |-> held[owed_release_idx]);

  a_held_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (held & e_valid) == 64'd0);

  a_held_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held & ~snp_trk_owed) != 64'd0 |=> trk_arb_free_valid);

  // Every free comes out exactly once
  logic [63:0] returning;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) returning <= '0;
    else begin
      if (trk_arb_free_valid) returning[trk_arb_free_idx] <= 1'b0;
      if (release_valid) returning[release_idx] <= 1'b1;
    end
  end

  a_return_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_arb_free_valid |-> returning[trk_arb_free_idx]);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !returning[release_idx]);

  // A memory write whose wait the timeout closed counts as failed, and a completion of a
  // tracker whose write failed carries DERR
  logic timed_write;
  logic [5:0] timed_write_idx;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timed_write <= 1'b0;
    else
      timed_write <= timeout_valid && e_valid[timeout_pick] && e_wait_wr[timeout_pick] &&
          e_wr_mem[timeout_pick];
  end

  always_ff @(posedge clk) timed_write_idx <= timeout_pick;

  a_timeout_write_failed :
  assert property (@(posedge clk) disable iff (!rst_n) timed_write |-> e_wr_err[timed_write_idx]);

  generate
    for (genvar t = 0; t < 64; t++) begin : g_wr_err
      a_failed_write_derr :
      assert property (@(posedge clk) disable iff (!rst_n)
          e_valid[t] && e_wr_err[t] && e_rsp_pend[t] |-> e_rsp_err[t*2+:2] == 2'd3);
    end
  endgenerate

endmodule

bind vh_trk_seq vh_trk_seq_chk u_vh_trk_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .e_valid(e_valid),
    .e_need_pass(e_need_pass),
    .e_in_pipe(e_in_pipe),
    .e_wait_snp(e_wait_snp),
    .e_dat_wait(e_dat_wait),
    .e_closing(e_closing),
    .e_wait_rd(e_wait_rd),
    .e_wait_wr(e_wait_wr),
    .e_wait_ack(u_progress.e_wait_ack),
    .e_wait_amo(e_wait_amo),
    .e_wait_sent(u_progress.e_wait_sent),
    .e_wait_rsp_sent(u_progress.e_wait_rsp_sent),
    .e_amo_pend(e_amo_pend),
    .e_cdat_pend(e_cdat_pend),
    .e_rsp_pend(e_rsp_pend),
    .e_rsp_end(e_rsp_end),
    .e_arm_req(e_arm_req),
    .e_close_req(u_pend.e_close_req),
    .e_hdr_rewrite(e_hdr_rewrite),
    .e_tmo_pend(e_tmo_pend),
    .trk_dbuf_arm_valid(trk_dbuf_arm_valid),
    .trk_dbuf_arm_trk(trk_dbuf_arm_trk),
    .trk_dbuf_close_valid(trk_dbuf_close_valid),
    .trk_dbuf_close_trk(trk_dbuf_close_trk),
    .snp_trk_owed(snp_trk_owed | dbuf_trk_owed),
    .held(u_hold.held),
    .release_valid(release_valid),
    .release_idx(release_idx),
    .trk_arb_free_valid(trk_arb_free_valid),
    .trk_arb_free_idx(trk_arb_free_idx),
    .e_wr_mem(u_progress.ent_wr_mem),
    .e_wr_err(u_pend.e_wr_err),
    .e_rsp_err(u_pend.ent_rsp_err_flat),
    .timeout_valid(u_pend.timeout_valid),
    .timeout_pick(u_pend.timeout_pick)
);

`default_nettype wire

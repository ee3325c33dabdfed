// Tracker entry checks: idle state of free entries, close and arm handshakes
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
    input wire [5:0] trk_dbuf_close_trk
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
    .e_wait_ack(e_wait_ack),
    .e_wait_amo(e_wait_amo),
    .e_wait_sent(e_wait_sent),
    .e_wait_rsp_sent(e_wait_rsp_sent),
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
    .trk_dbuf_close_trk(trk_dbuf_close_trk)
);

`default_nettype wire

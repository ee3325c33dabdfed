// Atomic ALU checks
`default_nettype none
module vh_amo_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         trk_amo_valid,
    input wire [  5:0] trk_amo_trk,
    input wire [  4:0] trk_amo_opc,
    input wire [  2:0] trk_amo_size,
    input wire [  2:0] trk_amo_offset,
    input wire [ 63:0] op_pending,
    input wire         rq_valid,
    input wire [  5:0] rq_trk,
    input wire         q1_valid,
    input wire [  5:0] q1_trk,
    input wire         q2_valid,
    input wire [  5:0] q2_trk,
    input wire         s2_valid,
    input wire [  5:0] s2_trk,
    input wire         hold,
    input wire         replay,
    input wire         amo_trk_done_valid,
    input wire [  5:0] amo_trk_done_trk,
    input wire         amo_trk_done_wrote,
    input wire         amo_dbuf_rd_valid,
    input wire         dbuf_amo_rd_ready,
    input wire         amo_dbuf_wr_valid,
    input wire [255:0] amo_dbuf_wr_data,
    input wire [  5:0] amo_dbuf_wr_trk,
    input wire         dbuf_amo_wr_ready,
    input wire         s1_tgt_poison,
    input wire         dbuf_amo_rd_rvalid
);

  wire  s2_enter = q2_valid && !hold;
  wire  s2_done = s2_valid && !hold;
  logic s2_poison;

  always_ff @(posedge clk) if (s2_enter) s2_poison <= s1_tgt_poison;

  function automatic bit in_flight(input bit [5:0] trk);
    return (rq_valid && rq_trk == trk) || (q1_valid && q1_trk == trk) ||
        (q2_valid && q2_trk == trk) || (s2_valid && s2_trk == trk);
  endfunction

  // Requests are well formed and never posted twice
  a_opc_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_amo_valid |-> trk_amo_opc >= 5'h10 && trk_amo_opc <= 5'h16);

  a_size_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_amo_valid |-> (trk_amo_size == 3'd2 && trk_amo_offset[1:0] == 2'd0) ||
                        (trk_amo_size == 3'd3 && trk_amo_offset[2:0] == 3'd0));

  a_no_double_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_amo_valid |-> !op_pending[trk_amo_trk] && !in_flight(
      trk_amo_trk
  ));

  // A tracker is pending or in exactly one stage, never both
  a_one_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      q2_valid |-> !op_pending[q2_trk] && !(s2_valid && s2_trk == q2_trk));

  a_request_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid |-> !op_pending[rq_trk]);

  // The read request stays until the buffer takes it
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_valid && !(amo_dbuf_rd_valid && dbuf_amo_rd_ready) |=> rq_valid && $stable(
      rq_trk
  ));

  // A poisoned target is never written
  a_no_write_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) amo_dbuf_wr_valid |-> !s2_poison);

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_wr_valid && !dbuf_amo_wr_ready |=> amo_dbuf_wr_valid && $stable(
      {amo_dbuf_wr_trk, amo_dbuf_wr_data}
  ));

  // The buffer answers exactly two cycles after it takes a read
  a_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_amo_rd_rvalid == q2_valid);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_rd_valid && dbuf_amo_rd_ready |=> ##1 dbuf_amo_rd_rvalid);

  // Replays happen only behind a held write
  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay |-> amo_dbuf_wr_valid && !dbuf_amo_wr_ready);

  // One done per operation, as it enters the last stage, and its write is then in place
  a_done_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) amo_trk_done_valid |-> $past(
      s2_enter
  ) && amo_trk_done_trk == $past(
      q2_trk
  ));

  a_wrote_means_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_trk_done_valid && amo_trk_done_wrote |->
      amo_dbuf_wr_valid && amo_dbuf_wr_trk == amo_trk_done_trk);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) s2_done && q2_valid && q1_valid && rq_valid);

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay);

endmodule

bind vh_amo vh_amo_chk u_vh_amo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_amo_valid(trk_amo_valid),
    .trk_amo_trk(trk_amo_trk),
    .trk_amo_opc(trk_amo_opc),
    .trk_amo_size(trk_amo_size),
    .trk_amo_offset(trk_amo_offset[2:0]),
    .op_pending(op_pending),
    .rq_valid(rq_valid),
    .rq_trk(rq_trk),
    .q1_valid(q1_valid),
    .q1_trk(q1_trk),
    .q2_valid(q2_valid),
    .q2_trk(q2_trk),
    .s2_valid(s2_valid),
    .s2_trk(s2_trk),
    .hold(hold),
    .replay(replay),
    .amo_trk_done_valid(amo_trk_done_valid),
    .amo_trk_done_trk(amo_trk_done_trk),
    .amo_trk_done_wrote(amo_trk_done_wrote),
    .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
    .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
    .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
    .amo_dbuf_wr_data(amo_dbuf_wr_data),
    .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
    .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
    .s1_tgt_poison(s1_tgt_poison),
    .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid)
);

`default_nettype wire

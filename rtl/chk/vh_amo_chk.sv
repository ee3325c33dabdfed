// Atomic ALU checks
module vh_amo_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         trk_amo_valid,
    input wire [  5:0] trk_amo_trk,
    input wire [  4:0] trk_amo_opc,
    input wire [  2:0] trk_amo_size,
    input wire [  2:0] trk_amo_offset,
    input wire [ 63:0] op_pending,
    input wire [  1:0] amo_state,
    input wire [  5:0] cur_trk,
    input wire         amo_trk_done_valid,
    input wire [  5:0] amo_trk_done_trk,
    input wire         amo_trk_done_wrote,
    input wire         amo_dbuf_wr_valid,
    input wire [255:0] amo_dbuf_wr_data,
    input wire         dbuf_amo_wr_ready,
    input wire         s2_tgt_poison,
    input wire         dbuf_amo_rd_rvalid
);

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
      trk_amo_valid |-> !op_pending[trk_amo_trk] && !(amo_state != 2'd0 && cur_trk == trk_amo_trk));

  // A poisoned target is never written
  a_no_write_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) amo_dbuf_wr_valid |-> !s2_tgt_poison);

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_dbuf_wr_valid && !dbuf_amo_wr_ready |=> amo_dbuf_wr_valid && $stable(
      amo_dbuf_wr_data
  ));

  // Returns only while waiting for one; one done per operation
  a_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_amo_rd_rvalid |-> amo_state == 2'd1);

  a_done_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) amo_trk_done_valid |-> $past(
      amo_state
  ) == 2'd3 && amo_trk_done_trk == cur_trk);

  a_wrote_means_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_trk_done_valid && amo_trk_done_wrote |-> !s2_tgt_poison);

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
    .amo_state(amo_state),
    .cur_trk(cur_trk),
    .amo_trk_done_valid(amo_trk_done_valid),
    .amo_trk_done_trk(amo_trk_done_trk),
    .amo_trk_done_wrote(amo_trk_done_wrote),
    .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
    .amo_dbuf_wr_data(amo_dbuf_wr_data),
    .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
    .s2_tgt_poison(s2_tgt_poison),
    .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid)
);

// Tracker fence checks: a pass of a fenced requester sends no snoop, keeps the SF, and changes
// the LLC only to keep an owner's line. A CleanShared past its lookup is left out.
`default_nettype none
module vh_trk_fence_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [39:0] fence_nodes,
    input wire        p2_valid,
    input wire [ 2:0] p2_kind,
    input wire [ 6:0] ent_p2_source,
    input wire        p3_valid,
    input wire [ 2:0] p3_kind,
    input wire [ 4:0] ent_p3_opcode,
    input wire [ 1:0] ent_p3_step,
    input wire        dec_p3_write,
    input wire        dec_p3_wait_ack,
    input wire        dec_p3_pass,
    input wire        dir_p4_valid,
    input wire        dir_p4_snp_valid,
    input wire [ 1:0] dir_p4_sf_op,
    input wire [ 1:0] dir_p4_llt_op,
    input wire        dir_p4_llt_dirty,
    input wire [ 5:0] dir_p4_lld_rd_trk,
    input wire [ 6:0] dir_p4_lld_wr_buf,
    input wire        dir_p4_lld_wr_wq,
    input wire        dir_p4_wq_src_llc,
    input wire        dir_p4_lld_rd_valid,
    input wire        dir_p4_lld_wr_valid,
    input wire        dir_p4_wq_valid,
    input wire        dir_p4_poison_valid,
    input wire [ 5:0] dir_p4_poison_trk,
    input wire        dir_p4_mem_rd_valid,
    input wire        dir_p4_excl_set_valid,
    input wire        dir_p4_excl_clr_valid
);

  localparam [2:0] KIND_REQ = 3'd0;
  localparam [1:0] AOP_NOP = 2'd0;
  localparam [4:0] REQ_CLEAN_SHARED = 5'h06;
  localparam [1:0] STEP_LOOKUP = 2'd0;

  // Requester fenced when the pass was in P2
  logic fenced_p3;
  logic fenced_p4;
  wire  clean_on_p3 = (ent_p3_opcode == REQ_CLEAN_SHARED) && (ent_p3_step != STEP_LOOKUP);
  wire  cut_p3 = fenced_p3 && !clean_on_p3;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_p3 <= 1'b0;
      fenced_p4 <= 1'b0;
    end else begin
      fenced_p3 <= p2_valid && (p2_kind == KIND_REQ) && (ent_p2_source < 7'd40) &&
          fence_nodes[ent_p2_source[5:0]];
      fenced_p4 <= cut_p3 && p3_valid && (p3_kind == KIND_REQ) && dec_p3_write;
    end
  end

  a_fenced_last_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_p3 && dec_p3_write && (p3_kind == KIND_REQ) |-> !dec_p3_pass && !dec_p3_wait_ack);

  a_fenced_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) fenced_p4 |-> !dir_p4_snp_valid);

  a_fenced_sf_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fenced_p4 |-> dir_p4_valid && (dir_p4_sf_op == AOP_NOP) && !dir_p4_lld_rd_valid);

  // The LLC changes only to take a snooped owner's dirty line from the tracker's own buffer
  a_fenced_llc_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fenced_p4 |-> ((dir_p4_llt_op == AOP_NOP) && !dir_p4_lld_wr_valid) ||
      (dir_p4_llt_dirty && dir_p4_lld_wr_valid && !dir_p4_lld_wr_wq &&
       (dir_p4_lld_wr_buf == {1'b0, dir_p4_lld_rd_trk})));

  // Memory is written only with the dirty victim of an LLC fill
  a_fenced_memory_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fenced_p4 |-> !dir_p4_mem_rd_valid && (!dir_p4_wq_valid || dir_p4_wq_src_llc));

  // A buffer is poisoned whole only by a fenced pass that writes it into the LLC dirty
  a_poison_fenced_llc :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_poison_valid |-> fenced_p4 && dir_p4_lld_wr_valid && dir_p4_llt_dirty &&
      !dir_p4_lld_wr_wq && dir_p4_lld_wr_buf == {1'b0, dir_p4_poison_trk} &&
      dir_p4_poison_trk == dir_p4_lld_rd_trk);

  a_fenced_monitor_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      fenced_p4 |-> !dir_p4_excl_set_valid && !dir_p4_excl_clr_valid);

endmodule

bind vh_trk vh_trk_fence_chk u_vh_trk_fence_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fence_nodes(fence_nodes),
    .p2_valid(p2_valid),
    .p2_kind(p2_kind),
    .ent_p2_source(ent_p2_source),
    .p3_valid(p3_valid),
    .p3_kind(p3_kind),
    .ent_p3_opcode(u_stage.ent_p3_opcode),
    .ent_p3_step(u_stage.ent_p3_step),
    .dec_p3_write(u_stage.dec_p3_write),
    .dec_p3_wait_ack(dec_p3_wait_ack),
    .dec_p3_pass(dec_p3_pass),
    .dir_p4_valid(dir_p4_valid),
    .dir_p4_snp_valid(dir_p4_snp_valid),
    .dir_p4_sf_op(dir_p4_sf_op),
    .dir_p4_llt_op(dir_p4_llt_op),
    .dir_p4_llt_dirty(dir_p4_llt_dirty),
    .dir_p4_lld_rd_trk(dir_p4_lld_rd_trk),
    .dir_p4_lld_wr_buf(dir_p4_lld_wr_buf),
    .dir_p4_lld_wr_wq(dir_p4_lld_wr_wq),
    .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
    .dir_p4_lld_rd_valid(dir_p4_lld_rd_valid),
    .dir_p4_lld_wr_valid(dir_p4_lld_wr_valid),
    .dir_p4_wq_valid(dir_p4_wq_valid),
    .dir_p4_poison_valid(dir_p4_poison_valid),
    .dir_p4_poison_trk(dir_p4_poison_trk),
    .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
    .dir_p4_excl_set_valid(dir_p4_excl_set_valid),
    .dir_p4_excl_clr_valid(dir_p4_excl_clr_valid)
);

// Tracker send checks: every pick names a requester, and outbound handshakes hold until taken
`default_nettype none
module vh_trk_send_chk (
    input wire clk,
    input wire rst_n,

    input wire [63:0] send_free_req,
    input wire [63:0] send_leave_req,
    input wire [63:0] send_rsp_req,
    input wire [63:0] send_dat_req,
    input wire [63:0] send_amo_req,
    input wire [63:0] send_arm_req,
    input wire [63:0] send_close_req,

    input wire       free_valid,
    input wire [5:0] free_idx,
    input wire       leave_valid,
    input wire [5:0] leave_idx,
    input wire       rsp_load,
    input wire [5:0] rsp_pick,
    input wire       dat_load,
    input wire [5:0] dat_pick,
    input wire       amo_valid,
    input wire [5:0] amo_pick,
    input wire       arm_take,
    input wire [5:0] arm_pick,
    input wire       close_valid,
    input wire [5:0] close_pick,

    input wire        p3_hdr,
    input wire        decision_fenced,
    input wire [63:0] error_rsp,
    input wire [ 5:0] trk_cmp_rsp_trk,
    input wire [ 8:0] trk_cmp_rsp_htid,
    input wire [ 8:0] trk_cmp_hdr_htid,

    input wire       trk_cmp_rsp_valid,
    input wire       cmp_trk_rsp_ready,
    input wire [6:0] trk_cmp_rsp_tgt,
    input wire [7:0] trk_cmp_rsp_txnid,
    input wire       trk_cmp_dat_valid,
    input wire       cmp_trk_dat_ready,
    input wire       trk_cmp_dat_src,
    input wire       trk_cmp_dat_poison
);

  a_free_requested :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> send_free_req[free_idx]);

  // A hand-off forced into the leave slot must be a leave the entry asks for anyway
  a_leave_requested :
  assert property (@(posedge clk) disable iff (!rst_n) leave_valid |-> send_leave_req[leave_idx]);

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_load |-> send_rsp_req[rsp_pick]);

  a_dat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) dat_load |-> send_dat_req[dat_pick]);

  a_amo_requested :
  assert property (@(posedge clk) disable iff (!rst_n) amo_valid |-> send_amo_req[amo_pick]);

  a_arm_requested :
  assert property (@(posedge clk) disable iff (!rst_n) arm_take |-> send_arm_req[arm_pick]);

  a_close_requested :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> send_close_req[close_pick]);

  // Error completions carry htid 0, and every other one its tracker's htid
  wire pick_error = error_rsp[rsp_pick];
  reg [5:0] last_pick;
  reg last_error;
  always @(posedge clk) begin
    last_pick  <= rsp_pick;
    last_error <= pick_error;
  end

  a_error_rsp_htid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_load |=> (trk_cmp_rsp_trk == last_pick) &&
      (last_error ? (trk_cmp_rsp_htid == 9'd0) : (trk_cmp_rsp_htid[5:0] == last_pick)));

  a_error_hdr_htid :
  assert property (@(posedge clk) disable iff (!rst_n)
      p3_hdr && decision_fenced |=> trk_cmp_hdr_htid == 9'd0);

  a_rsp_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_cmp_rsp_valid && !cmp_trk_rsp_ready) |=>
      ($stable(
      trk_cmp_rsp_tgt
  ) && $stable(
      trk_cmp_rsp_txnid
  )));

  a_dat_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_cmp_dat_valid && !cmp_trk_dat_ready) |=>
      (trk_cmp_dat_valid && $stable(
      trk_cmp_dat_src
  ) && $stable(
      trk_cmp_dat_poison
  )));

endmodule

bind vh_trk_send vh_trk_send_chk u_vh_trk_send_chk (
    .clk(clk),
    .rst_n(rst_n),
    .send_free_req(send_free_req),
    .send_leave_req(send_leave_req),
    .send_rsp_req(send_rsp_req),
    .send_dat_req(send_dat_req),
    .send_amo_req(send_amo_req),
    .send_arm_req(send_arm_req),
    .send_close_req(send_close_req),
    .free_valid(free_valid),
    .free_idx(free_idx),
    .leave_valid(leave_valid),
    .leave_idx(leave_idx),
    .rsp_load(rsp_load),
    .rsp_pick(rsp_pick),
    .dat_load(dat_load),
    .dat_pick(dat_pick),
    .amo_valid(amo_valid),
    .amo_pick(amo_pick),
    .arm_take(arm_take),
    .arm_pick(arm_pick),
    .close_valid(close_valid),
    .close_pick(close_pick),
    .p3_hdr(p3_hdr),
    .decision_fenced(decision_fenced),
    .error_rsp(error_rsp),
    .trk_cmp_rsp_trk(trk_cmp_rsp_trk),
    .trk_cmp_rsp_htid(trk_cmp_rsp_htid),
    .trk_cmp_hdr_htid(trk_cmp_hdr_htid),
    .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
    .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
    .trk_cmp_rsp_tgt(trk_cmp_rsp_tgt),
    .trk_cmp_rsp_txnid(trk_cmp_rsp_txnid),
    .trk_cmp_dat_valid(trk_cmp_dat_valid),
    .cmp_trk_dat_ready(cmp_trk_dat_ready),
    .trk_cmp_dat_src(trk_cmp_dat_src),
    .trk_cmp_dat_poison(trk_cmp_dat_poison)
);

`default_nettype wire

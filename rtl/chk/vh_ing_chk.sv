// Ingress checks: credit conservation, buffer bounds and output handshakes
`default_nettype none

// The credit checker binds to the credit submodule, so it shares this file
/* verilator lint_off DECLFILENAME */
`include "vh_widths.vh"

module vh_ing_crd_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       credit_started,
    input wire       credit_arrive,
    input wire       credit_accept,
    input wire       credit_release,
    input wire       credit_pulse,
    input wire [3:0] credit_owed,
    input wire [3:0] credit_given
);

  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_started |-> !credit_pulse && !credit_accept);

  a_accept_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_accept |-> credit_arrive && (credit_given != 4'd0));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ({1'b0, credit_owed} + {1'b0, credit_given}
                                                         + {4'd0, credit_pulse}) <= 5'd8);

  a_no_release_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_started |-> !credit_release);

  c_no_credit_drop :
  cover property (@(posedge clk) disable iff (!rst_n) credit_started && credit_arrive && !credit_accept);

endmodule

bind vh_ing_crd vh_ing_crd_chk u_chk (.*);
/* verilator lint_on DECLFILENAME */

module vh_ing_chk (
    input wire clk,
    input wire rst_n,
    input wire dir_init_done,
    input wire req_in_crd,
    input wire snp_in_crd,
    input wire rsp_in_crd,
    input wire dat_in_crd,
    input wire req_accept,
    input wire req_buf_ready,
    input wire [3:0] req_buf_level,
    input wire arb_ing_req_ready,
    input wire cmp_ing_err_ready,
    input wire ing_req_valid,
    input wire [`VH_REQ_W-1:0] ing_req_flit,
    input wire ing_err_valid,
    input wire [`VH_REQ_OPC_W-1:0] ing_err_opc,
    input wire [`VH_NODE_W-1:0] ing_err_src,
    input wire [`VH_TXN_W-1:0] ing_err_txnid,
    input wire ing_rsp_valid,
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,
    input wire ing_dat_valid,
    input wire [`VH_DAT_W-1:0] ing_dat_flit,
    input wire ing_ev_valid,
    input wire [`VH_EV_W-1:0] ing_ev_class,
    input wire [`VH_EV_N-1:0] ing_ev_cnt,
    input wire [3:0] req_owed,
    input wire [3:0] req_given,
    input wire req_started,
    input wire [3:0] snp_owed,
    input wire [3:0] snp_given,
    input wire [3:0] rsp_owed,
    input wire [3:0] rsp_given,
    input wire [3:0] dat_owed,
    input wire [3:0] dat_given
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  // Every credit is owed, on the wire, held by the sender or spent on a buffered flit
  a_req_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_started |-> ({1'b0, req_owed} + {4'd0, req_in_crd} + {1'b0, req_given}
                       + {1'b0, req_buf_level}) == 5'd8);

  a_snp_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_started |-> ({1'b0, snp_owed} + {4'd0, snp_in_crd} + {1'b0, snp_given}) == 5'd8);

  a_rsp_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_started |-> ({1'b0, rsp_owed} + {4'd0, rsp_in_crd} + {1'b0, rsp_given}) == 5'd8);

  a_dat_conserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_started |-> ({1'b0, dat_owed} + {4'd0, dat_in_crd} + {1'b0, dat_given}) == 5'd8);

  a_no_credit_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dir_init_done |=> !req_in_crd && !snp_in_crd && !rsp_in_crd && !dat_in_crd);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> req_buf_ready);

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_req_valid && !arb_ing_req_ready |=> ing_req_valid && $stable(
      ing_req_flit
  ));

  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_err_valid && !cmp_ing_err_ready |=>
      ing_err_valid && $stable(
      {ing_err_opc, ing_err_src, ing_err_txnid}
  ));

  a_req_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_req_valid |-> ing_req_flit[VH_REQ_SRC_LSB+:VH_NODE_W] < VH_RQ_N);

  a_err_node :
  assert property (@(posedge clk) disable iff (!rst_n) ing_err_valid |-> ing_err_src < VH_RQ_N);

  // Only inbound opcodes from requesters pass, and only cores send CompAck and SnpData
  wire [3:0] rsp_opc = ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
  wire [6:0] rsp_src = ing_rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W];
  wire [2:0] dat_opc = ing_dat_flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W];
  wire [6:0] dat_src = ing_dat_flit[VH_DAT_SRC_LSB+:VH_NODE_W];

  a_rsp_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rsp_valid |-> (rsp_opc == VH_RSP_SNP_RESP && rsp_src < VH_RQ_N) ||
      (rsp_opc == VH_RSP_COMP_ACK && rsp_src < VH_IO_BASE));

  a_snp_resp_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rsp_valid && (rsp_opc == VH_RSP_SNP_RESP) |->
      ing_rsp_flit[VH_RSP_RESP_LSB+:3] <= VH_ST_SD);

  a_dat_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dat_valid |-> (dat_opc == VH_DAT_WR_DATA && dat_src < VH_RQ_N) ||
      (dat_opc == VH_DAT_SNP_DATA && dat_src < VH_IO_BASE));

  a_event_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ing_ev_valid |-> ing_ev_cnt[ing_ev_class]);

  c_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ing_req_valid && !arb_ing_req_ready);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) req_buf_level == 4'd8);

endmodule

bind vh_ing vh_ing_chk u_chk (
    .*,
    .req_owed(u_req_crd.credit_owed),
    .req_given(u_req_crd.credit_given),
    .req_started(u_req_crd.credit_started),
    .snp_owed(u_snp_crd.credit_owed),
    .snp_given(u_snp_crd.credit_given),
    .rsp_owed(u_rsp_crd.credit_owed),
    .rsp_given(u_rsp_crd.credit_given),
    .dat_owed(u_dat_crd.credit_owed),
    .dat_given(u_dat_crd.credit_given)
);

`default_nettype wire

// Egress channel checks: credit counter and producer handshake
`default_nettype none
module vh_egr_chk #(
    parameter W = 8
) (
    input wire         clk,
    input wire         rst_n,
    input wire         crd_rst_n,
    input wire         chan_in_valid,
    input wire         chan_in_ready,
    input wire [W-1:0] chan_in_flit,
    input wire         chan_out_valid,
    input wire [W-1:0] chan_out_flit,
    input wire         chan_out_crd,
    input wire [  3:0] chan_credit
);

  wire chan_send = chan_in_valid && chan_in_ready;

  a_send_needs_credit :
  assert property (@(posedge clk) disable iff (!crd_rst_n) chan_send |-> (chan_credit != 4'd0));

  a_ready_is_credit :
  assert property (@(posedge clk) disable iff (!crd_rst_n) chan_in_ready == (chan_credit != 4'd0));

  // Every credit counts from the first edge after rst_n rises, also under the internal reset
  a_credit_step :
  assert property (@(posedge clk) disable iff (!crd_rst_n) ##1 (chan_credit == (($past(
      chan_credit
  ) == 4'd15 && $past(
      chan_out_crd
  ) && !$past(
      chan_send
  )) ? 4'd15 : $past(
      chan_credit
  ) + ($past(
      chan_out_crd
  ) ? 4'd1 : 4'd0) - ($past(
      chan_send
  ) ? 4'd1 : 4'd0))));

  a_no_send_in_reset :
  assert property (@(posedge clk) disable iff (!crd_rst_n) !rst_n |-> !chan_send);

  a_out_follows_send :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (chan_out_valid == $past(chan_send)));

  a_out_flit :
  assert property (@(posedge clk) disable iff (!rst_n) chan_send |=> chan_out_flit == $past(
      chan_in_flit
  ));

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_in_valid && !chan_in_ready |=> chan_in_valid && $stable(
      chan_in_flit
  ));

  c_credit_full :
  cover property (@(posedge clk) disable iff (!rst_n) chan_credit == 4'd15 && chan_out_crd);

  c_credit_in_reset :
  cover property (@(posedge clk) disable iff (!crd_rst_n) !rst_n && chan_out_crd);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) chan_send ##1 chan_send ##1 chan_send);

endmodule

bind vh_egr_chan vh_egr_chk #(.W(W)) u_chk (.*);

`default_nettype wire

// APB4 protocol checks on the register port
`default_nettype none
module vh_regs_chk (
    input wire clk,
    input wire rst_n,

    input wire        apb_psel,
    input wire        apb_penable,
    input wire        apb_pwrite,
    input wire [11:0] apb_paddr,
    input wire [31:0] apb_pwdata,
    input wire [ 3:0] apb_pstrb,
    input wire        apb_pready,
    input wire        apb_pslverr,
    input wire        reg_ras_valid,
    input wire [15:0] cfg_grant_reclaim,
    input wire [ 7:0] cfg_qos_aging,
    input wire [ 3:0] cfg_bi_timeout
);

  // Requester side
  a_enable_needs_sel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      apb_penable
  ) |-> $past(
      apb_psel && !apb_penable
  ));

  a_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable
      && $stable(
      {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb}
  ));

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready |=> !apb_penable);

  // Reset has reached the flops. A reset that is low from time zero never falls in
  // simulation, and the flops then keep their random start values until the first clock edge.
  reg reset_taken = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_taken <= 1'b1;
  end

  // Completer side
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_taken |-> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // Floors kept by every write
  a_aging_floor :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_qos_aging != 8'd0);

  a_reclaim_floor :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_grant_reclaim >= 16'h0100);

  a_bi_timeout_floor :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_bi_timeout >= 4'd3);

  a_ras_once :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ras_valid |=> !reg_ras_valid);

endmodule

bind vh_regs vh_regs_chk u_chk (.*);

`default_nettype wire

// Exclusive monitor checks: P4 command rules, monitor updates, and the P3 answer
`default_nettype none
module vh_excl_chk (
    input wire clk,
    input wire rst_n,

    input wire        dir_p1_valid,
    input wire [36:0] dir_p1_sla,
    input wire [ 6:0] dir_p1_src,
    input wire        dir_p4_valid,
    input wire [36:0] dir_p4_sla,
    input wire        dir_p4_excl_set_valid,
    input wire [ 5:0] dir_p4_excl_set_rq,
    input wire        dir_p4_excl_clr_valid,
    input wire        excl_p3_ok,

    // Internal state
    input wire [     39:0] monitor_valid,
    input wire [40*37-1:0] monitor_sla,
    input wire             p4_set,
    input wire             p4_clear
);

  localparam RQ_N = 40;

  a_set_in_p4 :
  assert property (@(posedge clk) disable iff (!rst_n) dir_p4_excl_set_valid |-> dir_p4_valid);

  a_clr_in_p4 :
  assert property (@(posedge clk) disable iff (!rst_n) dir_p4_excl_clr_valid |-> dir_p4_valid);

  a_set_rq :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_excl_set_valid |-> dir_p4_excl_set_rq < RQ_N);

  // The requester of the op now in P3 and its line
  logic [6:0] p2_src, p3_src;
  logic [36:0] p2_sla, p3_sla;
  logic p2_valid, p3_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      p2_valid <= dir_p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    p2_src <= dir_p1_src;
    p2_sla <= dir_p1_sla;
    p3_src <= p2_src;
    p3_sla <= p2_sla;
  end

  // With the set interlock, no P4 clear in the same cycle touches the P3 op's line
  a_p3_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      p3_valid && !(p4_clear && dir_p4_sla == p3_sla) |->
      excl_p3_ok == (p3_src < RQ_N && monitor_valid[p3_src] && monitor_sla[p3_src*37+:37] == p3_sla
      && !(p4_set && dir_p4_excl_set_rq == p3_src[5:0])));

  a_idle_no_ok :
  assert property (@(posedge clk) disable iff (!rst_n) !p3_valid |-> !excl_p3_ok);

  genvar m;
  generate
    for (m = 0; m < RQ_N; m = m + 1) begin : g_mon
      a_set_loads :
      assert property (@(posedge clk) disable iff (!rst_n)
          p4_set && dir_p4_excl_set_rq == m |=> monitor_valid[m]
          && monitor_sla[m*37+:37] == $past(
          dir_p4_sla
      ));

      a_clr_drops :
      assert property (@(posedge clk) disable iff (!rst_n)
          p4_clear && !(p4_set && dir_p4_excl_set_rq == m) && monitor_sla[m*37+:37] == dir_p4_sla
          |=> !monitor_valid[m]);

      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(p4_set && dir_p4_excl_set_rq == m) && !(p4_clear && monitor_sla[m*37+:37] == dir_p4_sla)
          |=> monitor_valid[m] == $past(
          monitor_valid[m]
      ));
    end
  endgenerate

endmodule

bind vh_excl vh_excl_chk u_chk (.*);

`default_nettype wire

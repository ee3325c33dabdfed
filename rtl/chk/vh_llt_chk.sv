// LLC tag pipeline checks
`default_nettype none
module vh_llt_chk #(
    parameter SET_W = 10
) (
    input wire             clk,
    input wire             rst_n,
    input wire [     15:0] dir_p2_pin_llt,
    input wire             dir_p4_valid,
    input wire [     36:0] dir_p4_sla,
    input wire [      1:0] dir_p4_llt_op,
    input wire             llt_p3_hit,
    input wire [      3:0] llt_p3_way,
    input wire             llt_p3_alloc_ok,
    input wire             llt_p3_victim_valid,
    input wire             llt_p3_victim_dirty,
    input wire             p3_valid,
    input wire [     15:0] p3_hitv,
    input wire [     31:0] p3_rrip,
    input wire [      1:0] p3_age,
    input wire             p4_valid,
    input wire [SET_W-1:0] p4_set,
    input wire             p4_hit,
    input wire [      3:0] p4_way,
    input wire             p4_op_live,
    input wire             ram_we,
    input wire [     15:0] p4_scrub_drop,
    input wire             p4_scrub,
    input wire [     15:0] ras_llt_scrub_drop
);

  localparam [1:0] AOP_ALLOC = 2'd2;

  reg [15:0] pin_p3;
  reg [15:0] pin_p4;

  always @(posedge clk) begin
    pin_p3 <= dir_p2_pin_llt;
    pin_p4 <= pin_p3;
  end

  // Array writes
  a_write_at_p4 :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> p4_valid);

  a_p4_same_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_valid |-> (p4_valid && dir_p4_sla[SET_W-1:0] == p4_set));

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid |-> $onehot0(p3_hitv));

  // Pinned ways
  a_p3_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_valid && !llt_p3_hit && llt_p3_alloc_ok) |-> !pin_p3[llt_p3_way]);

  a_alloc_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p4_op_live && dir_p4_llt_op == AOP_ALLOC && !p4_hit) |-> !pin_p4[p4_way]);

  // A scrub drop pass drops only unpinned ways that the RAS unit named
  a_scrub_drop_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p4_scrub_drop != 16'd0) |-> p4_scrub
      && ((p4_scrub_drop & (pin_p4 | ~ras_llt_scrub_drop)) == 16'd0));

  a_victim_dirty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) llt_p3_victim_dirty |-> llt_p3_victim_valid);

  // Aging brings the chosen victim exactly to the distant value
  a_age_reaches_distant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_valid && llt_p3_victim_valid) |-> (p3_rrip[llt_p3_way*2+:2] + p3_age == 2'd3));

endmodule

bind vh_llt vh_llt_chk #(
    .SET_W(SET_W)
) u_vh_llt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dir_p2_pin_llt(dir_p2_pin_llt),
    .dir_p4_valid(dir_p4_valid),
    .dir_p4_sla(dir_p4_sla),
    .dir_p4_llt_op(dir_p4_llt_op),
    .llt_p3_hit(llt_p3_hit),
    .llt_p3_way(llt_p3_way),
    .llt_p3_alloc_ok(llt_p3_alloc_ok),
    .llt_p3_victim_valid(llt_p3_victim_valid),
    .llt_p3_victim_dirty(llt_p3_victim_dirty),
    .p3_valid(p3_valid),
    .p3_hitv(p3_hitv),
    .p3_rrip(p3_rrip),
    .p3_age(p3_age),
    .p4_valid(p4_valid),
    .p4_set(p4_set),
    .p4_hit(p4_hit),
    .p4_way(p4_way),
    .p4_op_live(p4_op_live),
    .ram_we(ram_we),
    .p4_scrub_drop(p4_scrub_drop),
    .p4_scrub(p4_scrub),
    .ras_llt_scrub_drop(ras_llt_scrub_drop)
);

`default_nettype wire

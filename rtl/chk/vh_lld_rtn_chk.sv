// LLC data read-return checks: the write-back queue never overflows and holds the reads
`default_nettype none
module vh_lld_rtn_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       fix_load,
    input wire       fixq_pop,
    input wire [2:0] fixq_count,
    input wire       fix_hold,
    input wire       rd_start_valid
);

  localparam FIX_N = 4;

  a_fixq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_load |-> (fixq_count < FIX_N) || fixq_pop);

  a_fixq_count :
  assert property (@(posedge clk) disable iff (!rst_n) fixq_count <= FIX_N);

  a_fix_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n) fix_hold |-> !rd_start_valid);

  // A write-back never waits long, because no read starts meanwhile
  a_fixq_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fixq_count != 0) |-> ##[0:16] (fixq_count == 0));

endmodule

bind vh_lld_rtn vh_lld_rtn_chk u_chk (.*);

`default_nettype wire

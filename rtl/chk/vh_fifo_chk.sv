// FIFO handshake checks
module vh_fifo_chk #(
    parameter DEPTH = 4,
    parameter AW = 2
) (
    input wire        clk,
    input wire        rst_n,
    input wire        fifo_in_valid,
    input wire        fifo_in_ready,
    input wire        fifo_out_valid,
    input wire        fifo_out_ready,
    input wire [AW:0] fifo_level
);

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= DEPTH);

  a_full_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_level == DEPTH) |-> !fifo_in_ready);

  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_level == 0) |-> !fifo_out_valid);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (fifo_level == $past(
      fifo_level
  ) + ($past(
      fifo_in_valid && fifo_in_ready
  ) ? 1 : 0) - ($past(
      fifo_out_valid && fifo_out_ready
  ) ? 1 : 0)));

endmodule

bind vh_fifo vh_fifo_chk #(
    .DEPTH(DEPTH),
    .AW(AW)
) u_vh_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_in_valid(fifo_in_valid),
    .fifo_in_ready(fifo_in_ready),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_level(fifo_level)
);

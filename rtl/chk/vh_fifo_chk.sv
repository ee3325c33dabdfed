// FIFO handshake checks
`default_nettype none
module vh_fifo_chk #(
    parameter W = 8,
    parameter DEPTH = 4,
    parameter AW = 2
) (
    input wire         clk,
    input wire         rst_n,
    input wire         fifo_in_valid,
    input wire         fifo_in_ready,
    input wire [W-1:0] fifo_in_data,
    input wire         fifo_out_valid,
    input wire         fifo_out_ready,
    input wire [W-1:0] fifo_out_data,
    input wire [ AW:0] fifo_level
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

  // Reference queue: every word leaves once and in order
  logic [W-1:0] expect_data[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_data.delete();
    end else begin
      if (fifo_out_valid && fifo_out_ready && expect_data.size() != 0)
        void'(expect_data.pop_front());
      if (fifo_in_valid && fifo_in_ready) expect_data.push_back(fifo_in_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_out_valid |-> expect_data.size() != 0 && fifo_out_data == expect_data[0]);

  a_reference_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_level) == expect_data.size());

endmodule

bind vh_fifo vh_fifo_chk #(
    .W(W),
    .DEPTH(DEPTH),
    .AW(AW)
) u_vh_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_in_valid(fifo_in_valid),
    .fifo_in_ready(fifo_in_ready),
    .fifo_in_data(fifo_in_data),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_out_data(fifo_out_data),
    .fifo_level(fifo_level)
);

`default_nettype wire

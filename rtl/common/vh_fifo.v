// Flop FIFO with valid/ready on both sides
module vh_fifo #(
    parameter W = 8,
    parameter DEPTH = 4,
    parameter AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         fifo_in_valid,
    output wire         fifo_in_ready,
    input  wire [W-1:0] fifo_in_data,
    output wire         fifo_out_valid,
    input  wire         fifo_out_ready,
    output wire [W-1:0] fifo_out_data,
    output reg  [ AW:0] fifo_level
);

  reg [W-1:0] fifo_mem[0:DEPTH-1];
  reg [AW-1:0] fifo_wptr;
  reg [AW-1:0] fifo_rptr;

  wire fifo_push = fifo_in_valid && fifo_in_ready;
  wire fifo_pop = fifo_out_valid && fifo_out_ready;

  assign fifo_in_ready  = (fifo_level != DEPTH[AW:0]);
  assign fifo_out_valid = (fifo_level != {(AW + 1) {1'b0}});
  assign fifo_out_data  = fifo_mem[fifo_rptr];

  function [AW-1:0] ptr_inc;
    input [AW-1:0] ptr;
    begin
      ptr_inc = (ptr == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : ptr + 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wptr  <= {AW{1'b0}};
      fifo_rptr  <= {AW{1'b0}};
      fifo_level <= {(AW + 1) {1'b0}};
    end else begin
      if (fifo_push) fifo_wptr <= ptr_inc(fifo_wptr);
      if (fifo_pop) fifo_rptr <= ptr_inc(fifo_rptr);
      if (fifo_push && !fifo_pop) fifo_level <= fifo_level + 1'b1;
      else if (fifo_pop && !fifo_push) fifo_level <= fifo_level - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) fifo_mem[fifo_wptr] <= fifo_in_data;
  end

endmodule

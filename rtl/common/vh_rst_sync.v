// Reset synchronizer: asserts at once, releases two clocks after the input
module vh_rst_sync (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  // The flops assert asynchronously and release synchronously, as a reset synchronizer must
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] rst_sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) rst_sync_q <= 2'b00;
    else rst_sync_q <= {rst_sync_q[0], 1'b1};
  end

  assign rst_sync_n = rst_sync_q[1];

endmodule

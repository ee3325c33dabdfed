// FIFO against a shift-register reference: order, no loss, no duplicate
module vh_fifo_formal #(
    parameter W = 3,
    parameter DEPTH = 3
) (
    input wire         clk,
    input wire         rst_n,
    input wire         fifo_in_valid,
    input wire [W-1:0] fifo_in_data,
    input wire         fifo_out_ready
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  wire         fifo_in_ready;
  wire         fifo_out_valid;
  wire [W-1:0] fifo_out_data;
  wire [ AW:0] fifo_level;

  vh_fifo #(
      .W(W),
      .DEPTH(DEPTH)
  ) u_dut (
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

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Reference queue, head at entry 0
  reg [W-1:0] ref_data[0:DEPTH-1];
  reg [AW:0] ref_count;

  wire ref_push = fifo_in_valid && fifo_in_ready;
  wire ref_pop = fifo_out_valid && fifo_out_ready;

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= {(AW + 1) {1'b0}};
    end else begin
      if (ref_pop) for (k = 0; k < DEPTH - 1; k = k + 1) ref_data[k] <= ref_data[k+1];
      if (ref_push) ref_data[ref_count-(ref_pop?1 : 0)] <= fifo_in_data;
      ref_count <= ref_count + (ref_push ? 1 : 0) - (ref_pop ? 1 : 0);
    end
  end

  // Stored words, oldest first from the read pointer
  reg store_ok;
  integer pos;
  always @* begin
    store_ok = 1'b1;
    for (k = 0; k < DEPTH; k = k + 1) begin
      pos = (u_dut.fifo_rptr + k) % DEPTH;
      if (k < ref_count && u_dut.fifo_mem[pos] != ref_data[k]) store_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_fifo_level : assert (fifo_level == ref_count && ref_count <= DEPTH);
      a_fifo_ready : assert (fifo_in_ready == (ref_count != DEPTH));
      a_fifo_valid : assert (fifo_out_valid == (ref_count != 0));
      a_fifo_order : assert (!fifo_out_valid || fifo_out_data == ref_data[0]);
      a_fifo_store : assert (store_ok);
      a_fifo_ptrs :
      assert (u_dut.fifo_rptr < DEPTH && u_dut.fifo_wptr == (u_dut.fifo_rptr + ref_count) % DEPTH);
    end
  end

endmodule

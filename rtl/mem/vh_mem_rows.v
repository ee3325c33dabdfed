// Address rows of the memory interface. A read's line sits in a row from its P4 cycle until its
// slot sees RLAST, or until it is served or detached before AR. We take the lowest free row,
// and up to four rows come back in one cycle. This copy of the rows feeds AR and is read only
// when AR loads, so its output holds ARADDR while ARVALID waits. The event unit keeps a second
// copy with a read port of its own.
`include "vh_widths.vh"

module vh_mem_rows (
    input wire clk,
    input wire rst_n,

    input  wire                     row_take,
    input  wire [   `VH_LINE_W-1:0] row_line,
    output wire [`VH_MEM_ROW_W-1:0] row_new,
    output wire                     row_any,

    input wire                     row_serve_free,
    input wire [`VH_MEM_ROW_W-1:0] row_serve,
    input wire                     row_detach_free,
    input wire [`VH_MEM_ROW_W-1:0] row_detach,
    input wire                     row_replace_free,
    input wire [`VH_MEM_ROW_W-1:0] row_replace,
    input wire                     row_last_free,
    input wire [`VH_MEM_ROW_W-1:0] row_last,

    input  wire                     ar_issue,
    input  wire [`VH_MEM_ROW_W-1:0] ar_row,
    output wire [   `VH_LINE_W-1:0] ar_line
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // One-hot decode built from two predecoded halves, which is far smaller than comparing the
  // index against every constant
  function [VH_MEM_ROW_N-1:0] row_hot;
    input [VH_MEM_ROW_W-1:0] row;
    reg [7:0] high;
    reg [15:0] low;
    integer r;
    begin
      high = 8'd1 << row[6:4];
      low  = 16'd1 << row[3:0];
      for (r = 0; r < VH_MEM_ROW_N; r = r + 1) row_hot[r] = high[r/16] && low[r%16];
    end
  endfunction

  reg  [VH_MEM_ROW_N-1:0] row_free;

  // Only the index of the free row is used, not its one-hot form
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VH_MEM_ROW_N-1:0] row_new_hot;
  /* verilator lint_on UNUSEDSIGNAL */
  vh_ffs #(
      .N (VH_MEM_ROW_N),
      .IW(VH_MEM_ROW_W)
  ) u_row_free (
      .ffs_in(row_free),
      .ffs_onehot(row_new_hot),
      .ffs_idx(row_new),
      .ffs_any(row_any)
  );

  wire [VH_MEM_ROW_N-1:0] row_release = (row_serve_free ? row_hot(
      row_serve
  ) : {VH_MEM_ROW_N{1'b0}}) | (row_detach_free ? row_hot(
      row_detach
  ) : {VH_MEM_ROW_N{1'b0}}) | (row_replace_free ? row_hot(
      row_replace
  ) : {VH_MEM_ROW_N{1'b0}}) | (row_last_free ? row_hot(
      row_last
  ) : {VH_MEM_ROW_N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_free <= {VH_MEM_ROW_N{1'b1}};
    end else begin
      row_free <= (row_free | row_release) & ~(row_take ? row_hot(row_new) : {VH_MEM_ROW_N{1'b0}});
    end
  end

  vh_ram_1r1w #(
      .DEPTH(VH_MEM_ROW_N),
      .WIDTH(VH_LINE_W)
  ) u_ar_rows (
      .clk(clk),
      .ram_re(ar_issue),
      .ram_raddr(ar_row),
      .ram_rdata(ar_line),
      .ram_we(row_take),
      .ram_waddr(row_new),
      .ram_wdata(row_line)
  );

endmodule

// Lowest set bit as one-hot and index
module vh_ffs #(
    parameter N  = 8,
    parameter IW = (N > 1) ? $clog2(N) : 1
) (
    input  wire [ N-1:0] ffs_in,
    output wire [ N-1:0] ffs_onehot,
    output reg  [IW-1:0] ffs_idx,
    output wire          ffs_any
);

  assign ffs_onehot = ffs_in & ~(ffs_in - 1'b1);
  assign ffs_any = |ffs_in;

  integer k;
  always @* begin
    ffs_idx = {IW{1'b0}};
    for (k = N - 1; k >= 0; k = k - 1) if (ffs_in[k]) ffs_idx = k[IW-1:0];
  end

endmodule

// Lowest set bit as one-hot and index, with a log-depth prefix OR
module vh_ffs #(
    parameter N  = 8,
    parameter IW = (N > 1) ? $clog2(N) : 1
) (
    input  wire [ N-1:0] ffs_in,
    output wire [ N-1:0] ffs_onehot,
    output reg  [IW-1:0] ffs_idx,
    output wire          ffs_any
);

  // Set bits at or below each position
  reg [N-1:0] ffs_seen;

  always @* begin : b_seen
    integer s;
    ffs_seen = ffs_in;
    for (s = 1; s < N; s = s * 2) ffs_seen = ffs_seen | (ffs_seen << s);
  end

  assign ffs_onehot = ffs_in & ~(ffs_seen << 1);
  assign ffs_any = |ffs_in;

  // Index as an OR of the one-hot bits
  always @* begin : b_idx
    integer b;
    integer k;
    reg [N-1:0] mask;
    for (b = 0; b < IW; b = b + 1) begin
      for (k = 0; k < N; k = k + 1) mask[k] = ((k >> b) & 1) != 0;
      ffs_idx[b] = |(ffs_onehot & mask);
    end
  end

endmodule

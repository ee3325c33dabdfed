// Extended Hamming encoder; check word is {overall parity, Hamming bits}
module vh_secded_enc #(
    parameter DW = 64,
    parameter CW = 8
) (
    input  wire [DW-1:0] enc_data_i,
    output wire [CW-1:0] enc_check_o
);

  localparam R = CW - 1;

  function integer data_pos;
    input integer d;
    integer p;
    integer n;
    begin
      p = 0;
      n = -1;
      while (n < d) begin
        p = p + 1;
        if ((p & (p - 1)) != 0) n = n + 1;
      end
      data_pos = p;
    end
  endfunction

  function [DW-1:0] col_mask;
    input integer bit_i;
    integer d;
    begin
      for (d = 0; d < DW; d = d + 1) col_mask[d] = ((data_pos(d) >> bit_i) & 1) != 0;
    end
  endfunction

  wire [R-1:0] enc_ham;

  genvar gi;
  generate
    for (gi = 0; gi < R; gi = gi + 1) begin : g_chk
      localparam [DW-1:0] MASK = col_mask(gi);
      assign enc_ham[gi] = ^(enc_data_i & MASK);
    end
  endgenerate

  assign enc_check_o = {(^enc_data_i) ^ (^enc_ham), enc_ham};

endmodule

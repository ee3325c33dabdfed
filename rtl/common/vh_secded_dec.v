// Extended Hamming decoder: corrects one bit, flags two
module vh_secded_dec #(
    parameter DW = 64,
    parameter CW = 8
) (
    input  wire [DW-1:0] dec_data_i,
    input  wire [CW-1:0] dec_check_i,
    output wire [DW-1:0] dec_data_o,
    output wire          dec_ce_o,
    output wire          dec_ue_o,
    output wire [CW-1:0] dec_syndrome_o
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

  wire [ R-1:0] dec_syn;
  wire          dec_parity;
  wire [DW-1:0] dec_flip;

  genvar gi;
  generate
    for (gi = 0; gi < R; gi = gi + 1) begin : g_syn
      localparam [DW-1:0] MASK = col_mask(gi);
      assign dec_syn[gi] = dec_check_i[gi] ^ (^(dec_data_i & MASK));
    end
  endgenerate

  assign dec_parity = (^dec_data_i) ^ (^dec_check_i);

  // A single error sets the overall parity; a zero syndrome then means the parity bit itself
  generate
    for (gi = 0; gi < DW; gi = gi + 1) begin : g_fix
      localparam integer POS = data_pos(gi);
      assign dec_flip[gi] = dec_parity && (dec_syn == POS[R-1:0]);
    end
  endgenerate

  assign dec_data_o     = dec_data_i ^ dec_flip;
  assign dec_ce_o       = dec_parity;
  assign dec_ue_o       = !dec_parity && (dec_syn != {R{1'b0}});
  assign dec_syndrome_o = {dec_parity, dec_syn};

endmodule

// SECDED encode of one data beat, each 64-bit chunk coded together with its poison bit
`include "vh_widths.vh"

module vh_secded_beat_enc (
    input  wire [ `VH_BEAT_W-1:0] beat_data_i,
    input  wire [  `VH_PSN_W-1:0] beat_poison_i,
    output wire [`VH_BEAT_CW-1:0] beat_coded_o
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  genvar gc;
  generate
    for (gc = 0; gc < VH_CHUNK_N; gc = gc + 1) begin : g_chunk
      wire [VH_ECC_W-1:0] check;
      vh_secded_enc #(
          .DW(VH_CHUNK_W + 1),
          .CW(VH_ECC_W)
      ) u_enc (
          .enc_data_i ({beat_poison_i[gc], beat_data_i[gc*VH_CHUNK_W+:VH_CHUNK_W]}),
          .enc_check_o(check)
      );
      assign beat_coded_o[gc*VH_CHUNK_CW+:VH_CHUNK_CW] = {
        check, beat_poison_i[gc], beat_data_i[gc*VH_CHUNK_W+:VH_CHUNK_W]
      };
    end
  endgenerate

endmodule

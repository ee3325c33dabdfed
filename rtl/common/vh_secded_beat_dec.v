// SECDED decode of one coded beat; the poison output is the stored bit after correction
`include "vh_widths.vh"

module vh_secded_beat_dec (
    input wire [`VH_BEAT_CW-1:0] beat_coded_i,
    output wire [`VH_BEAT_W-1:0] beat_data_o,
    output wire [`VH_PSN_W-1:0] beat_poison_o,
    output wire [`VH_CHUNK_N-1:0] beat_ce_o,
    output wire [`VH_CHUNK_N-1:0] beat_ue_o,
    output wire [`VH_CHUNK_N*`VH_ECC_W-1:0] beat_syndrome_o
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  genvar gc;
  generate
    for (gc = 0; gc < VH_CHUNK_N; gc = gc + 1) begin : g_chunk
      wire [VH_CHUNK_CW-1:0] chunk = beat_coded_i[gc*VH_CHUNK_CW+:VH_CHUNK_CW];
      wire [VH_CHUNK_W:0] fixed;
      vh_secded_dec #(
          .DW(VH_CHUNK_W + 1),
          .CW(VH_ECC_W)
      ) u_dec (
          .dec_data_i(chunk[VH_CHUNK_W:0]),
          .dec_check_i(chunk[VH_CHUNK_CW-1:VH_CHUNK_W+1]),
          .dec_data_o(fixed),
          .dec_ce_o(beat_ce_o[gc]),
          .dec_ue_o(beat_ue_o[gc]),
          .dec_syndrome_o(beat_syndrome_o[gc*VH_ECC_W+:VH_ECC_W])
      );
      assign beat_data_o[gc*VH_CHUNK_W+:VH_CHUNK_W] = fixed[VH_CHUNK_W-1:0];
      assign beat_poison_o[gc] = fixed[VH_CHUNK_W];
    end
  endgenerate

endmodule

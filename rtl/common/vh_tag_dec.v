// One way of a tag array: SECDED decode and compare against the looked-up tag
module vh_tag_dec #(
    parameter TAG_W = 27,
    parameter DW = 28,
    parameter CW = 7,
    parameter VALID_BIT = 27
) (
    input  wire [DW+CW-1:0] tag_word,
    input  wire [TAG_W-1:0] tag_look,
    output wire [   DW-1:0] tag_data,
    output wire             tag_ce,
    output wire             tag_ue,
    output wire [   CW-1:0] tag_syndrome,
    output wire             tag_match
);

  vh_secded_dec #(
      .DW(DW),
      .CW(CW)
  ) u_dec (
      .dec_data_i(tag_word[DW-1:0]),
      .dec_check_i(tag_word[DW+:CW]),
      .dec_data_o(tag_data),
      .dec_ce_o(tag_ce),
      .dec_ue_o(tag_ue),
      .dec_syndrome_o(tag_syndrome)
  );

  // Valid and equal on the corrected word; the caller drops an uncorrectable one
  assign tag_match = tag_data[VALID_BIT] && (tag_data[TAG_W-1:0] == tag_look);

endmodule

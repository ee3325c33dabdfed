// Snoop filter P2 decode of one way: both tag copies and the state word, the tag compare, the
// sharer class used by replacement, and the error flags for the log. A tag is read from copy A
// unless that copy is uncorrectable, and the way is lost only when both copies are.
module vh_sf_way #(
    parameter TAG_W = 27,
    parameter TC_W  = 7,
    parameter SD_W  = 40,
    parameter SC_W  = 7
) (
    input wire [TAG_W+1+TC_W-1:0] way_tag_a,
    input wire [TAG_W+1+TC_W-1:0] way_tag_b,
    input wire [   SD_W+SC_W-1:0] way_state,
    input wire [       TAG_W-1:0] way_look_tag,
    input wire                    way_check,

    output wire [ TAG_W:0] way_tagw,
    output wire [SD_W-1:0] way_statew,
    output wire            way_hit,
    output wire [     1:0] way_class,
    output wire            way_tag_fix,
    output wire            way_tag_ue,
    output wire            way_state_ce,
    output wire            way_state_ue_valid,
    output wire            way_state_ue_free,
    output wire            way_err,
    output wire [     2:0] way_err_word,
    output wire [     7:0] way_err_syn
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TD_W = TAG_W + 1;
  localparam SD_OWN_LSB = VH_CORE_N;
  localparam SD_ST_LSB = VH_CORE_N + VH_CORE_W;

  // Event info word fields
  localparam [2:0] EW_TAG_A = 3'd0;
  localparam [2:0] EW_TAG_B = 3'd1;
  localparam [2:0] EW_STATE = 3'd2;

  // Sharer class: 0, 1, 2 to 3, 4 or more holders
  function [1:0] holder_class;
    input [SD_ST_LSB+1:0] word;
    reg [VH_CORE_N-1:0] holders;
    integer n;
    integer c;
    begin
      holders = word[VH_CORE_N-1:0];
      if (word[SD_ST_LSB+:2] == VH_SF_U || word[SD_ST_LSB+:2] == VH_SF_O)
        holders[word[SD_OWN_LSB+:VH_CORE_W]] = 1'b1;
      c = 0;
      for (n = 0; n < VH_CORE_N; n = n + 1) c = c + {31'd0, holders[n]};
      if (c == 0) holder_class = 2'd0;
      else if (c == 1) holder_class = 2'd1;
      else if (c < 4) holder_class = 2'd2;
      else holder_class = 2'd3;
    end
  endfunction

  wire [TD_W-1:0] a_data;
  wire a_ce;
  wire a_ue;
  wire [TC_W-1:0] a_syn;
  wire [TD_W-1:0] b_data;
  wire b_ce;
  wire b_ue;
  wire [TC_W-1:0] b_syn;
  // The chosen copy is compared once below, so the per-copy compares are left unused and
  // synthesis drops them
  /* verilator lint_off UNUSEDSIGNAL */
  wire a_match;
  wire b_match;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SD_W-1:0] s_data;
  wire s_ce;
  wire s_ue;
  wire [SC_W-1:0] s_syn;

  vh_tag_dec #(
      .TAG_W(TAG_W),
      .DW(TD_W),
      .CW(TC_W),
      .VALID_BIT(TAG_W)
  ) u_dec_tag_a (
      .tag_word(way_tag_a),
      .tag_look(way_look_tag),
      .tag_data(a_data),
      .tag_ce(a_ce),
      .tag_ue(a_ue),
      .tag_syndrome(a_syn),
      .tag_match(a_match)
  );

  vh_tag_dec #(
      .TAG_W(TAG_W),
      .DW(TD_W),
      .CW(TC_W),
      .VALID_BIT(TAG_W)
  ) u_dec_tag_b (
      .tag_word(way_tag_b),
      .tag_look(way_look_tag),
      .tag_data(b_data),
      .tag_ce(b_ce),
      .tag_ue(b_ue),
      .tag_syndrome(b_syn),
      .tag_match(b_match)
  );

  vh_secded_dec #(
      .DW(SD_W),
      .CW(SC_W)
  ) u_dec_state (
      .dec_data_i(way_state[SD_W-1:0]),
      .dec_check_i(way_state[SD_W+:SC_W]),
      .dec_data_o(s_data),
      .dec_ce_o(s_ce),
      .dec_ue_o(s_ue),
      .dec_syndrome_o(s_syn)
  );

  wire tag_lost = way_check && a_ue && b_ue;
  wire [TD_W-1:0] tag_use = a_ue ? b_data : a_data;
  wire way_valid = tag_use[TAG_W] && !tag_lost;
  wire state_lost = way_check && s_ue;

  assign way_tagw = {way_valid, tag_use[TAG_W-1:0]};
  assign way_statew = state_lost ? {SD_W{1'b0}} : s_data;
  assign way_hit = way_valid && !state_lost && (tag_use[TAG_W-1:0] == way_look_tag);
  assign way_class = holder_class(s_data[SD_ST_LSB+1:0]);
  assign way_tag_fix = way_check && (a_ce || b_ce || a_ue || b_ue) && !tag_lost;
  assign way_tag_ue = tag_lost;
  assign way_state_ce = way_check && s_ce;
  assign way_state_ue_valid = state_lost && way_valid;
  assign way_state_ue_free = state_lost && !way_valid && !tag_lost;
  assign way_err = way_check && (a_ce || a_ue || b_ce || b_ue || s_ce || s_ue);
  assign way_err_word = (a_ce || a_ue) ? EW_TAG_A : (b_ce || b_ue) ? EW_TAG_B : EW_STATE;
  assign way_err_syn = (a_ce || a_ue) ? {{(8 - TC_W) {1'b0}}, a_syn} :
      (b_ce || b_ue) ? {{(8 - TC_W) {1'b0}}, b_syn} : {{(8 - SC_W) {1'b0}}, s_syn};

endmodule

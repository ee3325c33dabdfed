// Snoop filter P4 row: applies the pass's command, reinstall or recovery to the row read in P1
// and codes every word for the whole-row write. Each way is rewritten from its P2 value, so a
// pass also writes back every corrected word. Everything that does not depend on the tracker's
// P4 command is settled from registers first, and the command only picks between a way's base
// word and the new or cleared word before the check bits are made.
`include "vh_widths.vh"

module vh_sf_row #(
    parameter TAG_W = 27,
    parameter TC_W  = 7,
    parameter SD_W  = 40,
    parameter SC_W  = 7,
    parameter WAYS  = 16,
    parameter PC_W  = 5
) (
    input wire                      row_init,
    input wire                      row_recover,
    input wire [          WAYS-1:0] row_tag_ue,
    input wire                      row_rec,
    input wire [     `VH_WAY_W-1:0] row_rec_way,
    input wire [          WAYS-1:0] row_state_bad,
    input wire                      row_re,
    input wire [     `VH_WAY_W-1:0] row_re_way,
    input wire [         TAG_W-1:0] row_re_tag,
    input wire [          SD_W-1:0] row_re_state,
    input wire [          WAYS-1:0] row_target,
    input wire                      row_hit,
    input wire                      row_live,
    input wire [     `VH_AOP_W-1:0] row_op,
    input wire [         TAG_W-1:0] row_new_tag,
    input wire [          SD_W-1:0] row_new_state,
    input wire                      row_touch,
    input wire [     `VH_WAY_W-1:0] row_touch_way,
    input wire [WAYS*(TAG_W+1)-1:0] row_tagw,
    input wire [     WAYS*SD_W-1:0] row_statew,
    input wire [          WAYS-2:0] row_plru,

    output wire [WAYS*(TAG_W+1+TC_W)-1:0] row_tag_wdata,
    output wire [   WAYS*(SD_W+SC_W)-1:0] row_state_wdata,
    output wire [        WAYS-1+PC_W-1:0] row_plru_wdata
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TD_W = TAG_W + 1;
  localparam TW_W = TD_W + TC_W;
  localparam SW_W = SD_W + SC_W;
  localparam SD_ST_LSB = VH_CORE_N + VH_CORE_W;
  localparam PD_W = WAYS - 1;

  // Point every node on the way's path away from it
  function [PD_W-1:0] plru_touch;
    input [PD_W-1:0] tree;
    input [3:0] way;
    begin
      plru_touch = tree;
      plru_touch[0] = !way[3];
      plru_touch[4'd1+{3'd0, way[3]}] = !way[2];
      plru_touch[4'd3+{2'd0, way[3:2]}] = !way[1];
      plru_touch[4'd7+{1'd0, way[3:1]}] = !way[0];
    end
  endfunction

  // Base row: init, recovery or reinstall, else the P2 row
  reg [WAYS*TD_W-1:0] base_tagw;
  reg [WAYS*SD_W-1:0] base_statew;
  reg [TD_W-1:0] way_t;
  reg [SD_W-1:0] way_s;
  integer w;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_t = row_tagw[w*TD_W+:TD_W];
      way_s = row_statew[w*SD_W+:SD_W];

      if (row_init) begin
        way_t = {TD_W{1'b0}};
        way_s = {SD_W{1'b0}};
      end else if (row_recover) begin
        if (row_tag_ue[w] || (row_rec && row_rec_way == w[3:0])) begin
          way_t = {TD_W{1'b0}};
          way_s = {SD_W{1'b0}};
        end
      end else if (row_re) begin
        if (row_re_way == w[3:0]) begin
          way_t = {1'b1, row_re_tag};
          way_s = row_re_state;
        end
      end

      base_tagw[w*TD_W+:TD_W]   = way_t;
      base_statew[w*SD_W+:SD_W] = way_s;
    end
  end

  // Command decode, shared by every way
  wire new_inv = row_new_state[SD_ST_LSB+:2] == VH_SF_I;
  wire op_alloc = row_live && (row_op == VH_AOP_ALLOC);
  wire op_clear = row_live && row_hit && ((row_op == VH_AOP_INV) || (row_op == VH_AOP_UPD &&
      new_inv));
  wire op_new_state = row_live && !new_inv && ((row_op == VH_AOP_ALLOC) || (row_op == VH_AOP_UPD &&
      row_hit));
  wire op_zero_state = op_clear || (op_alloc && new_inv);

  wire [PD_W-1:0] base_plru = row_init ? {PD_W{1'b0}} : row_plru;
  wire [PD_W-1:0] touched_plru = plru_touch(row_plru, row_touch_way);
  wire [PD_W-1:0] out_plru = row_touch ? touched_plru : base_plru;

  // Per-way select and check bits
  genvar gi;
  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_enc
      wire [TD_W-1:0] keep_t = base_tagw[gi*TD_W+:TD_W];
      wire [SD_W-1:0] keep_s = base_statew[gi*SD_W+:SD_W];
      wire [TD_W-1:0] out_t;
      wire [SD_W-1:0] out_s;
      wire [TC_W-1:0] t_chk;
      wire [SC_W-1:0] s_chk;

      assign out_t = (row_target[gi] && op_alloc) ? {!new_inv, row_new_tag} :
          (row_target[gi] && op_clear) ? {1'b0, keep_t[TAG_W-1:0]} : keep_t;
      assign out_s = (row_target[gi] && op_new_state) ? row_new_state :
          (row_target[gi] && op_zero_state) ? {SD_W{1'b0}} : keep_s;

      vh_secded_enc #(
          .DW(TD_W),
          .CW(TC_W)
      ) u_enc_tag (
          .enc_data_i (out_t),
          .enc_check_o(t_chk)
      );

      vh_secded_enc #(
          .DW(SD_W),
          .CW(SC_W)
      ) u_enc_state (
          .enc_data_i (out_s),
          .enc_check_o(s_chk)
      );

      assign row_tag_wdata[gi*TW_W+:TW_W] = {t_chk, out_t};
      // A lost state word not recovered in this pass is written back with two check bits
      // flipped, so it stays uncorrectable instead of reading as a clean invalid state.
      wire [SC_W-1:0] s_spoil = (row_state_bad[gi] && !row_init) ? {{(SC_W - 2) {1'b0}}, 2'b11} :
          {SC_W{1'b0}};

      assign row_state_wdata[gi*SW_W+:SW_W] = {s_chk ^ s_spoil, out_s};
    end
  endgenerate

  wire [PC_W-1:0] plru_chk;

  vh_secded_enc #(
      .DW(PD_W),
      .CW(PC_W)
  ) u_enc_plru (
      .enc_data_i (out_plru),
      .enc_check_o(plru_chk)
  );

  assign row_plru_wdata = {plru_chk, out_plru};

endmodule

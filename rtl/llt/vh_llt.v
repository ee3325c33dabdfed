// LLC tag pipeline: 16-way sets of {dirty, valid, tag} words with a 2-bit SRRIP value per way.
// A directory op reads its whole set in P1, decodes and compares every way in P2, picks the hit
// and the victim in P3 and writes the whole row back in P4. Victims are an invalid way, else an
// unpinned way at the distant value 3; when none is there we age all unpinned ways in one step.
// The P4 of a scrub pass hands the valid unpinned ways of its set to the data array and keeps
// their tags, so that a second pass can drop a clean way whose data turned out uncorrectable.
`include "vh_widths.vh"

module vh_llt #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // P1 and P2
    input wire                 dir_p1_valid,
    input wire [`VH_OPK_W-1:0] dir_p1_kind,
    input wire [`VH_SLA_W-1:0] dir_p1_sla,
    input wire [`VH_WAY_N-1:0] dir_p2_pin_llt,

    // P3
    output wire                 llt_p3_hit,
    output wire [`VH_WAY_W-1:0] llt_p3_way,
    output wire                 llt_p3_dirty,
    output wire                 llt_p3_alloc_ok,
    output wire                 llt_p3_victim_valid,
    output wire                 llt_p3_victim_dirty,
    output wire [`VH_SLA_W-1:0] llt_p3_victim_sla,
    output wire                 llt_p3_replay,

    // P4
    input wire                 dir_p4_valid,
    input wire [`VH_OPK_W-1:0] dir_p4_kind,
    // The set of the P4 row comes from the unit's own P4 register, so only the tag is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_SLA_W-1:0] dir_p4_sla,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_AOP_W-1:0] dir_p4_llt_op,
    input wire                 dir_p4_llt_dirty,

    // Dirty copy of the line the SF reinstalls in this P4
    input  wire [36-SET_W:0] sf_p4_re_tag,
    output wire              llt_p4_re_dirty,

    // Scrub: ways to drop, held by the RAS unit while its pass is in flight, and the data part
    input  wire [`VH_WAY_N-1:0] ras_llt_scrub_drop,
    output reg                  llt_lld_scrub_valid,
    output reg  [    SET_W-1:0] llt_lld_scrub_set,
    output reg  [`VH_WAY_N-1:0] llt_lld_scrub_ways,
    output reg  [`VH_WAY_N-1:0] llt_lld_scrub_dirty,

    // RAS
    output reg                     llt_ev_valid,
    output reg [     `VH_EV_W-1:0] llt_ev_class,
    output reg [     `VH_PA_W-1:0] llt_ev_addr,
    output reg [   `VH_NODE_W-1:0] llt_ev_node,
    output reg [`VH_EV_INFO_W-1:0] llt_ev_info,
    output reg [     `VH_EV_N-1:0] llt_ev_cnt
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  function integer secded_cw;
    input integer dw;
    integer r;
    begin
      r = 1;
      while ((1 << r) < dw + r + 1) r = r + 1;
      secded_cw = r + 1;
    end
  endfunction

  function [3:0] first_of16;
    input [15:0] vec;
    integer n;
    begin
      first_of16 = 4'd0;
      for (n = 15; n >= 0; n = n - 1) if (vec[n]) first_of16 = n[3:0];
    end
  endfunction

  localparam TAG_W = VH_SLA_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam WAYS = VH_WAY_N;

  // Tag word {dirty, valid, tag}
  localparam TD_W = TAG_W + 2;
  localparam TC_W = secded_cw(TD_W);
  localparam TW_W = TD_W + TC_W;
  localparam TD_VALID = TAG_W;
  localparam TD_DIRTY = TAG_W + 1;

  // RRIP word, 2 bits per way
  localparam RD_W = 2 * WAYS;
  localparam RC_W = secded_cw(RD_W);
  localparam RW_W = RD_W + RC_W;
  localparam [1:0] RRPV_INSERT = 2'd2;
  localparam [1:0] RRPV_HIT = 2'd0;
  localparam [1:0] RRPV_DISTANT = 2'd3;

  localparam TAG_BANK_WAYS = 8;
  localparam TAG_BANKS = WAYS / TAG_BANK_WAYS;

  localparam [2:0] EW_TAG = 3'd0;
  localparam [2:0] EW_RRIP = 3'd3;

  // Arrays
  wire [WAYS*TW_W-1:0] ram_tag_rdata;
  wire [     RW_W-1:0] ram_rrip_rdata;
  wire                 ram_we;
  wire [    SET_W-1:0] ram_waddr;
  wire [WAYS*TW_W-1:0] ram_tag_wdata;
  wire [     RW_W-1:0] ram_rrip_wdata;

  genvar gi;
  generate
    for (gi = 0; gi < TAG_BANKS; gi = gi + 1) begin : g_tag_bank
      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(TAG_BANK_WAYS * TW_W)
      ) u_tag (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_sla[SET_W-1:0]),
          .ram_rdata(ram_tag_rdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_tag_wdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W])
      );
    end
  endgenerate

  vh_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(RW_W)
  ) u_rrip (
      .clk(clk),
      .ram_re(dir_p1_valid),
      .ram_raddr(dir_p1_sla[SET_W-1:0]),
      .ram_rdata(ram_rrip_rdata),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_rrip_wdata)
  );

  // P2 registers
  reg        p2_valid;
  reg [ 2:0] p2_kind;
  reg [36:0] p2_sla;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p2_kind  <= VH_OPK_REQ;
      p2_sla   <= 37'd0;
    end else begin
      p2_valid <= dir_p1_valid;
      p2_kind  <= dir_p1_kind;
      p2_sla   <= dir_p1_sla;
    end
  end

  wire                 p2_check = p2_valid && (p2_kind != VH_OPK_INIT);

  // P2 decode and compare
  wire [WAYS*TD_W-1:0] p2_tagw;
  wire [     WAYS-1:0] p2_hitv;
  wire [     WAYS-1:0] p2_ce;
  wire [     WAYS-1:0] p2_ue;
  wire [     WAYS-1:0] p2_ue_dirty;
  wire [   8*WAYS-1:0] p2_syn;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_way
      wire [TD_W-1:0] t_data;
      wire t_ce;
      wire t_ue;
      wire [TC_W-1:0] t_syn;
      wire t_match;

      vh_tag_dec #(
          .TAG_W(TAG_W),
          .DW(TD_W),
          .CW(TC_W),
          .VALID_BIT(TD_VALID)
      ) u_dec_tag (
          .tag_word(ram_tag_rdata[gi*TW_W+:TW_W]),
          .tag_look(p2_sla[36:SET_W]),
          .tag_data(t_data),
          .tag_ce(t_ce),
          .tag_ue(t_ue),
          .tag_syndrome(t_syn),
          .tag_match(t_match)
      );

      wire lost = p2_check && t_ue;

      assign p2_tagw[gi*TD_W+:TD_W] = lost ? {TD_W{1'b0}} : t_data;
      assign p2_hitv[gi] = !lost && t_match;
      assign p2_ce[gi] = p2_check && t_ce;
      assign p2_ue[gi] = lost;
      // A lost word counts as possibly dirty when its raw dirty bit reads set
      assign p2_ue_dirty[gi] = lost && ram_tag_rdata[gi*TW_W+TD_DIRTY];
      assign p2_syn[gi*8+:8] = {{(8 - TC_W) {1'b0}}, t_syn};
    end
  endgenerate

  wire [RD_W-1:0] p2_rrip_data;
  wire p2_rrip_ce_raw;
  wire p2_rrip_ue_raw;
  wire [RC_W-1:0] p2_rrip_syn;

  vh_secded_dec #(
      .DW(RD_W),
      .CW(RC_W)
  ) u_dec_rrip (
      .dec_data_i(ram_rrip_rdata[RD_W-1:0]),
      .dec_check_i(ram_rrip_rdata[RW_W-1:RD_W]),
      .dec_data_o(p2_rrip_data),
      .dec_ce_o(p2_rrip_ce_raw),
      .dec_ue_o(p2_rrip_ue_raw),
      .dec_syndrome_o(p2_rrip_syn)
  );

  wire                  p2_rrip_err = p2_check && (p2_rrip_ce_raw || p2_rrip_ue_raw);
  wire [      WAYS-1:0] p2_err = p2_ce | p2_ue;
  wire [           3:0] p2_err_way = first_of16(p2_err);

  // P3 registers
  reg                   p3_valid;
  reg  [           2:0] p3_kind;
  reg  [     SET_W-1:0] p3_set;
  reg  [      WAYS-1:0] p3_pin;
  reg  [      WAYS-1:0] p3_hitv;
  reg  [      WAYS-1:0] p3_ue;
  reg                   p3_ue_dirty;
  reg                   p3_fix;
  reg                   p3_ev_ce;
  reg                   p3_ev_rrip;
  reg  [           3:0] p3_ev_way;
  reg  [           2:0] p3_ev_word;
  reg  [           7:0] p3_ev_syn;
  reg  [ WAYS*TD_W-1:0] p3_tagw;
  reg  [      RD_W-1:0] p3_rrip;
  reg  [WAYS*TAG_W-1:0] scrub_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p3_kind <= VH_OPK_REQ;
      p3_hitv <= {WAYS{1'b0}};
      p3_ue <= {WAYS{1'b0}};
      p3_ue_dirty <= 1'b0;
      p3_fix <= 1'b0;
      p3_ev_ce <= 1'b0;
      p3_ev_rrip <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
      p3_kind <= p2_kind;
      p3_hitv <= p2_valid ? p2_hitv : {WAYS{1'b0}};
      p3_ue <= p2_ue;
      p3_ue_dirty <= |p2_ue_dirty;
      p3_fix <= (|p2_ce) || p2_rrip_err;
      p3_ev_ce <= |p2_ce;
      p3_ev_rrip <= p2_rrip_err;
    end
  end

  always @(posedge clk) begin
    p3_set  <= p2_sla[SET_W-1:0];
    p3_pin  <= dir_p2_pin_llt;
    p3_tagw <= p2_tagw;
    p3_rrip <= p2_rrip_ue_raw ? {WAYS{RRPV_DISTANT}} : p2_rrip_data;
    if (|p2_err) begin
      p3_ev_way  <= p2_err_way;
      p3_ev_word <= EW_TAG;
      p3_ev_syn  <= p2_syn[p2_err_way*8+:8];
    end else begin
      p3_ev_way  <= 4'd0;
      p3_ev_word <= EW_RRIP;
      p3_ev_syn  <= {{(8 - RC_W) {1'b0}}, p2_rrip_syn};
    end
  end

  // P3 hit
  wire [WAYS-1:0] p3_validv;
  wire [WAYS-1:0] p3_dirtyv;
  wire [WAYS-1:0] p3_scrub_same;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_bits
      assign p3_validv[gi] = p3_tagw[gi*TD_W+TD_VALID];
      assign p3_dirtyv[gi] = p3_tagw[gi*TD_W+TD_DIRTY];
      assign p3_scrub_same[gi] = p3_tagw[gi*TD_W+:TAG_W] == scrub_tag[gi*TAG_W+:TAG_W];
    end
  endgenerate

  // Scrub drop check: same tag as in the first pass, still valid, clean and unpinned
  wire p3_scrub = p3_valid && (p3_kind == VH_OPK_SCRUB);
  wire [WAYS-1:0] p3_scrub_drop = {WAYS{p3_scrub}} & ras_llt_scrub_drop & p3_scrub_same
      & p3_validv & ~p3_dirtyv & ~p3_pin;

  wire p3_hit_any = |p3_hitv;
  wire [3:0] p3_hit_way = first_of16(p3_hitv);

  // P3 victim and aging
  reg [WAYS-1:0] p3_rrpv_mask[0:3];
  reg [WAYS-1:0] p3_old_cand;
  reg [1:0] p3_age;
  reg [RD_W-1:0] p3_rrip_aged;
  integer w;
  integer v;

  always @* begin
    for (v = 0; v < 4; v = v + 1) begin
      for (w = 0; w < WAYS; w = w + 1)
      p3_rrpv_mask[v][w] = !p3_pin[w] && (p3_rrip[w*2+:2] == v[1:0]);
    end
    if (|p3_rrpv_mask[3]) begin
      p3_old_cand = p3_rrpv_mask[3];
      p3_age = 2'd0;
    end else if (|p3_rrpv_mask[2]) begin
      p3_old_cand = p3_rrpv_mask[2];
      p3_age = 2'd1;
    end else if (|p3_rrpv_mask[1]) begin
      p3_old_cand = p3_rrpv_mask[1];
      p3_age = 2'd2;
    end else begin
      p3_old_cand = p3_rrpv_mask[0];
      p3_age = 2'd3;
    end
    for (w = 0; w < WAYS; w = w + 1)
    p3_rrip_aged[w*2+:2] = p3_pin[w] ? p3_rrip[w*2+:2] : p3_rrip[w*2+:2] + p3_age;
  end

  wire [WAYS-1:0] p3_free_cand = ~p3_validv & ~p3_pin;
  wire p3_free_any = |p3_free_cand;
  wire [3:0] p3_alloc_way = p3_free_any ? first_of16(p3_free_cand) : first_of16(p3_old_cand);
  wire p3_alloc_ok = |(~p3_pin);
  wire p3_victim = !p3_hit_any && p3_alloc_ok && p3_validv[p3_alloc_way];
  wire [3:0] p3_way = p3_hit_any ? p3_hit_way : p3_alloc_way;
  wire p3_recover = p3_valid && (|p3_ue);

  assign llt_p3_hit = p3_valid && p3_hit_any;
  assign llt_p3_way = p3_way;
  assign llt_p3_dirty = p3_hit_any && p3_dirtyv[p3_hit_way];
  assign llt_p3_alloc_ok = p3_alloc_ok;
  assign llt_p3_victim_valid = p3_victim;
  assign llt_p3_victim_dirty = p3_victim && p3_dirtyv[p3_alloc_way];
  assign llt_p3_victim_sla = {p3_tagw[p3_alloc_way*TD_W+:TAG_W], p3_set};
  assign llt_p3_replay = p3_recover;

  // P4 registers
  reg                 p4_valid;
  reg [          2:0] p4_kind;
  reg                 p4_hit;
  reg [          3:0] p4_way;
  reg                 p4_aging;
  reg                 p4_replay;
  reg [     WAYS-1:0] p4_ue;
  reg                 p4_ue_dirty;
  reg                 p4_fix;
  reg                 p4_ev_ce;
  reg                 p4_ev_rrip;
  reg [          3:0] p4_ev_way;
  reg [          2:0] p4_ev_word;
  reg [          7:0] p4_ev_syn;
  reg [    SET_W-1:0] p4_set;
  reg [WAYS*TD_W-1:0] p4_tagw;
  reg [     RD_W-1:0] p4_rrip;
  reg [     RD_W-1:0] p4_rrip_aged;
  reg [     WAYS-1:0] p4_pin;
  reg [     WAYS-1:0] p4_scrub_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
      p4_kind <= VH_OPK_REQ;
      p4_hit <= 1'b0;
      p4_aging <= 1'b0;
      p4_replay <= 1'b0;
      p4_ue <= {WAYS{1'b0}};
      p4_ue_dirty <= 1'b0;
      p4_fix <= 1'b0;
      p4_ev_ce <= 1'b0;
      p4_ev_rrip <= 1'b0;
      p4_scrub_drop <= {WAYS{1'b0}};
    end else begin
      p4_valid <= p3_valid;
      p4_kind <= p3_kind;
      p4_hit <= p3_valid && p3_hit_any;
      p4_aging <= p3_valid && p3_victim && (p3_age != 2'd0);
      p4_replay <= p3_recover;
      p4_ue <= p3_valid ? p3_ue : {WAYS{1'b0}};
      p4_ue_dirty <= p3_valid && p3_ue_dirty;
      p4_fix <= p3_valid && p3_fix;
      p4_ev_ce <= p3_valid && p3_ev_ce;
      p4_ev_rrip <= p3_valid && p3_ev_rrip;
      p4_scrub_drop <= p3_scrub_drop;
    end
  end

  always @(posedge clk) begin
    p4_way <= p3_way;
    p4_ev_way <= p3_ev_way;
    p4_ev_word <= p3_ev_word;
    p4_ev_syn <= p3_ev_syn;
    p4_set <= p3_set;
    p4_tagw <= p3_tagw;
    p4_rrip <= p3_rrip;
    p4_rrip_aged <= p3_rrip_aged;
    p4_pin <= p3_pin;
  end

  // P4 command
  wire p4_init = p4_valid && (p4_kind == VH_OPK_INIT);
  wire p4_recover = |p4_ue;
  wire p4_op_live = p4_valid && dir_p4_valid && !p4_init && !p4_replay;
  wire [1:0] p4_op = p4_op_live ? dir_p4_llt_op : VH_AOP_NOP;
  wire p4_alloc = p4_op == VH_AOP_ALLOC;
  wire p4_touch = p4_op_live && p4_hit && (p4_op != VH_AOP_INV) && (dir_p4_kind == VH_OPK_REQ ||
      p4_op == VH_AOP_UPD || p4_op == VH_AOP_ALLOC);

  reg [WAYS*TD_W-1:0] row_tagw;
  reg [RD_W-1:0] row_rrip;
  reg [TD_W-1:0] way_t;

  always @* begin
    row_rrip = (p4_alloc && p4_aging) ? p4_rrip_aged : p4_rrip;
    if (p4_init) row_rrip = {RD_W{1'b0}};
    else if (p4_touch) row_rrip[p4_way*2+:2] = RRPV_HIT;
    else if (p4_alloc) row_rrip[p4_way*2+:2] = RRPV_INSERT;

    for (w = 0; w < WAYS; w = w + 1) begin
      way_t = p4_tagw[w*TD_W+:TD_W];
      if (p4_init || p4_ue[w] || p4_scrub_drop[w]) begin
        way_t = {TD_W{1'b0}};
      end else if (p4_way == w[3:0]) begin
        case (p4_op)
          VH_AOP_UPD: begin
            if (p4_hit) way_t[TD_DIRTY] = dir_p4_llt_dirty;
          end
          VH_AOP_ALLOC: begin
            way_t = {dir_p4_llt_dirty, 1'b1, dir_p4_sla[36:SET_W]};
          end
          VH_AOP_INV: begin
            if (p4_hit) way_t = {TD_W{1'b0}};
          end
          default: ;
        endcase
      end
      row_tagw[w*TD_W+:TD_W] = way_t;
    end
  end

  assign ram_we = p4_valid && (p4_init || p4_fix || p4_recover || p4_touch || (p4_op != VH_AOP_NOP)
      || (|p4_scrub_drop));
  assign ram_waddr = p4_set;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_enc
      wire [TC_W-1:0] t_chk;

      vh_secded_enc #(
          .DW(TD_W),
          .CW(TC_W)
      ) u_enc_tag (
          .enc_data_i (row_tagw[gi*TD_W+:TD_W]),
          .enc_check_o(t_chk)
      );

      assign ram_tag_wdata[gi*TW_W+:TW_W] = {t_chk, row_tagw[gi*TD_W+:TD_W]};
    end
  endgenerate

  wire [RC_W-1:0] rrip_chk;

  vh_secded_enc #(
      .DW(RD_W),
      .CW(RC_W)
  ) u_enc_rrip (
      .enc_data_i (row_rrip),
      .enc_check_o(rrip_chk)
  );

  assign ram_rrip_wdata = {rrip_chk, row_rrip};

  // Scrub handover
  // Every scrub pass hands over its set, so the data array reports the end of each pass. A
  // drop pass hands over no ways, and only the first pass keeps the tags.
  wire [WAYS-1:0] p4_validv;
  wire [WAYS-1:0] p4_dirtyv;
  wire [WAYS*TAG_W-1:0] p4_tags;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_p4_bits
      assign p4_validv[gi] = p4_tagw[gi*TD_W+TD_VALID];
      assign p4_dirtyv[gi] = p4_tagw[gi*TD_W+TD_DIRTY];
      assign p4_tags[gi*TAG_W+:TAG_W] = p4_tagw[gi*TD_W+:TAG_W];
    end
  endgenerate

  // SF reinstall beside a dirty copy. A way with an uncorrectable tag is dropped in this P4 and
  // does not count.
  wire [WAYS-1:0] p4_re_match;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_p4_re
      assign p4_re_match[gi] = p4_validv[gi] && p4_dirtyv[gi] && !p4_ue[gi] &&
          (p4_tags[gi*TAG_W+:TAG_W] == sf_p4_re_tag);
    end
  endgenerate

  assign llt_p4_re_dirty = p4_valid && (|p4_re_match);

  wire p4_scrub = p4_valid && (p4_kind == VH_OPK_SCRUB);
  wire p4_scrub_first = p4_scrub && (ras_llt_scrub_drop == {WAYS{1'b0}});
  wire [WAYS-1:0] p4_scrub_ways = p4_validv & ~p4_pin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) llt_lld_scrub_valid <= 1'b0;
    else llt_lld_scrub_valid <= p4_scrub;
  end

  always @(posedge clk) begin
    llt_lld_scrub_set   <= p4_set;
    llt_lld_scrub_ways  <= p4_scrub_first ? p4_scrub_ways : {WAYS{1'b0}};
    llt_lld_scrub_dirty <= p4_scrub_ways & p4_dirtyv;
    if (p4_scrub_first) scrub_tag <= p4_tags;
  end

  // Events. The unit has no slice index, so the address carries PA[47:11] of the set only.
  wire ev_ue = p4_recover;
  wire ev_uncontained = p4_recover && p4_ue_dirty;
  wire [47:0] ev_set_pa = {{TAG_W{1'b0}}, p4_set, 11'd0};
  wire [15:0] ev_ecc_info = {p4_ev_syn, 1'b0, p4_ev_word, p4_ev_way};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llt_ev_valid <= 1'b0;
      llt_ev_class <= 5'd0;
      llt_ev_addr  <= 48'd0;
      llt_ev_node  <= 7'd0;
      llt_ev_info  <= 16'd0;
      llt_ev_cnt   <= 32'd0;
    end else begin
      llt_ev_cnt <= 32'd0;
      llt_ev_cnt[VH_EV_LLT_CE] <= p4_ev_ce;
      llt_ev_cnt[VH_EV_LLT_UE] <= ev_ue;
      llt_ev_cnt[VH_EV_UNCONTAINED] <= ev_uncontained;
      llt_ev_cnt[VH_EV_REPL_ECC] <= p4_ev_rrip;
      llt_ev_valid <= p4_ev_ce || ev_ue || p4_ev_rrip;
      llt_ev_node <= 7'd0;
      llt_ev_addr <= ev_set_pa;
      llt_ev_info <= ev_ecc_info;
      if (ev_ue) llt_ev_class <= VH_EV_LLT_UE;
      else if (p4_ev_ce) llt_ev_class <= VH_EV_LLT_CE;
      else llt_ev_class <= VH_EV_REPL_ECC;
    end
  end

endmodule

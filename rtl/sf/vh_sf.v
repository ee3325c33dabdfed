// Snoop filter: 16-way sets of tag and state words with a pseudo-LRU tree per set.
// A directory op reads its whole set in P1, decodes and compares every way in P2, picks the hit
// and the allocation way in P3 and writes the whole row back in P4. Tag words are kept in two
// RAM copies so an uncorrectable copy is rebuilt from the other. A way whose state word is lost
// goes to the back-invalidation buffer with every core listed.
module vh_sf #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [4:0] strap_slice_idx,
    input wire       trk_tick,
    input wire [3:0] cfg_bi_timeout,

    // P1 and P2
    input wire        dir_p1_valid,
    input wire [ 2:0] dir_p1_kind,
    input wire [36:0] dir_p1_sla,
    input wire [15:0] dir_p2_pin_sf,

    // P3
    output wire        sf_p3_hit,
    output wire [ 3:0] sf_p3_way,
    output wire [ 1:0] sf_p3_state,
    output wire [ 4:0] sf_p3_owner,
    output wire [31:0] sf_p3_sharers,
    output wire        sf_p3_alloc_ok,
    output wire        sf_p3_victim_valid,
    output wire        sf_p3_bi_hit,
    output wire        sf_p3_bi_full,
    output wire        sf_p3_replay,

    // P4
    input wire        dir_p4_valid,
    input wire [ 2:0] dir_p4_kind,
    // The set of the P4 row comes from the unit's own P4 register, so only the tag is used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [36:0] dir_p4_sla,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 2:0] dir_p4_bi,
    input wire [ 1:0] dir_p4_sf_op,
    input wire [ 1:0] dir_p4_sf_state,
    input wire [ 4:0] dir_p4_sf_owner,
    input wire [31:0] dir_p4_sf_sharers,

    // Snoop engine
    output wire        sf_snp_job_valid,
    output wire [ 2:0] sf_snp_job_bi,
    output wire [ 1:0] sf_snp_job_gen,
    output wire [41:0] sf_snp_job_line,
    output wire [31:0] sf_snp_job_vec,
    input  wire        snp_sf_job_ready,
    output wire        sf_snp_abort_valid,
    output wire [ 2:0] sf_snp_abort_bi,
    input  wire        snp_sf_done_valid,
    input  wire [ 2:0] snp_sf_done_bi,
    input  wire        snp_sf_done_dhome,
    input  wire        snp_sf_done_pdirty,
    input  wire [31:0] snp_sf_done_unanswered,

    // Line buffers and LLC fills
    output wire       sf_dbuf_arm_valid,
    output wire [2:0] sf_dbuf_arm_bi,
    output wire [1:0] sf_dbuf_arm_gen,
    output wire       sf_dbuf_close_valid,
    output wire [2:0] sf_dbuf_close_bi,
    input  wire       dbuf_sf_done_valid,
    input  wire [2:0] dbuf_sf_done_bi,
    input  wire       dbuf_sf_done_pdirty,
    input  wire       lld_wr_done_valid,
    input  wire [6:0] lld_wr_done_buf,

    // BIA and reinstall pass requests
    output wire        sf_p0_req_valid,
    output wire [ 2:0] sf_p0_req_kind,
    output wire [ 2:0] sf_p0_req_bi,
    output wire [36:0] sf_p0_req_sla,
    input  wire        trk_sf_p0_gnt,

    // RAS and performance
    output reg        sf_ev_valid,
    output reg [ 4:0] sf_ev_class,
    output reg [47:0] sf_ev_addr,
    output reg [ 6:0] sf_ev_node,
    output reg [15:0] sf_ev_info,
    output reg [31:0] sf_ev_cnt,
    output reg        sf_perf_evict
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  function [3:0] first_of16;
    input [15:0] vec;
    integer n;
    begin
      first_of16 = 4'd0;
      for (n = 15; n >= 0; n = n - 1) if (vec[n]) first_of16 = n[3:0];
    end
  endfunction

  function [4:0] first_of32;
    input [31:0] vec;
    integer n;
    begin
      first_of32 = 5'd0;
      for (n = 31; n >= 0; n = n - 1) if (vec[n]) first_of32 = n[4:0];
    end
  endfunction

  function integer secded_cw;
    input integer dw;
    integer r;
    begin
      r = 1;
      while ((1 << r) < dw + r + 1) r = r + 1;
      secded_cw = r + 1;
    end
  endfunction

  localparam TAG_W = VH_SLA_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam WAYS = VH_WAY_N;

  // Tag word {valid, tag}
  localparam TD_W = TAG_W + 1;
  localparam TC_W = secded_cw(TD_W);
  localparam TW_W = TD_W + TC_W;

  // State word {state, owner, sharers}
  localparam SD_W = 2 + VH_CORE_W + VH_CORE_N;
  localparam SC_W = secded_cw(SD_W);
  localparam SW_W = SD_W + SC_W;
  localparam SD_OWN_LSB = VH_CORE_N;
  localparam SD_ST_LSB = VH_CORE_N + VH_CORE_W;

  // Pseudo-LRU tree
  localparam PD_W = WAYS - 1;
  localparam PC_W = secded_cw(PD_W);
  localparam PW_W = PD_W + PC_W;

  // RAM split
  localparam TAG_BANK_WAYS = 8;
  localparam TAG_BANKS = WAYS / TAG_BANK_WAYS;
  localparam ST_BANK_WAYS = 4;
  localparam ST_BANKS = WAYS / ST_BANK_WAYS;

  // Event info word fields
  localparam [2:0] EW_PLRU = 3'd3;
  localparam [2:0] EW_BI = 3'd4;

  // Every core that may hold the line, owner included
  function [VH_CORE_N-1:0] holder_vec;
    input [SD_W-1:0] word;
    begin
      holder_vec = word[VH_CORE_N-1:0];
      if (word[SD_ST_LSB+:2] == VH_SF_U || word[SD_ST_LSB+:2] == VH_SF_O)
        holder_vec[word[SD_OWN_LSB+:VH_CORE_W]] = 1'b1;
    end
  endfunction

  // Tree walk toward the older side, turning away from subtrees with no candidate
  function [3:0] plru_pick;
    input [PD_W-1:0] tree;
    input [WAYS-1:0] cand;
    integer l;
    integer span;
    reg [3:0] node;
    reg [3:0] prefix;
    reg go;
    reg [WAYS-1:0] sub;
    begin
      prefix = 4'd0;
      for (l = 0; l < 4; l = l + 1) begin
        node = ((4'd1 << l) - 4'd1) + prefix;
        go   = tree[node];
        span = 1 << (3 - l);
        sub  = (cand >> ({prefix, go} * span)) & ((16'd1 << span) - 16'd1);
        if (sub == {WAYS{1'b0}}) go = !go;
        prefix = {prefix[2:0], go};
      end
      plru_pick = prefix;
    end
  endfunction

  // Arrays
  wire [WAYS*TW_W-1:0] ram_tag_a_rdata;
  wire [WAYS*TW_W-1:0] ram_tag_b_rdata;
  wire [WAYS*SW_W-1:0] ram_state_rdata;
  wire [     PW_W-1:0] ram_plru_rdata;
  wire                 ram_we;
  wire [    SET_W-1:0] ram_waddr;
  wire [WAYS*TW_W-1:0] ram_tag_wdata;
  wire [WAYS*SW_W-1:0] ram_state_wdata;
  wire [     PW_W-1:0] ram_plru_wdata;

  genvar gi;
  generate
    for (gi = 0; gi < TAG_BANKS; gi = gi + 1) begin : g_tag_bank
      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(TAG_BANK_WAYS * TW_W)
      ) u_tag_a (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_sla[SET_W-1:0]),
          .ram_rdata(ram_tag_a_rdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_tag_wdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W])
      );

      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(TAG_BANK_WAYS * TW_W)
      ) u_tag_b (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_sla[SET_W-1:0]),
          .ram_rdata(ram_tag_b_rdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_tag_wdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W])
      );
    end

    for (gi = 0; gi < ST_BANKS; gi = gi + 1) begin : g_state_bank
      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(ST_BANK_WAYS * SW_W)
      ) u_state (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_sla[SET_W-1:0]),
          .ram_rdata(ram_state_rdata[gi*ST_BANK_WAYS*SW_W+:ST_BANK_WAYS*SW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_state_wdata[gi*ST_BANK_WAYS*SW_W+:ST_BANK_WAYS*SW_W])
      );
    end
  endgenerate

  vh_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(PW_W)
  ) u_plru (
      .clk(clk),
      .ram_re(dir_p1_valid),
      .ram_raddr(dir_p1_sla[SET_W-1:0]),
      .ram_rdata(ram_plru_rdata),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_plru_wdata)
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

  // The row is written in P5, in the cycle an op of the same set may already read it in P1, and
  // the RAM then returns the old row. That op takes the written row from a copy made in P1.
  reg                  p2_fwd;
  reg  [    SET_W-1:0] p5_fwd_set;
  reg  [WAYS*TW_W-1:0] p2_fwd_tag;
  reg  [WAYS*SW_W-1:0] p2_fwd_state;
  reg  [     PW_W-1:0] p2_fwd_plru;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_fwd <= 1'b0;
    end else begin
      p2_fwd <= dir_p1_valid && ram_we && (p5_fwd_set == dir_p1_sla[SET_W-1:0]);
    end
  end

  always @(posedge clk) begin
    p2_fwd_tag   <= ram_tag_wdata;
    p2_fwd_state <= ram_state_wdata;
    p2_fwd_plru  <= ram_plru_wdata;
  end

  wire [WAYS*TW_W-1:0] p2_tag_a_word = p2_fwd ? p2_fwd_tag : ram_tag_a_rdata;
  wire [WAYS*TW_W-1:0] p2_tag_b_word = p2_fwd ? p2_fwd_tag : ram_tag_b_rdata;
  wire [WAYS*SW_W-1:0] p2_state_word = p2_fwd ? p2_fwd_state : ram_state_rdata;
  wire [     PW_W-1:0] p2_plru_word = p2_fwd ? p2_fwd_plru : ram_plru_rdata;

  // P2 decode and compare
  wire [WAYS*TD_W-1:0] p2_tagw;
  wire [WAYS*SD_W-1:0] p2_statew;
  wire [     WAYS-1:0] p2_hitv;
  wire [   2*WAYS-1:0] p2_class;
  wire [     WAYS-1:0] p2_tag_fix;
  wire [     WAYS-1:0] p2_tag_ue;
  wire [     WAYS-1:0] p2_state_ce;
  wire [     WAYS-1:0] p2_state_ue_valid;
  wire [     WAYS-1:0] p2_state_ue_free;
  wire [     WAYS-1:0] p2_err;
  wire [   3*WAYS-1:0] p2_err_word;
  wire [   8*WAYS-1:0] p2_err_syn;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_way
      vh_sf_way #(
          .TAG_W(TAG_W),
          .TC_W (TC_W),
          .SD_W (SD_W),
          .SC_W (SC_W)
      ) u_way (
          .way_tag_a(p2_tag_a_word[gi*TW_W+:TW_W]),
          .way_tag_b(p2_tag_b_word[gi*TW_W+:TW_W]),
          .way_state(p2_state_word[gi*SW_W+:SW_W]),
          .way_look_tag(p2_sla[36:SET_W]),
          .way_check(p2_check),
          .way_tagw(p2_tagw[gi*TD_W+:TD_W]),
          .way_statew(p2_statew[gi*SD_W+:SD_W]),
          .way_hit(p2_hitv[gi]),
          .way_class(p2_class[gi*2+:2]),
          .way_tag_fix(p2_tag_fix[gi]),
          .way_tag_ue(p2_tag_ue[gi]),
          .way_state_ce(p2_state_ce[gi]),
          .way_state_ue_valid(p2_state_ue_valid[gi]),
          .way_state_ue_free(p2_state_ue_free[gi]),
          .way_err(p2_err[gi]),
          .way_err_word(p2_err_word[gi*3+:3]),
          .way_err_syn(p2_err_syn[gi*8+:8])
      );
    end
  endgenerate

  wire [PD_W-1:0] p2_plru_data;
  wire p2_plru_ce_raw;
  wire p2_plru_ue_raw;
  wire [PC_W-1:0] p2_plru_syn;

  vh_secded_dec #(
      .DW(PD_W),
      .CW(PC_W)
  ) u_dec_plru (
      .dec_data_i(p2_plru_word[PD_W-1:0]),
      .dec_check_i(p2_plru_word[PW_W-1:PD_W]),
      .dec_data_o(p2_plru_data),
      .dec_ce_o(p2_plru_ce_raw),
      .dec_ue_o(p2_plru_ue_raw),
      .dec_syndrome_o(p2_plru_syn)
  );

  wire p2_plru_err = p2_check && (p2_plru_ce_raw || p2_plru_ue_raw);

  // First way with an error, for the log
  wire [3:0] p2_err_way;
  wire p2_err_any;

  assign p2_err_way = first_of16(p2_err);
  assign p2_err_any = |(p2_err);

  // P3 registers
  reg                 p3_valid;
  reg [          2:0] p3_kind;
  reg [    SET_W-1:0] p3_set;
  reg [     WAYS-1:0] p3_pin;
  reg [     WAYS-1:0] p3_hitv;
  reg [     WAYS-1:0] p3_state_ue;
  reg [     WAYS-1:0] p3_tag_ue;
  reg                 p3_fix;
  reg                 p3_ev_ce;
  reg                 p3_ev_state_free;
  reg                 p3_ev_plru;
  reg [          3:0] p3_ev_way;
  reg [          2:0] p3_ev_word;
  reg [          7:0] p3_ev_syn;

  reg [WAYS*TD_W-1:0] p3_tagw;
  reg [WAYS*SD_W-1:0] p3_statew;
  reg [     PD_W-1:0] p3_plru;
  reg [   2*WAYS-1:0] p3_class;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
      p3_kind <= VH_OPK_REQ;
      p3_hitv <= {WAYS{1'b0}};
      p3_state_ue <= {WAYS{1'b0}};
      p3_tag_ue <= {WAYS{1'b0}};
      p3_fix <= 1'b0;
      p3_ev_ce <= 1'b0;
      p3_ev_state_free <= 1'b0;
      p3_ev_plru <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
      p3_kind <= p2_kind;
      p3_hitv <= p2_valid ? p2_hitv : {WAYS{1'b0}};
      p3_state_ue <= p2_state_ue_valid;
      p3_tag_ue <= p2_tag_ue;
      p3_fix <= (|p2_tag_fix) || (|p2_state_ce) || (|p2_state_ue_free) || p2_plru_err;
      p3_ev_ce <= (|p2_tag_fix) || (|p2_state_ce);
      p3_ev_state_free <= |p2_state_ue_free;
      p3_ev_plru <= p2_plru_err;
    end
  end

  always @(posedge clk) begin
    p3_set <= p2_sla[SET_W-1:0];
    p3_pin <= dir_p2_pin_sf;
    p3_tagw <= p2_tagw;
    p3_statew <= p2_statew;
    p3_plru <= p2_plru_ue_raw ? {PD_W{1'b0}} : p2_plru_data;
    p3_class <= p2_class;
    if (p2_err_any) begin
      p3_ev_way  <= p2_err_way;
      p3_ev_word <= p2_err_word[p2_err_way*3+:3];
      p3_ev_syn  <= p2_err_syn[p2_err_way*8+:8];
    end else begin
      p3_ev_way  <= 4'd0;
      p3_ev_word <= EW_PLRU;
      p3_ev_syn  <= {{(8 - PC_W) {1'b0}}, p2_plru_syn};
    end
  end

  // P3 hit
  wire [WAYS-1:0] p3_validv;
  wire [3:0] p3_hit_way;
  wire p3_hit_any;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_valid
      assign p3_validv[gi] = p3_tagw[gi*TD_W+TAG_W];
    end
  endgenerate

  assign p3_hit_way = first_of16(p3_hitv);
  assign p3_hit_any = |(p3_hitv);

  // P3 allocation way: a free unpinned way, else the fewest holders with the pseudo-LRU as tiebreak
  wire [WAYS-1:0] p3_free_cand = ~p3_validv & ~p3_pin;
  wire [3:0] p3_free_way;
  wire p3_free_any;
  reg [WAYS-1:0] p3_class_cand;
  reg [WAYS-1:0] p3_class_mask[0:3];

  assign p3_free_way = first_of16(p3_free_cand);
  assign p3_free_any = |(p3_free_cand);

  integer cw;
  integer cc;
  always @* begin
    for (cc = 0; cc < 4; cc = cc + 1) begin
      for (cw = 0; cw < WAYS; cw = cw + 1)
      p3_class_mask[cc][cw] = p3_validv[cw] && !p3_pin[cw] && (p3_class[cw*2+:2] == cc[1:0]);
    end
    if (|p3_class_mask[0]) p3_class_cand = p3_class_mask[0];
    else if (|p3_class_mask[1]) p3_class_cand = p3_class_mask[1];
    else if (|p3_class_mask[2]) p3_class_cand = p3_class_mask[2];
    else p3_class_cand = p3_class_mask[3];
  end

  wire [3:0] p3_alloc_way = p3_free_any ? p3_free_way : plru_pick(p3_plru, p3_class_cand);
  wire p3_alloc_ok = |(~p3_pin);
  wire p3_alloc_victim = p3_validv[p3_alloc_way];
  wire [3:0] p3_way = p3_hit_any ? p3_hit_way : p3_alloc_way;
  wire [SD_W-1:0] p3_hit_state = p3_hit_any ? p3_statew[p3_hit_way*SD_W+:SD_W] : {SD_W{1'b0}};

  // P3 back-invalidation buffer lookup
  wire bi_look_hit;
  wire bi_look_free_any;
  wire [2:0] bi_look_free_idx;
  wire bi_look_reinstall;
  wire bi_look_reinstall_own;
  wire [2:0] bi_look_reinstall_idx;
  wire [31:0] bi_look_reinstall_vec;
  wire [TAG_W-1:0] bi_look_reinstall_tag;

  // P3 compare of every way's tag against the op behind, for the buffer check of the insert this
  // op may make in P4
  wire [WAYS-1:0] p3_bi_way_eq;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_bi_eq
      assign p3_bi_way_eq[gi] = p3_tagw[gi*TD_W+:TAG_W] == p2_sla[36:SET_W];
    end
  endgenerate

  // P3 recovery: one lost state word per pass, any number of lost tags
  wire [3:0] p3_rec_way = first_of16(p3_state_ue);
  wire [WAYS-1:0] p3_rec_onehot = 16'd1 << p3_rec_way;
  wire p3_rec_any;

  assign p3_rec_any = |(p3_state_ue);

  wire p3_rec_do = p3_valid && p3_rec_any && bi_look_free_any;
  wire p3_recover = p3_valid && (p3_rec_any || (|p3_tag_ue));

  // P3 reinstall of the cores a timed-out back-invalidation left unanswered. Any op in the line's
  // set can carry it because the set interlock makes that op the only one touching the row. A
  // request is replayed, since its own decision was made on the row before the reinstall. An
  // entry with nothing else left hands its own slot to the victim, so a full buffer cannot hold
  // the reinstall up.
  wire p3_re_try = bi_look_reinstall && !p3_recover;
  wire p3_re_own = p3_re_try && bi_look_reinstall_own;
  wire p3_re_do = p3_re_try && p3_alloc_ok && (!p3_alloc_victim || bi_look_free_any || p3_re_own);
  wire p3_replay = p3_recover || (p3_re_do && p3_kind == VH_OPK_REQ);

  assign sf_p3_hit = p3_valid && p3_hit_any;
  assign sf_p3_way = p3_way;
  assign sf_p3_state = p3_hit_state[SD_ST_LSB+:2];
  assign sf_p3_owner = p3_hit_state[SD_OWN_LSB+:VH_CORE_W];
  assign sf_p3_sharers = p3_hit_state[VH_CORE_N-1:0];
  assign sf_p3_alloc_ok = p3_alloc_ok;
  assign sf_p3_victim_valid = !p3_hit_any && p3_alloc_ok && p3_alloc_victim;
  assign sf_p3_bi_full = !bi_look_free_any;
  assign sf_p3_replay = p3_replay;

  // P4 registers
  reg p4_valid;
  reg [2:0] p4_kind;
  reg p4_hit;
  reg [3:0] p4_way;
  reg p4_victim;
  reg p4_rec;
  reg [3:0] p4_rec_way;
  reg [WAYS-1:0] p4_tag_ue;
  reg [WAYS-1:0] p4_state_bad;
  reg p4_fix;
  reg p4_re;
  reg [2:0] p4_re_idx;
  reg [31:0] p4_re_vec;
  reg [TAG_W-1:0] p4_re_tag;
  reg [3:0] p4_re_way;
  reg p4_re_victim;
  reg [2:0] p4_bi_idx;
  reg p4_ev_ce;
  reg p4_ev_state_free;
  reg p4_ev_plru;
  reg [3:0] p4_ev_way;
  reg [2:0] p4_ev_word;
  reg [7:0] p4_ev_syn;
  reg [SET_W-1:0] p4_set;
  reg [SET_W-1:0] p4_ev_set;
  reg [WAYS*TD_W-1:0] p4_tagw;
  reg [WAYS*SD_W-1:0] p4_statew;
  reg [PD_W-1:0] p4_plru;
  reg [3:0] p4_bi_way;
  reg [WAYS-1:0] p4_bi_way_eq;
  reg p4_bi_set_eq;
  reg p4_live_ok;
  reg [WAYS-1:0] p4_target;

  // The way a live command may change, decided here so that P4 only has to apply the command
  wire p3_live_ok = p3_valid && (p3_kind != VH_OPK_INIT) && !p3_replay && !p3_re_do;
  wire [WAYS-1:0] p3_way_onehot = 16'd1 << p3_way;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
      p4_kind <= VH_OPK_REQ;
      p4_hit <= 1'b0;
      p4_victim <= 1'b0;
      p4_rec <= 1'b0;
      p4_tag_ue <= {WAYS{1'b0}};
      p4_state_bad <= {WAYS{1'b0}};
      p4_fix <= 1'b0;
      p4_re <= 1'b0;
      p4_ev_ce <= 1'b0;
      p4_ev_state_free <= 1'b0;
      p4_ev_plru <= 1'b0;
      p4_live_ok <= 1'b0;
      p4_target <= {WAYS{1'b0}};
    end else begin
      p4_valid <= p3_valid;
      p4_kind <= p3_kind;
      p4_hit <= p3_valid && p3_hit_any;
      p4_victim <= p3_valid && !p3_hit_any && p3_alloc_ok && p3_alloc_victim;
      p4_rec <= p3_rec_do;
      p4_tag_ue <= p3_valid ? p3_tag_ue : {WAYS{1'b0}};
      p4_state_bad <= p3_valid ? (p3_state_ue & ~(p3_rec_do ? p3_rec_onehot : {WAYS{1'b0}})) :
          {WAYS{1'b0}};
      p4_fix <= p3_valid && p3_fix;
      p4_re <= p3_re_do;
      p4_ev_ce <= p3_valid && p3_ev_ce;
      p4_ev_state_free <= p3_valid && p3_ev_state_free;
      p4_ev_plru <= p3_valid && p3_ev_plru;
      p4_live_ok <= p3_live_ok;
      p4_target <= p3_live_ok ? p3_way_onehot : {WAYS{1'b0}};
    end
  end

  always @(posedge clk) begin
    p4_way <= p3_way;
    p4_rec_way <= p3_rec_way;
    p4_re_idx <= bi_look_reinstall_idx;
    p4_re_vec <= bi_look_reinstall_vec;
    p4_re_tag <= bi_look_reinstall_tag;
    p4_re_way <= p3_alloc_way;
    p4_re_victim <= p3_alloc_victim;
    p4_bi_idx <= p3_re_own ? bi_look_reinstall_idx : bi_look_free_idx;
    p4_ev_way <= p3_ev_way;
    p4_ev_word <= p3_ev_word;
    p4_ev_syn <= p3_ev_syn;
    p4_set <= p3_set;
    // The event log keeps its own set, away from the heavily loaded write address. Loading it
    // only for a valid op also stops synthesis from merging it back into p4_set.
    if (p3_valid) p4_ev_set <= p3_set;
    p4_tagw <= p3_tagw;
    p4_statew <= p3_statew;
    p4_plru <= p3_plru;
    p4_bi_way <= p3_rec_do ? p3_rec_way : p3_re_do ? p3_alloc_way : p3_way;
    p4_bi_way_eq <= p3_bi_way_eq;
    p4_bi_set_eq <= p3_set == p2_sla[SET_W-1:0];
  end

  // P4 command
  wire p4_init = p4_valid && (p4_kind == VH_OPK_INIT);
  wire p4_recover = p4_rec || (|p4_tag_ue);
  wire p4_op_live = dir_p4_valid && p4_live_ok;
  wire [1:0] p4_op = p4_op_live ? dir_p4_sf_op : VH_AOP_NOP;
  wire [TAG_W-1:0] p4_new_tag = dir_p4_sla[36:SET_W];
  wire [SD_W-1:0] p4_new_state = {dir_p4_sf_state, dir_p4_sf_owner, dir_p4_sf_sharers};
  wire [3:0] p4_ins_way = p4_re ? p4_re_way : p4_way;
  wire [SD_W-1:0] p4_ins_statew = p4_statew[p4_ins_way*SD_W+:SD_W];
  wire [TAG_W-1:0] p4_rec_tag = p4_tagw[p4_rec_way*TD_W+:TAG_W];

  // Reinstalled line: one unanswered core becomes the owner in U, several keep the lowest as
  // owner in O. Either way a later request snoops every one of them.
  wire [VH_CORE_W-1:0] re_owner = first_of32(p4_re_vec);
  wire [VH_CORE_N-1:0] re_owner_onehot = 32'd1 << re_owner;
  wire re_owner_any = |p4_re_vec;

  wire [VH_CORE_N-1:0] re_others = p4_re_vec & ~re_owner_onehot;
  wire [SD_W-1:0] re_new_state = {
    !re_owner_any ? VH_SF_I : (re_others == {VH_CORE_N{1'b0}}) ? VH_SF_U : VH_SF_O,
    re_owner,
    re_others
  };

  // Back-invalidation insert: lost state word, reinstall victim or allocation victim
  wire ins_alloc = (p4_op == VH_AOP_ALLOC) && p4_victim;
  wire ins_re = p4_re && p4_re_victim;
  wire bi_ins_valid = p4_rec || ins_re || ins_alloc;
  wire [TAG_W-1:0] bi_ins_tag = p4_tagw[p4_bi_way*TD_W+:TAG_W];
  wire [31:0] bi_ins_vec = p4_rec ? {VH_CORE_N{1'b1}} : holder_vec(p4_ins_statew);

  // A request for the line moving into the buffer now must replay like one that finds it there
  assign sf_p3_bi_hit = p3_valid && (bi_look_hit || (bi_ins_valid && p4_bi_set_eq &&
      p4_bi_way_eq[p4_bi_way]));

  // Row write
  wire p4_touch = p4_re || (p4_op == VH_AOP_ALLOC) ||
      (p4_op_live && (dir_p4_kind == VH_OPK_REQ) && p4_hit && (p4_op != VH_AOP_INV));
  wire p4_we = p4_valid && (p4_init || p4_fix || p4_recover || p4_re || p4_touch ||
      (p4_op != VH_AOP_NOP));
  wire [WAYS*TW_W-1:0] p4_tag_wdata;
  wire [WAYS*SW_W-1:0] p4_state_wdata;
  wire [PW_W-1:0] p4_plru_wdata;

  vh_sf_row #(
      .TAG_W(TAG_W),
      .TC_W (TC_W),
      .SD_W (SD_W),
      .SC_W (SC_W),
      .WAYS (WAYS),
      .PC_W (PC_W)
  ) u_row (
      .row_init(p4_init),
      .row_recover(p4_recover),
      .row_tag_ue(p4_tag_ue),
      .row_rec(p4_rec),
      .row_rec_way(p4_rec_way),
      .row_state_bad(p4_state_bad),
      .row_re(p4_re),
      .row_re_way(p4_re_way),
      .row_re_tag(p4_re_tag),
      .row_re_state(re_new_state),
      .row_target(p4_target),
      .row_hit(p4_hit),
      .row_live(dir_p4_valid),
      .row_op(dir_p4_sf_op),
      .row_new_tag(p4_new_tag),
      .row_new_state(p4_new_state),
      .row_touch(p4_touch),
      .row_touch_way(p4_ins_way),
      .row_tagw(p4_tagw),
      .row_statew(p4_statew),
      .row_plru(p4_plru),
      .row_tag_wdata(p4_tag_wdata),
      .row_state_wdata(p4_state_wdata),
      .row_plru_wdata(p4_plru_wdata)
  );

  // P5 write, from registers because every write data bit drives a macro in each row of both tag
  // copies
  reg p5_we;
  reg [SET_W-1:0] p5_set;
  reg [WAYS*TW_W-1:0] p5_tag_wdata;
  reg [WAYS*SW_W-1:0] p5_state_wdata;
  reg [PW_W-1:0] p5_plru_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_we <= 1'b0;
    end else begin
      p5_we <= p4_we;
    end
  end

  // The forward compare has its own copy of the write set, away from the macro address pins.
  // Loading it only for a write also stops synthesis from merging it back into p5_set.
  always @(posedge clk) begin
    if (p4_we) p5_fwd_set <= p4_set;
  end

  always @(posedge clk) begin
    p5_set <= p4_set;
    p5_tag_wdata <= p4_tag_wdata;
    p5_state_wdata <= p4_state_wdata;
    p5_plru_wdata <= p4_plru_wdata;
  end

  assign ram_we = p5_we;
  assign ram_waddr = p5_set;
  assign ram_tag_wdata = p5_tag_wdata;
  assign ram_state_wdata = p5_state_wdata;
  assign ram_plru_wdata = p5_plru_wdata;

  // Back-invalidation buffer
  wire bi_ev_timeout;
  wire bi_ev_lost;
  wire [2:0] bi_ev_idx;
  wire [41:0] bi_ev_line;
  wire bi_pass_valid = dir_p4_valid && (dir_p4_kind == VH_OPK_BIA);
  wire bi_repass_valid = dir_p4_valid && (dir_p4_kind == VH_OPK_BIR);
  // The SF's own uncorrectable errors take the log first, and timeouts wait for them
  wire bi_ev_ready = !(p4_rec || p4_ev_state_free || (|p4_tag_ue));

  vh_sf_bi #(
      .SET_W(SET_W)
  ) u_bi (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(strap_slice_idx),
      .trk_tick(trk_tick),
      .cfg_bi_timeout(cfg_bi_timeout),
      .bi_ev_ready(bi_ev_ready),
      .bi_look_p1_sla(dir_p1_sla),
      .bi_look_re_ok(p3_valid && (p3_kind != VH_OPK_INIT)),
      .bi_look_hit(bi_look_hit),
      .bi_look_free_any(bi_look_free_any),
      .bi_look_free_idx(bi_look_free_idx),
      .bi_look_reinstall(bi_look_reinstall),
      .bi_look_reinstall_own(bi_look_reinstall_own),
      .bi_look_reinstall_idx(bi_look_reinstall_idx),
      .bi_look_reinstall_vec(bi_look_reinstall_vec),
      .bi_look_reinstall_tag(bi_look_reinstall_tag),
      .bi_ins_valid(bi_ins_valid),
      .bi_ins_idx(p4_bi_idx),
      .bi_ins_tag(bi_ins_tag),
      .bi_ins_vec(bi_ins_vec),
      .bi_pass_valid(bi_pass_valid),
      .bi_repass_valid(bi_repass_valid),
      .bi_pass_idx(dir_p4_bi),
      .bi_re_done(p4_re),
      .bi_re_idx(p4_re_idx),
      .sf_snp_job_valid(sf_snp_job_valid),
      .sf_snp_job_bi(sf_snp_job_bi),
      .sf_snp_job_gen(sf_snp_job_gen),
      .sf_snp_job_line(sf_snp_job_line),
      .sf_snp_job_vec(sf_snp_job_vec),
      .snp_sf_job_ready(snp_sf_job_ready),
      .sf_snp_abort_valid(sf_snp_abort_valid),
      .sf_snp_abort_bi(sf_snp_abort_bi),
      .snp_sf_done_valid(snp_sf_done_valid),
      .snp_sf_done_bi(snp_sf_done_bi),
      .snp_sf_done_dhome(snp_sf_done_dhome),
      .snp_sf_done_pdirty(snp_sf_done_pdirty),
      .snp_sf_done_unanswered(snp_sf_done_unanswered),
      .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
      .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
      .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
      .sf_dbuf_close_valid(sf_dbuf_close_valid),
      .sf_dbuf_close_bi(sf_dbuf_close_bi),
      .dbuf_sf_done_valid(dbuf_sf_done_valid),
      .dbuf_sf_done_bi(dbuf_sf_done_bi),
      .dbuf_sf_done_pdirty(dbuf_sf_done_pdirty),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .sf_p0_req_valid(sf_p0_req_valid),
      .sf_p0_req_kind(sf_p0_req_kind),
      .sf_p0_req_bi(sf_p0_req_bi),
      .sf_p0_req_sla(sf_p0_req_sla),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .bi_ev_timeout(bi_ev_timeout),
      .bi_ev_lost(bi_ev_lost),
      .bi_ev_idx(bi_ev_idx),
      .bi_ev_line(bi_ev_line)
  );

  // Events
  wire ev_ce = p4_ev_ce;
  wire ev_plru = p4_ev_plru;
  wire ev_ue_state = p4_rec || p4_ev_state_free;
  wire ev_ue_tag = |p4_tag_ue;
  wire ev_uncontained = ev_ue_tag || bi_ev_lost;
  wire [47:0] ev_known_pa = {vh_line_of_sla({p4_rec_tag, p4_ev_set}, strap_slice_idx), 6'd0};
  wire [47:0] ev_set_pa = {{TAG_W{1'b0}}, p4_ev_set, 11'd0};
  wire [15:0] ev_ecc_info = {p4_ev_syn, 1'b0, p4_ev_word, p4_ev_way};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_ev_valid <= 1'b0;
      sf_ev_class <= 5'd0;
      sf_ev_addr <= 48'd0;
      sf_ev_node <= 7'd0;
      sf_ev_info <= 16'd0;
      sf_ev_cnt <= 32'd0;
      sf_perf_evict <= 1'b0;
    end else begin
      sf_ev_cnt <= 32'd0;
      sf_ev_cnt[VH_EV_SF_CE] <= ev_ce;
      sf_ev_cnt[VH_EV_REPL_ECC] <= ev_plru;
      sf_ev_cnt[VH_EV_SF_UE_STATE] <= ev_ue_state;
      sf_ev_cnt[VH_EV_SF_UE_TAG] <= ev_ue_tag;
      sf_ev_cnt[VH_EV_UNCONTAINED] <= ev_uncontained;
      sf_ev_cnt[VH_EV_BI_TIMEOUT] <= bi_ev_timeout;
      sf_ev_valid <= ev_ce || ev_plru || ev_ue_state || ev_ue_tag || bi_ev_timeout;
      sf_ev_node <= 7'd0;
      if (ev_ue_tag) begin
        sf_ev_class <= VH_EV_SF_UE_TAG;
        sf_ev_addr  <= ev_set_pa;
        sf_ev_info  <= ev_ecc_info;
      end else if (ev_ue_state) begin
        sf_ev_class <= VH_EV_SF_UE_STATE;
        sf_ev_addr  <= p4_rec ? ev_known_pa : ev_set_pa;
        sf_ev_info  <= ev_ecc_info;
      end else if (bi_ev_timeout) begin
        sf_ev_class <= VH_EV_BI_TIMEOUT;
        sf_ev_addr  <= {bi_ev_line, 6'd0};
        sf_ev_info  <= {8'd0, 1'b0, EW_BI, 1'b0, bi_ev_idx};
      end else if (ev_ce) begin
        sf_ev_class <= VH_EV_SF_CE;
        sf_ev_addr  <= ev_set_pa;
        sf_ev_info  <= ev_ecc_info;
      end else begin
        sf_ev_class <= VH_EV_REPL_ECC;
        sf_ev_addr  <= ev_set_pa;
        sf_ev_info  <= ev_ecc_info;
      end
      sf_perf_evict <= ins_alloc || ins_re;
    end
  end

endmodule

// Snoop filter P3 and P4 stages: picks the hit and allocation way from the decoded row,
// decides recovery and reinstall passes with the back-invalidation buffer, and builds the P4
// row and insert. The SF events are also raised here. The arrays, the P2 decode and the P5
// write registers stay in vh_sf.
`include "vh_widths.vh"

module vh_sf_pipe #(
    parameter SET_W = 10,
    parameter TAG_W = 27,
    parameter TC_W  = 7,
    parameter SD_W  = 40,
    parameter SC_W  = 7,
    parameter WAYS  = 16,
    parameter PC_W  = 5
) (
    input wire clk,
    input wire rst_n,

    input wire [`VH_SLICE_W-1:0] strap_slice_idx,

    // Decoded row of the op in P2
    input wire                      pipe_p2_valid,
    input wire [     `VH_OPK_W-1:0] pipe_p2_kind,
    input wire [     `VH_SLA_W-1:0] pipe_p2_sla,
    input wire [          WAYS-1:0] dir_p2_pin_sf,
    input wire [WAYS*(TAG_W+1)-1:0] pipe_p2_tagw,
    input wire [     WAYS*SD_W-1:0] pipe_p2_statew,
    input wire [          WAYS-1:0] pipe_p2_hitv,
    input wire [        2*WAYS-1:0] pipe_p2_class,
    input wire [          WAYS-1:0] pipe_p2_tag_fix,
    input wire [          WAYS-1:0] pipe_p2_tag_ue,
    input wire [          WAYS-1:0] pipe_p2_state_ce,
    input wire [          WAYS-1:0] pipe_p2_state_ue_valid,
    input wire [          WAYS-1:0] pipe_p2_state_ue_free,
    input wire [          WAYS-2:0] pipe_p2_plru,
    input wire                      pipe_p2_plru_ue,
    input wire                      pipe_p2_plru_err,
    input wire [          PC_W-1:0] pipe_p2_plru_syn,
    input wire [          WAYS-1:0] pipe_p2_err,
    input wire [        3*WAYS-1:0] pipe_p2_err_word,
    input wire [        8*WAYS-1:0] pipe_p2_err_syn,

    // P3
    output wire                      sf_p3_hit,
    output wire [     `VH_WAY_W-1:0] sf_p3_way,
    output wire [`VH_SF_STATE_W-1:0] sf_p3_state,
    output wire [    `VH_CORE_W-1:0] sf_p3_owner,
    output wire [    `VH_CORE_N-1:0] sf_p3_sharers,
    output wire                      sf_p3_unconfirmed,
    output wire                      sf_p3_alloc_ok,
    output wire                      sf_p3_victim_valid,
    output wire                      sf_p3_bi_hit,
    output wire                      sf_p3_bi_full,
    output wire                      sf_p3_replay,

    // Back-invalidation buffer lookup, insert, reinstall and timeouts
    input  wire                      pipe_look_hit,
    input  wire                      pipe_look_free_any,
    input  wire [      `VH_BI_W-1:0] pipe_look_free_idx,
    input  wire [     `VH_GEN_W-1:0] pipe_look_free_gen,
    input  wire                      pipe_look_free_clean,
    input  wire [    `VH_CORE_N-1:0] pipe_look_free_owed,
    input  wire                      pipe_look_free_moved,
    output wire                      pipe_look_miss,
    input  wire                      pipe_look_reinstall,
    input  wire                      pipe_look_reinstall_own,
    input  wire [      `VH_BI_W-1:0] pipe_look_reinstall_idx,
    input  wire [     `VH_GEN_W-1:0] pipe_look_reinstall_gen,
    input  wire                      pipe_look_own_valid,
    input  wire [    `VH_CORE_N-1:0] pipe_look_own_owed,
    output wire                      pipe_look_own_miss,
    input  wire [    `VH_CORE_N-1:0] pipe_look_reinstall_vec,
    input  wire [         TAG_W-1:0] pipe_look_reinstall_tag,
    input  wire [`VH_SF_STATE_W-1:0] pipe_look_reinstall_state,
    input  wire [    `VH_CORE_W-1:0] pipe_look_reinstall_owner,
    output wire [         TAG_W-1:0] pipe_p4_re_tag,
    output wire                      pipe_look_re_ok,
    output wire                      pipe_ins_valid,
    output wire [      `VH_BI_W-1:0] pipe_ins_idx,
    output wire [     `VH_GEN_W-1:0] pipe_ins_gen,
    output wire [         TAG_W-1:0] pipe_ins_tag,
    output wire [    `VH_CORE_N-1:0] pipe_ins_vec,
    output wire [`VH_SF_STATE_W-1:0] pipe_ins_state,
    output wire [    `VH_CORE_W-1:0] pipe_ins_owner,
    output wire [    `VH_NODE_W-1:0] pipe_ins_node,
    output wire                      pipe_re_done,
    output wire [      `VH_BI_W-1:0] pipe_re_idx,
    input  wire                      pipe_bi_timeout,
    input  wire                      pipe_bi_uncontained,
    input  wire [      `VH_BI_W-1:0] pipe_bi_idx,
    input  wire [    `VH_LINE_W-1:0] pipe_bi_line,
    output wire                      pipe_bi_ready,

    // P4 command
    input wire                      dir_p4_valid,
    input wire [     `VH_OPK_W-1:0] dir_p4_kind,
    // Only the tag of the P4 line is used, because the set comes from the unit's own P4 register
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `VH_SLA_W-1:0] dir_p4_sla,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `VH_AOP_W-1:0] dir_p4_sf_op,
    input wire [`VH_SF_STATE_W-1:0] dir_p4_sf_state,
    input wire [    `VH_CORE_W-1:0] dir_p4_sf_owner,
    input wire [    `VH_CORE_N-1:0] dir_p4_sf_sharers,
    input wire                      dir_p4_sf_unconfirmed,

    // Row for the P5 write
    output wire                           pipe_p4_we,
    output wire [              SET_W-1:0] pipe_p4_set,
    output wire [WAYS*(TAG_W+1+TC_W)-1:0] pipe_p4_tag_wdata,
    output wire [   WAYS*(SD_W+SC_W)-1:0] pipe_p4_state_wdata,
    output wire [        WAYS-1+PC_W-1:0] pipe_p4_plru_wdata,

    // RAS and performance
    output reg                     sf_ev_valid,
    output reg [     `VH_EV_W-1:0] sf_ev_class,
    output reg [     `VH_PA_W-1:0] sf_ev_addr,
    output reg [   `VH_NODE_W-1:0] sf_ev_node,
    output reg [`VH_EV_INFO_W-1:0] sf_ev_info,
    output reg [     `VH_EV_N-1:0] sf_ev_cnt,
    output reg                     sf_perf_evict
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

  localparam TD_W = TAG_W + 1;
  localparam SD_OWN_LSB = VH_CORE_N;
  localparam SD_ST_LSB = VH_CORE_N + VH_CORE_W;
  localparam SD_UNC_BIT = SD_ST_LSB + VH_SF_STATE_W;
  localparam PD_W = WAYS - 1;

  // Event info word fields
  localparam [2:0] EW_PLRU = 3'd3;

  // Every core that may hold the line, owner included
  function [VH_CORE_N-1:0] holder_vec;
    input [SD_ST_LSB+1:0] word;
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

  // First way with an error, for the log
  wire [3:0] p2_err_way;
  wire p2_err_any;

  assign p2_err_way = first_of16(pipe_p2_err);
  assign p2_err_any = |(pipe_p2_err);

  genvar gi;

  // Ways whose holders miss every core that owes the offered entry and generation. We compare in
  // P2 and register the result, to keep the owed vector off the P3 way pick.
  // The same compare is made for the own slot of a holding entry of the set.
  wire [WAYS-1:0] p2_fits;
  wire [WAYS-1:0] p2_own_fits;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_fits
      wire [VH_CORE_N-1:0] holders = holder_vec(pipe_p2_statew[gi*SD_W+:SD_ST_LSB+2]);

      assign p2_fits[gi] = ~|(holders & pipe_look_free_owed);
      assign p2_own_fits[gi] = pipe_look_own_valid && ~|(holders & pipe_look_own_owed);
    end
  endgenerate

  // P3 registers
  reg                 p3_valid;
  reg [     WAYS-1:0] p3_fits;
  reg [     WAYS-1:0] p3_own_fits;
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
      p3_valid <= pipe_p2_valid;
      p3_kind <= pipe_p2_kind;
      p3_hitv <= pipe_p2_valid ? pipe_p2_hitv : {WAYS{1'b0}};
      p3_state_ue <= pipe_p2_state_ue_valid;
      p3_tag_ue <= pipe_p2_tag_ue;
      p3_fix <= (|pipe_p2_tag_fix) || (|pipe_p2_state_ce) || (|pipe_p2_state_ue_free) || pipe_p2_plru_err;
      p3_ev_ce <= (|pipe_p2_tag_fix) || (|pipe_p2_state_ce);
      p3_ev_state_free <= |pipe_p2_state_ue_free;
      p3_ev_plru <= pipe_p2_plru_err;
    end
  end

  always @(posedge clk) begin
    p3_set <= pipe_p2_sla[SET_W-1:0];
    p3_pin <= dir_p2_pin_sf;
    p3_fits <= p2_fits;
    p3_own_fits <= p2_own_fits;
    p3_tagw <= pipe_p2_tagw;
    p3_statew <= pipe_p2_statew;
    p3_plru <= pipe_p2_plru_ue ? {PD_W{1'b0}} : pipe_p2_plru;
    p3_class <= pipe_p2_class;
    if (p2_err_any) begin
      p3_ev_way  <= p2_err_way;
      p3_ev_word <= pipe_p2_err_word[p2_err_way*3+:3];
      p3_ev_syn  <= pipe_p2_err_syn[p2_err_way*8+:8];
    end else begin
      p3_ev_way  <= 4'd0;
      p3_ev_word <= EW_PLRU;
      p3_ev_syn  <= {{(8 - PC_W) {1'b0}}, pipe_p2_plru_syn};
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

  // P3 allocation way: a free unpinned way, else the fewest holders with the pseudo-LRU as tiebreak.
  // While no free entry has a generation that nobody owes, a way whose holders owe the offered
  // generation is passed over, so that a silent core cannot hold up the whole set.
  // The clean flag of the offer arrives late in the cycle, so we pick a way both with and without
  // the owed filter and let the flag choose between them.
  wire [WAYS-1:0] p3_free_cand = ~p3_validv & ~p3_pin;
  wire [3:0] p3_free_way;
  wire p3_free_any;
  reg [WAYS-1:0] p3_cand_all;
  reg [WAYS-1:0] p3_cand_fit;
  reg [WAYS-1:0] p3_class_mask[0:3];
  reg [WAYS-1:0] p3_class_any[0:3];
  reg p3_class_fit;

  assign p3_free_way = first_of16(p3_free_cand);
  assign p3_free_any = |(p3_free_cand);

  integer cw;
  integer cc;
  // When every unpinned way owes the offer we fall back to the unfiltered classes. An empty
  // candidate vector would let the tree walk end on a pinned way whose fill is still on its way.
  always @* begin
    for (cc = 0; cc < 4; cc = cc + 1) begin
      for (cw = 0; cw < WAYS; cw = cw + 1) begin
        p3_class_any[cc][cw]  = p3_validv[cw] && !p3_pin[cw] && (p3_class[cw*2+:2] == cc[1:0]);
        p3_class_mask[cc][cw] = p3_class_any[cc][cw] && (p3_fits[cw] || p3_own_fits[cw]);
      end
    end
    p3_class_fit = |(p3_class_mask[0] | p3_class_mask[1] | p3_class_mask[2] | p3_class_mask[3]);
    if (!p3_class_fit) for (cc = 0; cc < 4; cc = cc + 1) p3_class_mask[cc] = p3_class_any[cc];

    if (|p3_class_any[0]) p3_cand_all = p3_class_any[0];
    else if (|p3_class_any[1]) p3_cand_all = p3_class_any[1];
    else if (|p3_class_any[2]) p3_cand_all = p3_class_any[2];
    else p3_cand_all = p3_class_any[3];

    if (|p3_class_mask[0]) p3_cand_fit = p3_class_mask[0];
    else if (|p3_class_mask[1]) p3_cand_fit = p3_class_mask[1];
    else if (|p3_class_mask[2]) p3_cand_fit = p3_class_mask[2];
    else p3_cand_fit = p3_class_mask[3];
  end

  // Way, victim and fits bits for a clean offer (all) and for an owed one (fit)
  wire [3:0] p3_way_all = p3_free_any ? p3_free_way : plru_pick(p3_plru, p3_cand_all);
  wire [3:0] p3_way_fit = p3_free_any ? p3_free_way : plru_pick(p3_plru, p3_cand_fit);
  wire p3_victim_all = p3_validv[p3_way_all];
  wire p3_victim_fit = p3_validv[p3_way_fit];
  wire p3_fits_fit = p3_fits[p3_way_fit];
  wire p3_own_fits_all = p3_own_fits[p3_way_all];
  wire p3_own_fits_fit = p3_own_fits[p3_way_fit];

  wire [3:0] p3_alloc_way = pipe_look_free_clean ? p3_way_all : p3_way_fit;
  wire p3_alloc_victim = pipe_look_free_clean ? p3_victim_all : p3_victim_fit;
  wire p3_alloc_own_fits = pipe_look_free_clean ? p3_own_fits_all : p3_own_fits_fit;
  wire p3_alloc_ok = |(~p3_pin);
  wire [3:0] p3_way = p3_hit_any ? p3_hit_way : p3_alloc_way;
  wire [SD_W-1:0] p3_hit_state = p3_hit_any ? p3_statew[p3_hit_way*SD_W+:SD_W] : {SD_W{1'b0}};

  // P3 compare of every way's tag against the op behind, for the buffer check of the insert this
  // op may make in P4
  wire [WAYS-1:0] p3_bi_way_eq;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_bi_eq
      assign p3_bi_way_eq[gi] = p3_tagw[gi*TD_W+:TAG_W] == pipe_p2_sla[36:SET_W];
    end
  endgenerate

  // An entry for the victim at the allocation way, and for a lost state word, which may have been
  // held by any core. The way fits only when the offer it was compared with in P2 still stands.
  wire p3_victim_fits = pipe_look_free_clean || (p3_fits_fit && !pipe_look_free_moved);
  wire p3_free_victim = pipe_look_free_any && p3_victim_fits;
  wire p3_free_lost = pipe_look_free_any && pipe_look_free_clean;

  assign pipe_look_miss = p3_valid && p3_victim_fit && pipe_look_free_any &&
      !pipe_look_free_clean && !pipe_look_free_moved && !p3_fits_fit;

  // P3 recovery: one lost state word per pass, any number of lost tags
  wire [3:0] p3_rec_way = first_of16(p3_state_ue);
  wire [WAYS-1:0] p3_rec_onehot = 16'd1 << p3_rec_way;
  wire p3_rec_any;

  assign p3_rec_any = |(p3_state_ue);

  wire p3_rec_do = p3_valid && p3_rec_any && p3_free_lost;
  wire p3_recover = p3_valid && (p3_rec_any || (|p3_tag_ue));

  // P3 reinstall of the cores a timed-out back-invalidation left unanswered. Any op in the line's
  // set can carry it because the set interlock makes that op the only one touching the row. A
  // request is replayed, since its own decision was made on the row before the reinstall. An
  // entry with nothing else left hands its own slot to the victim, so a full buffer cannot hold
  // the reinstall up.
  wire p3_re_try = pipe_look_reinstall && !p3_recover;
  wire p3_re_own = p3_re_try && pipe_look_reinstall_own && p3_alloc_own_fits;
  assign pipe_look_own_miss = p3_re_try && pipe_look_reinstall_own && p3_alloc_victim &&
      !p3_alloc_own_fits;
  wire p3_re_do = p3_re_try && p3_alloc_ok && (!p3_alloc_victim || p3_free_victim || p3_re_own);
  wire p3_replay = p3_recover || (p3_re_do && p3_kind == VH_OPK_REQ);

  assign sf_p3_hit = p3_valid && p3_hit_any;
  assign sf_p3_way = p3_way;
  assign sf_p3_state = p3_hit_state[SD_ST_LSB+:2];
  assign sf_p3_owner = p3_hit_state[SD_OWN_LSB+:VH_CORE_W];
  assign sf_p3_sharers = p3_hit_state[VH_CORE_N-1:0];
  assign sf_p3_unconfirmed = p3_hit_state[SD_UNC_BIT];
  assign sf_p3_alloc_ok = p3_alloc_ok;
  assign sf_p3_victim_valid = !p3_hit_any && p3_alloc_ok && p3_alloc_victim;
  assign sf_p3_bi_full = !p3_free_victim;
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
  reg [VH_SF_STATE_W-1:0] p4_re_state;
  reg [VH_CORE_W-1:0] p4_re_owner;
  reg [3:0] p4_re_way;
  reg p4_re_victim;
  reg [2:0] p4_bi_idx;
  reg [VH_GEN_W-1:0] p4_bi_gen;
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
    p4_re_idx <= pipe_look_reinstall_idx;
    p4_re_vec <= pipe_look_reinstall_vec;
    p4_re_tag <= pipe_look_reinstall_tag;
    p4_re_state <= pipe_look_reinstall_state;
    p4_re_owner <= pipe_look_reinstall_owner;
    p4_re_way <= p3_alloc_way;
    p4_re_victim <= p3_alloc_victim;
    p4_bi_idx <= p3_re_own ? pipe_look_reinstall_idx : pipe_look_free_idx;
    p4_bi_gen <= p3_re_own ? pipe_look_reinstall_gen : pipe_look_free_gen;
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
    p4_bi_set_eq <= p3_set == pipe_p2_sla[SET_W-1:0];
  end

  // P4 command
  wire p4_init = p4_valid && (p4_kind == VH_OPK_INIT);
  wire p4_recover = p4_rec || (|p4_tag_ue);
  wire p4_op_live = dir_p4_valid && p4_live_ok;
  wire [1:0] p4_op = p4_op_live ? dir_p4_sf_op : VH_AOP_NOP;
  wire [TAG_W-1:0] p4_new_tag = dir_p4_sla[36:SET_W];
  wire [SD_W-1:0] p4_new_state = {
    dir_p4_sf_unconfirmed, dir_p4_sf_state, dir_p4_sf_owner, dir_p4_sf_sharers
  };
  wire [3:0] p4_ins_way = p4_re ? p4_re_way : p4_way;
  // The mark stays behind, because every reinstall from the buffer sets it again
  wire [SD_ST_LSB+1:0] p4_ins_statew = p4_statew[p4_ins_way*SD_W+:SD_ST_LSB+2];
  wire [TAG_W-1:0] p4_rec_tag = p4_tagw[p4_rec_way*TD_W+:TAG_W];

  // Reinstalled line: the buffer hands over U or O only for an owner that stayed silent and sent
  // no data. The entry has then put the line into the LLC with every chunk poisoned, so the owner
  // is kept beside a dirty LLC copy on purpose. Its own copy, if it still has one, is the newer
  // one. Every other silent core held at most a clean shared copy and goes back as a sharer. The
  // sharer vector keeps the owner's bit, because the tracker takes a core as listed only from
  // that vector. Every reinstalled line is unconfirmed, since its cores never answered.
  wire re_any = |p4_re_vec;
  wire re_keep_owner = p4_re_state == VH_SF_U || p4_re_state == VH_SF_O;
  reg [SD_W-1:0] re_new_state;

  always @* begin
    if (!re_any) re_new_state = {1'b0, VH_SF_I, {VH_CORE_W{1'b0}}, {VH_CORE_N{1'b0}}};
    else if (re_keep_owner) re_new_state = {1'b1, p4_re_state, p4_re_owner, p4_re_vec};
    else re_new_state = {1'b1, VH_SF_S, {VH_CORE_W{1'b0}}, p4_re_vec};
  end

  // Back-invalidation insert: lost state word, reinstall victim or allocation victim
  wire ins_alloc = (p4_op == VH_AOP_ALLOC) && p4_victim;
  wire ins_re = p4_re && p4_re_victim;
  assign pipe_ins_valid = p4_rec || ins_re || ins_alloc;
  assign pipe_ins_tag   = p4_tagw[p4_bi_way*TD_W+:TAG_W];
  assign pipe_ins_vec   = p4_rec ? {VH_CORE_N{1'b1}} : holder_vec(p4_ins_statew);
  // A lost state word names no owner
  assign pipe_ins_state = p4_rec ? VH_SF_S : p4_ins_statew[SD_ST_LSB+:VH_SF_STATE_W];
  assign pipe_ins_owner = p4_ins_statew[SD_OWN_LSB+:VH_CORE_W];

  // Only the owner can send dirty data home, and any core can after a lost state word
  wire [VH_SF_STATE_W-1:0] ins_state = p4_ins_statew[SD_ST_LSB+:VH_SF_STATE_W];
  wire ins_owned = (ins_state == VH_SF_U) || (ins_state == VH_SF_O);
  assign pipe_ins_node = p4_rec ? VH_NODE_ANY : !ins_owned ? VH_NODE_NONE :
      {{(VH_NODE_W - VH_CORE_W) {1'b0}}, p4_ins_statew[SD_OWN_LSB+:VH_CORE_W]};

  // A request for the line moving into the buffer now must replay like one that finds it there
  assign sf_p3_bi_hit = p3_valid && (pipe_look_hit || (pipe_ins_valid && p4_bi_set_eq &&
      p4_bi_way_eq[p4_bi_way]));

  // Row write
  wire p4_touch = p4_re || (p4_op == VH_AOP_ALLOC) ||
      (p4_op_live && (dir_p4_kind == VH_OPK_REQ) && p4_hit && (p4_op != VH_AOP_INV));
  assign pipe_p4_we = p4_valid && (p4_init || p4_fix || p4_recover || p4_re || p4_touch ||
      (p4_op != VH_AOP_NOP));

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
      .row_tag_wdata(pipe_p4_tag_wdata),
      .row_state_wdata(pipe_p4_state_wdata),
      .row_plru_wdata(pipe_p4_plru_wdata)
  );

  // Events
  wire ev_ce = p4_ev_ce;
  wire ev_plru = p4_ev_plru;
  wire ev_ue_state = p4_rec || p4_ev_state_free;
  wire ev_ue_tag = |p4_tag_ue;
  wire ev_uncontained = ev_ue_tag || pipe_bi_uncontained;
  wire ev_bi = pipe_bi_timeout || pipe_bi_uncontained;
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
      sf_ev_cnt[VH_EV_BI_TIMEOUT] <= pipe_bi_timeout;
      sf_ev_valid <= ev_ce || ev_plru || ev_ue_state || ev_ue_tag || ev_bi;
      sf_ev_node <= 7'd0;
      if (ev_ue_tag) begin
        sf_ev_class <= VH_EV_SF_UE_TAG;
        sf_ev_addr  <= ev_set_pa;
        sf_ev_info  <= ev_ecc_info;
      end else if (ev_ue_state) begin
        sf_ev_class <= VH_EV_SF_UE_STATE;
        sf_ev_addr  <= p4_rec ? ev_known_pa : ev_set_pa;
        sf_ev_info  <= ev_ecc_info;
      end else if (ev_bi) begin
        sf_ev_class <= pipe_bi_timeout ? VH_EV_BI_TIMEOUT : VH_EV_UNCONTAINED;
        sf_ev_addr  <= {pipe_bi_line, 6'd0};
        sf_ev_info  <= {13'd0, pipe_bi_idx};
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

  // Outputs to the buffer and the P5 write
  assign pipe_look_re_ok = p3_valid && (p3_kind != VH_OPK_INIT);
  assign pipe_ins_idx = p4_bi_idx;
  assign pipe_ins_gen = p4_bi_gen;
  assign pipe_re_done = p4_re;
  assign pipe_re_idx = p4_re_idx;
  assign pipe_p4_re_tag = p4_re_tag;
  assign pipe_p4_set = p4_set;
  // The SF's own uncorrectable errors take the log first, and timeouts wait for them
  assign pipe_bi_ready = !(ev_ue_tag || ev_ue_state);

endmodule

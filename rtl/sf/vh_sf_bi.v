// Back-invalidation buffer of the snoop filter.
// Each of the eight entries holds a line that has left the filter (an eviction victim or a way
// with an uncorrectable state word) until every listed core has been invalidated. An entry sends
// one SnpCleanInvalid job, collects the snoop and data completions, asks for a BIA pass when dirty
// data came home, and retires on the fill of its line buffer. An entry that times out aborts its
// job, closes a line buffer still missing data, and puts the unanswered cores back into the filter
// with a pass of its own unless another op in its set does it first. The evicted line's owner is
// kept for that reinstall, so only a core that the filter already named can become owner again.
// A core that was snooped by a timed-out job owes its SnpResp, and no later job of that entry and
// generation snoops it until the answer has come.
`include "vh_widths.vh"

module vh_sf_bi #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [  `VH_SLICE_W-1:0] strap_slice_idx,
    input wire                     trk_tick,
    input wire [`VH_TIMEOUT_W-1:0] cfg_bi_timeout,
    input wire                     bi_ev_ready,

    // Line of the op entering P2, and the P3 lookup
    input  wire [     `VH_SLA_W-1:0] bi_look_p1_sla,
    input  wire                      bi_look_re_ok,
    output wire                      bi_look_hit,
    output wire                      bi_look_free_any,
    output wire [      `VH_BI_W-1:0] bi_look_free_idx,
    output wire [     `VH_GEN_W-1:0] bi_look_free_gen,
    output wire                      bi_look_free_clean,
    output wire [    `VH_CORE_N-1:0] bi_look_free_owed,
    output reg                       bi_look_free_moved,
    input  wire                      bi_look_miss,
    output wire                      bi_look_reinstall,
    output wire                      bi_look_reinstall_own,
    output wire [      `VH_BI_W-1:0] bi_look_reinstall_idx,
    output wire [     `VH_GEN_W-1:0] bi_look_reinstall_gen,
    output wire                      bi_look_own_valid,
    output wire [    `VH_CORE_N-1:0] bi_look_own_owed,
    input  wire                      bi_look_own_miss,
    output wire [    `VH_CORE_N-1:0] bi_look_reinstall_vec,
    output wire                      bi_look_reinstall_shared,
    output wire [`VH_SF_STATE_W-1:0] bi_look_reinstall_state,
    output wire [    `VH_CORE_W-1:0] bi_look_reinstall_owner,
    output wire [        36-SET_W:0] bi_look_reinstall_tag,

    // P4 insert
    input wire                      bi_ins_valid,
    input wire [      `VH_BI_W-1:0] bi_ins_idx,
    input wire [     `VH_GEN_W-1:0] bi_ins_gen,
    input wire [        36-SET_W:0] bi_ins_tag,
    input wire [    `VH_CORE_N-1:0] bi_ins_vec,
    input wire [`VH_SF_STATE_W-1:0] bi_ins_state,
    input wire [    `VH_CORE_W-1:0] bi_ins_owner,
    input wire [    `VH_NODE_W-1:0] bi_ins_node,

    // P4 of a BIA or reinstall pass, and a reinstall done by any op
    input wire                bi_pass_valid,
    input wire                bi_repass_valid,
    input wire [`VH_BI_W-1:0] bi_pass_idx,
    input wire                bi_re_done,
    input wire [`VH_BI_W-1:0] bi_re_idx,

    // Snoop engine
    output wire                  sf_snp_job_valid,
    output wire [  `VH_BI_W-1:0] sf_snp_job_bi,
    output wire [ `VH_GEN_W-1:0] sf_snp_job_gen,
    output wire [`VH_LINE_W-1:0] sf_snp_job_line,
    output wire [`VH_CORE_N-1:0] sf_snp_job_vec,
    input  wire                  snp_sf_job_ready,
    output reg                   sf_snp_abort_valid,
    output reg  [  `VH_BI_W-1:0] sf_snp_abort_bi,
    input  wire                  snp_sf_done_valid,
    input  wire [  `VH_BI_W-1:0] snp_sf_done_bi,
    input  wire                  snp_sf_done_dhome,
    input  wire                  snp_sf_done_pdirty,
    input  wire [`VH_CORE_N-1:0] snp_sf_done_unanswered,
    input  wire [`VH_CORE_N-1:0] snp_sf_done_owed,
    input  wire                  snp_sf_late_valid,
    input  wire [  `VH_BI_W-1:0] snp_sf_late_bi,
    input  wire [ `VH_GEN_W-1:0] snp_sf_late_gen,
    input  wire [`VH_CORE_W-1:0] snp_sf_late_core,

    // Line buffers
    output reg                   sf_dbuf_arm_valid,
    output reg  [  `VH_BI_W-1:0] sf_dbuf_arm_bi,
    output reg  [ `VH_GEN_W-1:0] sf_dbuf_arm_gen,
    output reg  [`VH_NODE_W-1:0] sf_dbuf_arm_node,
    output reg                   sf_dbuf_close_valid,
    output reg  [  `VH_BI_W-1:0] sf_dbuf_close_bi,
    input  wire                  dbuf_sf_done_valid,
    input  wire [  `VH_BI_W-1:0] dbuf_sf_done_bi,
    input  wire                  dbuf_sf_done_pdirty,
    input  wire                  dbuf_sf_done_closed,
    input  wire                  lld_wr_done_valid,
    input  wire [ `VH_BUF_W-1:0] lld_wr_done_buf,

    // Pipeline pass requests
    output wire                 sf_p0_req_valid,
    output reg  [`VH_OPK_W-1:0] sf_p0_req_kind,
    output wire [ `VH_BI_W-1:0] sf_p0_req_bi,
    output wire [`VH_SLA_W-1:0] sf_p0_req_sla,
    input  wire                 trk_sf_p0_gnt,
    output wire                 bi_freed,

    // Timeout and uncontained events
    output wire                  bi_ev_timeout,
    output wire                  bi_ev_uncontained,
    output wire [  `VH_BI_W-1:0] bi_ev_idx,
    output wire [`VH_LINE_W-1:0] bi_ev_line
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  function [2:0] first_of8;
    input [7:0] vec;
    integer n;
    begin
      first_of8 = 3'd0;
      for (n = 7; n >= 0; n = n - 1) if (vec[n]) first_of8 = n[2:0];
    end
  endfunction

  localparam [6:0] BUF_BI_BASE = VH_BUF_BI_BASE;
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_SEND = 3'd1;
  localparam [ST_W-1:0] ST_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_REQ = 3'd3;
  localparam [ST_W-1:0] ST_PASS = 3'd4;
  localparam [ST_W-1:0] ST_FILL = 3'd5;
  localparam [ST_W-1:0] ST_HOLD = 3'd6;
  localparam [ST_W-1:0] ST_REPASS = 3'd7;
  localparam BACKOFF_W = 7;
  localparam GEN_N = 1 << VH_GEN_W;
  localparam USE_N = VH_BI_N * GEN_N;
  localparam USE_W = VH_BI_W + VH_GEN_W;
  localparam [1:0] BACKOFF_LAST = 2'd3;

  // Cycles a holding entry waits after its reinstall pass found no way to use
  function [BACKOFF_W-1:0] backoff_len;
    input [1:0] step;
    begin
      case (step)
        2'd0: backoff_len = 7'd15;
        2'd1: backoff_len = 7'd31;
        2'd2: backoff_len = 7'd63;
        default: backoff_len = 7'd127;
      endcase
    end
  endfunction

  // Entry state
  reg  [         ST_W-1:0] ent_state           [0:VH_BI_N-1];
  reg  [     VH_GEN_W-1:0] ent_gen             [0:VH_BI_N-1];
  reg  [     VH_SLA_W-1:0] ent_sla             [0:VH_BI_N-1];
  // Cores to snoop until the job ends, then the cores that did not answer
  reg  [    VH_CORE_N-1:0] ent_vec             [0:VH_BI_N-1];
  // Owner of the evicted line and its state, U or O while the owner has not answered, else S
  reg  [VH_SF_STATE_W-1:0] ent_own_state       [0:VH_BI_N-1];
  reg  [    VH_CORE_W-1:0] ent_owner           [0:VH_BI_N-1];
  reg  [      VH_BI_N-1:0] ent_snp_done;
  reg  [      VH_BI_N-1:0] ent_dhome;
  reg  [      VH_BI_N-1:0] ent_data_done;
  reg  [      VH_BI_N-1:0] ent_dirty;
  reg  [      VH_BI_N-1:0] ent_expired;
  reg  [      VH_BI_N-1:0] ent_lost;
  reg  [      VH_BI_N-1:0] ent_abort_pend;
  reg  [      VH_BI_N-1:0] ent_close_pend;
  reg  [      VH_BI_N-1:0] ent_reinstall;
  reg  [              3:0] ent_timer           [0:VH_BI_N-1];
  // Events waiting for the log: the timeout of the snoop responses, the timeout of data, and
  // the uncontained record of a line filled with poison for missing data
  reg  [      VH_BI_N-1:0] ent_ev_first;
  reg  [      VH_BI_N-1:0] ent_ev_lost;
  reg  [      VH_BI_N-1:0] ent_ev_unc;
  // Wait before a reinstall pass is asked for again after one found no way to use
  reg  [    BACKOFF_W-1:0] ent_backoff         [0:VH_BI_N-1];
  reg  [              1:0] ent_backoff_step    [0:VH_BI_N-1];

  wire [      VH_BI_N-1:0] ent_busy;
  wire [      VH_BI_N-1:0] ent_send;
  wire [      VH_BI_N-1:0] ent_req;
  wire [      VH_BI_N-1:0] ent_hold;
  wire [      VH_BI_N-1:0] ent_idle;
  wire [      VH_BI_N-1:0] ent_match;
  wire [      VH_BI_N-1:0] ent_reinstall_match;
  wire [      VH_BI_N-1:0] ent_expire;
  wire [      VH_BI_N-1:0] ent_complete;
  wire [      VH_BI_N-1:0] ent_has_data;
  wire [      VH_BI_N-1:0] ent_data_now;
  wire [      VH_BI_N-1:0] ent_ev_pend;
  wire [      VH_BI_N-1:0] ent_waiting;

  // Lookup addresses, kept apart from the pipeline's own copies so the compares load nothing else
  reg  [     VH_SLA_W-1:0] look_p2_sla;
  reg  [        SET_W-1:0] look_p3_set;
  reg  [        SET_W-1:0] look_p4_set;
  reg  [      VH_BI_N-1:0] look_p3_match;
  wire [     VH_SLA_W-1:0] ins_sla;

  // A run ends on the limit-th tick, 0 acting as 1, as the tracker timeout does
  wire [              3:0] timer_last;

  assign timer_last = (cfg_bi_timeout == 4'd0) ? 4'd0 : cfg_bi_timeout - 4'd1;

  // Cores that owe a SnpResp to an ended use, by entry and generation. A timed-out job adds the
  // cores it sent a snoop and never heard, and each late answer removes its core. Nothing else
  // clears a bit, because a late answer can come at any time.
  reg  [VH_CORE_N-1:0] use_owed     [0:USE_N-1];
  wire [    USE_N-1:0] use_owed_any;

  genvar gu;
  generate
    for (gu = 0; gu < USE_N; gu = gu + 1) begin : g_use
      localparam [31:0] USE_ENT = gu / GEN_N;
      localparam [31:0] USE_GEN = gu % GEN_N;

      wire ended = snp_sf_done_valid && snp_sf_done_bi == USE_ENT[VH_BI_W-1:0] &&
          ent_gen[USE_ENT] == USE_GEN[VH_GEN_W-1:0];
      wire late = snp_sf_late_valid && snp_sf_late_bi == USE_ENT[VH_BI_W-1:0] &&
          snp_sf_late_gen == USE_GEN[VH_GEN_W-1:0];
      wire [VH_CORE_N-1:0] late_bit = late ? ({{(VH_CORE_N - 1) {1'b0}}, 1'b1} << snp_sf_late_core) :
          {VH_CORE_N{1'b0}};
      wire [VH_CORE_N-1:0] added = ended ? snp_sf_done_owed : {VH_CORE_N{1'b0}};

      assign use_owed_any[gu] = |use_owed[gu];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) use_owed[gu] <= {VH_CORE_N{1'b0}};
        else use_owed[gu] <= (use_owed[gu] | added) & ~late_bit;
      end
    end
  endgenerate

  // Generations with no owed core, per entry. A free entry prefers its next generation, and a
  // holding entry that gives its slot to its own victim the one after its current use.
  wire [ VH_BI_N-1:0] ent_clean_any;
  wire [VH_GEN_W-1:0] ent_clean_gen [0:VH_BI_N-1];
  wire [VH_GEN_W-1:0] ent_own_gen   [0:VH_BI_N-1];

  function [VH_GEN_W-1:0] first_clean;
    input [GEN_N-1:0] clean;
    input [VH_GEN_W-1:0] start;
    integer n;
    reg [VH_GEN_W-1:0] gen;
    begin
      first_clean = start;
      for (n = GEN_N - 1; n >= 0; n = n - 1) begin
        gen = start + n[VH_GEN_W-1:0];
        if (clean[gen]) first_clean = gen;
      end
    end
  endfunction

  generate
    for (gu = 0; gu < VH_BI_N; gu = gu + 1) begin : g_clean
      wire [GEN_N-1:0] clean = ~use_owed_any[gu*GEN_N+:GEN_N];

      assign ent_clean_any[gu] = |clean;
      assign ent_clean_gen[gu] = first_clean(clean, ent_gen[gu]);
      assign ent_own_gen[gu]   = first_clean(clean, ent_gen[gu] + 2'd1);
    end
  endgenerate

  // An entry that frees moves on to its next generation. A B-error restore that waits for its
  // line to leave the buffer retries on this.
  wire [VH_BI_N-1:0] gen_low;
  reg  [VH_BI_N-1:0] gen_low_seen;
  assign bi_freed = |(gen_low ^ gen_low_seen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gen_low_seen <= {VH_BI_N{1'b0}};
    else gen_low_seen <= gen_low;
  end

  genvar gi;
  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_flags
      assign gen_low[gi] = ent_gen[gi][0];
      assign ent_busy[gi] = ent_state[gi] != ST_FREE;
      assign ent_send[gi] = ent_state[gi] == ST_SEND;
      assign ent_req[gi] = ent_state[gi] == ST_REQ;
      assign ent_hold[gi] = ent_state[gi] == ST_HOLD;
      // Nothing but the reinstall is left, so the entry may take its own victim
      assign ent_idle[gi] = ent_state[gi] == ST_HOLD || ent_state[gi] == ST_REPASS;
      assign ent_match[gi] = ent_busy[gi] && look_p3_match[gi];
      assign ent_reinstall_match[gi] = bi_look_re_ok && ent_reinstall[gi] &&
          (ent_sla[gi][SET_W-1:0] == look_p3_set) && (ent_state[gi] == ST_REQ ||
          ent_state[gi] == ST_PASS || ent_state[gi] == ST_FILL || ent_idle[gi]);
      assign ent_data_now[gi] = dbuf_sf_done_valid && (dbuf_sf_done_bi == gi);
      // The timer runs twice at most: once for the snoop responses, and once more for data that
      // a snoopee promised home
      assign ent_expire[gi] = (ent_state[gi] == ST_WAIT) && trk_tick &&
          (ent_timer[gi] == timer_last) && (ent_snp_done[gi] ?
          (ent_dhome[gi] && !ent_lost[gi] && !ent_data_now[gi]) : !ent_expired[gi]);
      // After a timeout the line buffer is always waited for, because a core whose SnpResp never
      // counted may still have sent the only dirty copy
      assign ent_has_data[gi] = (ent_dhome[gi] || ent_expired[gi]) && ent_data_done[gi] &&
          ent_dirty[gi];
      assign ent_complete[gi] = (ent_state[gi] == ST_WAIT) && ent_snp_done[gi] &&
          (!(ent_dhome[gi] || ent_expired[gi]) || ent_data_done[gi]);
      assign ent_waiting[gi] = ent_backoff[gi] != {BACKOFF_W{1'b0}};
    end
  endgenerate

  assign ent_ev_pend = ent_ev_first | ent_ev_lost | ent_ev_unc;

  // P3 lookup, counting the insert now in P4. An entry named by a waiting pass request keeps its
  // line until the grant, and an entry with a timeout still to log keeps it until the log takes
  // it, so neither is handed out again before then.
  reg req_lock;
  reg [2:0] req_idx;
  wire [VH_BI_N-1:0] ins_onehot = bi_ins_valid ? (8'd1 << bi_ins_idx) : 8'd0;
  wire [VH_BI_N-1:0] req_onehot = req_lock ? (8'd1 << req_idx) : 8'd0;
  wire [VH_BI_N-1:0] free_vec = ~ent_busy & ~ins_onehot & ~req_onehot & ~ent_ev_pend;

  // The line compare is made in P2 against the entries as they will be in P3, to keep it off the
  // hit output. An entry written in that cycle is compared with the line it takes. The entry
  // inserted while the op is in P3 is checked by the caller.
  assign bi_look_hit = |ent_match;
  assign ins_sla = {bi_ins_tag, look_p4_set};

  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_p3_match <= {VH_BI_N{1'b0}};
    end else begin
      for (m = 0; m < VH_BI_N; m = m + 1) begin
        if (bi_ins_valid && bi_ins_idx == m[2:0]) look_p3_match[m] <= ins_sla == look_p2_sla;
        else look_p3_match[m] <= ent_sla[m] == look_p2_sla;
      end
    end
  end

  always @(posedge clk) begin
    look_p2_sla <= bi_look_p1_sla;
    look_p3_set <= look_p2_sla[SET_W-1:0];
    look_p4_set <= look_p3_set;
  end

  // Entry and generation offered to the next victim, registered so that P3 only compares the
  // victim's holders with one owed vector. A free entry with a generation that nobody owes fits
  // every victim, and the two lowest such entries are kept, so that the second can serve while
  // the first is being inserted in P4. When there is none, the offer steps through the pairs of
  // free entries, one pair per cycle while the pair's entry is not free and one per victim that
  // met its owed cores.
  wire [  VH_BI_N-1:0] clean_vec = free_vec & ent_clean_any;
  wire [          2:0] clean_first = first_of8(clean_vec);
  wire [  VH_BI_N-1:0] clean_rest = clean_vec & ~(8'd1 << clean_first);
  wire [          2:0] clean_second = first_of8(clean_rest);

  reg                  offer_valid;
  reg  [  VH_BI_W-1:0] offer_idx;
  reg  [ VH_GEN_W-1:0] offer_gen;
  reg                  offer_clean;
  reg  [VH_CORE_N-1:0] offer_owed;
  reg                  spare_valid;
  reg  [  VH_BI_W-1:0] spare_idx;
  reg  [ VH_GEN_W-1:0] spare_gen;
  reg  [    USE_W-1:0] scan_use;
  reg                  miss_last;

  wire [  VH_BI_W-1:0] scan_ent = scan_use[USE_W-1:VH_GEN_W];
  wire                 scan_step = !(|clean_vec) && (!free_vec[scan_ent] || miss_last);
  wire                 next_clean = |clean_vec;
  wire [  VH_BI_W-1:0] next_idx = next_clean ? clean_first : scan_ent;
  wire [ VH_GEN_W-1:0] next_gen = next_clean ? ent_clean_gen[clean_first] : scan_use[VH_GEN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_clean <= 1'b0;
      bi_look_free_moved <= 1'b0;
      spare_valid <= 1'b0;
      scan_use <= {USE_W{1'b0}};
      miss_last <= 1'b0;
    end else begin
      offer_valid <= next_clean || free_vec[scan_ent];
      offer_clean <= next_clean;
      // The ways were compared in P2 with the offer of the cycle before
      bi_look_free_moved <= {next_clean, next_idx, next_gen} != {offer_clean, offer_idx, offer_gen};
      spare_valid <= |clean_rest;
      if (scan_step) scan_use <= scan_use + 1'b1;
      miss_last <= bi_look_miss;
    end
  end

  always @(posedge clk) begin
    offer_idx  <= next_idx;
    offer_gen  <= next_gen;
    offer_owed <= next_clean ? {VH_CORE_N{1'b0}} : use_owed[scan_use];
    spare_idx  <= clean_second;
    spare_gen  <= ent_clean_gen[clean_second];
  end

  // The insert now in P4 may be taking the offered entry
  wire offer_taken = bi_ins_valid && bi_ins_idx == offer_idx;

  assign bi_look_free_any = offer_taken ? spare_valid : offer_valid;
  assign bi_look_free_idx = offer_taken ? spare_idx : offer_idx;
  assign bi_look_free_gen = offer_taken ? spare_gen : offer_gen;
  assign bi_look_free_clean = offer_clean;
  assign bi_look_free_owed = offer_owed;

  assign bi_look_reinstall_idx = first_of8(ent_reinstall_match);
  assign bi_look_reinstall = |(ent_reinstall_match);
  // Own slot of a holding entry. The entry that may carry the reinstall of the op now in P2 is
  // found a cycle early, and its offered generation goes to P2 with the owed cores, as for a free
  // entry. The generation is one with no owed core when the entry has one, else the entry's own
  // pointer, which steps each time a victim met the generation's owed cores.
  reg  [VH_GEN_W-1:0] own_ptr       [0:VH_BI_N-1];
  reg  [ VH_BI_W-1:0] own_idx;
  reg  [VH_GEN_W-1:0] own_gen;
  reg                 own_valid;
  reg                 own_miss_last;
  reg  [ VH_BI_W-1:0] own_miss_idx;
  wire [ VH_BI_N-1:0] own_match;
  wire [VH_GEN_W-1:0] own_try_gen   [0:VH_BI_N-1];

  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_own
      assign own_match[gi] = ent_reinstall[gi] &&
          (ent_sla[gi][SET_W-1:0] == look_p2_sla[SET_W-1:0]) && (ent_state[gi] == ST_REQ ||
          ent_state[gi] == ST_PASS || ent_state[gi] == ST_FILL || ent_idle[gi]);
      assign own_try_gen[gi] = ent_clean_any[gi] ? ent_own_gen[gi] : own_ptr[gi];
    end
  endgenerate

  wire [ VH_BI_W-1:0] own_next_idx = first_of8(own_match);
  wire [VH_GEN_W-1:0] own_next_gen = own_try_gen[own_next_idx];

  assign bi_look_own_valid = |own_match;
  assign bi_look_own_owed  = use_owed[{own_next_idx, own_next_gen}];

  integer o;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (o = 0; o < VH_BI_N; o = o + 1) own_ptr[o] <= {VH_GEN_W{1'b0}};
      own_valid <= 1'b0;
      own_miss_last <= 1'b0;
    end else begin
      own_valid <= |own_match;
      own_miss_last <= bi_look_own_miss;
      if (own_miss_last) own_ptr[own_miss_idx] <= own_ptr[own_miss_idx] + 1'b1;
    end
  end

  always @(posedge clk) begin
    own_idx <= own_next_idx;
    own_gen <= own_next_gen;
    own_miss_idx <= bi_look_reinstall_idx;
  end

  // The pipeline checks the victim against the owed cores it saw in P2
  assign bi_look_reinstall_own = ent_idle[bi_look_reinstall_idx] &&
      !req_onehot[bi_look_reinstall_idx] && !ent_ev_pend[bi_look_reinstall_idx] &&
      own_valid && own_idx == bi_look_reinstall_idx;
  assign bi_look_reinstall_gen = own_gen;

  assign bi_look_reinstall_vec = ent_vec[bi_look_reinstall_idx];
  assign bi_look_reinstall_shared = ent_dhome[bi_look_reinstall_idx] ||
      ent_dirty[bi_look_reinstall_idx];
  assign bi_look_reinstall_state = ent_own_state[bi_look_reinstall_idx];
  assign bi_look_reinstall_owner = ent_owner[bi_look_reinstall_idx];
  assign bi_look_reinstall_tag = ent_sla[bi_look_reinstall_idx][36:SET_W];

  // Snoop job, held until taken
  reg                job_lock;
  reg  [        2:0] job_idx;
  wire [VH_BI_N-1:0] send_cand = ent_send & ~(job_lock ? (8'd1 << job_idx) : 8'd0);
  wire [        2:0] send_idx = first_of8(send_cand);
  wire               send_any = |send_cand;

  wire               job_take = job_lock && snp_sf_job_ready;

  assign sf_snp_job_valid = job_lock;
  assign sf_snp_job_bi = job_idx;
  assign sf_snp_job_gen = ent_gen[job_idx];
  assign sf_snp_job_line = vh_line_of_sla(ent_sla[job_idx], strap_slice_idx);
  assign sf_snp_job_vec = ent_vec[job_idx];

  // The entry is only locked once its vector is known to be nonzero, so an empty job never
  // reaches the snoop engine.
  wire send_pick = send_any && (ent_vec[send_idx] != {VH_CORE_N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_lock <= 1'b0;
      job_idx  <= 3'd0;
    end else if (!job_lock || job_take) begin
      job_lock <= send_pick;
      job_idx  <= send_idx;
    end
  end

  // Pass request, held until granted. An entry with data home asks for a BIA pass that fills the
  // LLC, a holding entry for a reinstall pass. Data passes go first, and a holding entry whose
  // last pass found every way pinned waits out its backoff, so a reinstall that keeps failing
  // neither holds them up nor takes many P0 slots. A holding entry is not picked while an op in
  // P3 may carry its reinstall or P4 does it. The P3 check saw the entry unlocked, so P4 could
  // give the entry's own slot to the victim and change its line under the new request.
  wire req_data = |ent_req;
  wire [VH_BI_N-1:0] re_now = bi_re_done ? (8'd1 << bi_re_idx) : 8'd0;
  wire [VH_BI_N-1:0] req_cand = req_data ? ent_req :
      (ent_hold & ~ent_waiting & ~ent_reinstall_match & ~re_now);
  wire [2:0] req_pick_idx;
  wire req_any;

  assign req_pick_idx = first_of8(req_cand);
  assign req_any = |(req_cand);

  wire req_take = req_lock && trk_sf_p0_gnt;

  assign sf_p0_req_valid = req_lock;
  assign sf_p0_req_bi = req_idx;
  assign sf_p0_req_sla = ent_sla[req_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_lock <= 1'b0;
      req_idx <= 3'd0;
      sf_p0_req_kind <= VH_OPK_BIA;
    end else if (req_take) begin
      req_lock <= 1'b0;
    end else if (!req_lock && req_any) begin
      req_lock <= 1'b1;
      req_idx <= req_pick_idx;
      sf_p0_req_kind <= req_data ? VH_OPK_BIA : VH_OPK_BIR;
    end
  end

  // Abort, one per cycle
  wire [2:0] abort_idx;
  wire abort_any;

  assign abort_idx = first_of8(ent_abort_pend);
  assign abort_any = |(ent_abort_pend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_snp_abort_valid <= 1'b0;
      sf_snp_abort_bi <= 3'd0;
    end else begin
      sf_snp_abort_valid <= abort_any;
      sf_snp_abort_bi <= abort_idx;
    end
  end

  // Close of a line buffer still missing data, one per cycle
  wire [2:0] close_idx;
  wire close_any;

  assign close_idx = first_of8(ent_close_pend);
  assign close_any = |(ent_close_pend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_dbuf_close_valid <= 1'b0;
      sf_dbuf_close_bi <= 3'd0;
    end else begin
      sf_dbuf_close_valid <= close_any;
      sf_dbuf_close_bi <= close_idx;
    end
  end

  // Line buffer arm, the cycle after the insert
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_dbuf_arm_valid <= 1'b0;
      sf_dbuf_arm_bi <= 3'd0;
      sf_dbuf_arm_gen <= 2'd0;
      sf_dbuf_arm_node <= VH_NODE_NONE;
    end else begin
      sf_dbuf_arm_valid <= bi_ins_valid;
      sf_dbuf_arm_bi <= bi_ins_idx;
      sf_dbuf_arm_gen <= bi_ins_gen;
      sf_dbuf_arm_node <= bi_ins_node;
    end
  end

  // Events, one per cycle in entry order. An entry logs its first timeout, then its second, then
  // its uncontained record. Data is lost when the snoopee promised it home and it never came.
  wire [2:0] ev_idx;
  wire ev_any;

  assign ev_idx = first_of8(ent_ev_pend);
  assign ev_any = |(ent_ev_pend);

  wire ev_take = ev_any && bi_ev_ready;
  wire ev_is_timeout = ent_ev_first[ev_idx] || ent_ev_lost[ev_idx];

  assign bi_ev_timeout = ev_take && ev_is_timeout;
  assign bi_ev_uncontained = ev_take && !ev_is_timeout;
  assign bi_ev_idx = ev_idx;

  // Event line through a one-hot select of lines folded per entry. It reads as zero when no
  // event is waiting.
  wire [VH_BI_N-1:0] ev_onehot = ent_ev_pend & ~(ent_ev_pend - 8'd1);
  reg [VH_SLA_W-1:0] ev_sla;
  reg [VH_SLICE_W-1:0] ev_fold;

  integer e;
  always @* begin
    ev_sla  = {VH_SLA_W{1'b0}};
    ev_fold = {VH_SLICE_W{1'b0}};
    for (e = 0; e < VH_BI_N; e = e + 1) begin
      if (ev_onehot[e]) begin
        ev_sla  = ev_sla | ent_sla[e];
        ev_fold = ev_fold | vh_fold_sla(ent_sla[e]);
      end
    end
  end

  assign bi_ev_line = {ev_sla, strap_slice_idx ^ ev_fold};

  // Entries
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < VH_BI_N; k = k + 1) begin
        ent_state[k] <= ST_FREE;
        ent_gen[k] <= {VH_GEN_W{1'b0}};
        ent_timer[k] <= 4'd0;
        ent_backoff[k] <= {BACKOFF_W{1'b0}};
        ent_backoff_step[k] <= 2'd0;
      end
      ent_ev_first   <= {VH_BI_N{1'b0}};
      ent_ev_lost    <= {VH_BI_N{1'b0}};
      ent_ev_unc     <= {VH_BI_N{1'b0}};
      ent_snp_done   <= {VH_BI_N{1'b0}};
      ent_dhome      <= {VH_BI_N{1'b0}};
      ent_data_done  <= {VH_BI_N{1'b0}};
      ent_dirty      <= {VH_BI_N{1'b0}};
      ent_expired    <= {VH_BI_N{1'b0}};
      ent_lost       <= {VH_BI_N{1'b0}};
      ent_abort_pend <= {VH_BI_N{1'b0}};
      ent_close_pend <= {VH_BI_N{1'b0}};
      ent_reinstall  <= {VH_BI_N{1'b0}};
    end else begin
      for (k = 0; k < VH_BI_N; k = k + 1) begin
        case (ent_state[k])
          ST_FREE: begin
            if (bi_ins_valid && bi_ins_idx == k[2:0]) ent_state[k] <= ST_SEND;
          end

          ST_SEND: begin
            if (ent_vec[k] == {VH_CORE_N{1'b0}}) begin
              ent_state[k] <= ST_FREE;
              ent_gen[k]   <= ent_gen[k] + 2'd1;
            end else if (job_take && job_idx == k[2:0]) begin
              ent_state[k] <= ST_WAIT;
            end
          end

          ST_WAIT: begin
            if (trk_tick && (ent_snp_done[k] || !ent_expired[k]))
              ent_timer[k] <= ent_timer[k] + 4'd1;
            if (ent_expire[k]) begin
              if (ent_snp_done[k]) begin
                ent_lost[k] <= 1'b1;
                ent_close_pend[k] <= 1'b1;
                ent_ev_lost[k] <= 1'b1;
                ent_ev_unc[k] <= 1'b1;
              end else begin
                ent_expired[k]  <= 1'b1;
                ent_ev_first[k] <= 1'b1;
                if (!(snp_sf_done_valid && snp_sf_done_bi == k[2:0])) ent_abort_pend[k] <= 1'b1;
              end
            end
            if (snp_sf_done_valid && snp_sf_done_bi == k[2:0]) begin
              ent_timer[k]    <= 4'd0;
              ent_snp_done[k] <= 1'b1;
              ent_dhome[k]    <= snp_sf_done_dhome;
              if (snp_sf_done_pdirty) ent_dirty[k] <= 1'b1;
              // Nothing promised after a timeout: close the buffer, so that beats taken from a
              // core whose SnpResp was dropped are reported, with any missing chunk poisoned
              if ((ent_expired[k] || ent_expire[k]) && !snp_sf_done_dhome && !ent_data_done[k] &&
                  !ent_data_now[k])
                ent_close_pend[k] <= 1'b1;
            end
            if (ent_data_now[k]) begin
              ent_data_done[k] <= 1'b1;
              if (dbuf_sf_done_pdirty) ent_dirty[k] <= 1'b1;
              // A close after the first timeout poisoned the chunks that never came, and the
              // line goes into the LLC when any beat was dirty. Lost data is logged already.
              if (dbuf_sf_done_closed && !ent_lost[k] && (dbuf_sf_done_pdirty || ent_dirty[k]))
                ent_ev_unc[k] <= 1'b1;
            end
            if (ent_complete[k]) begin
              ent_reinstall[k] <= ent_expired[k] && (ent_vec[k] != {VH_CORE_N{1'b0}});
              if (ent_has_data[k]) begin
                ent_state[k] <= ST_REQ;
              end else if (ent_expired[k] && ent_vec[k] != {VH_CORE_N{1'b0}}) begin
                ent_state[k] <= ST_HOLD;
              end else begin
                ent_state[k] <= ST_FREE;
                ent_gen[k]   <= ent_gen[k] + 2'd1;
              end
            end
          end

          ST_REQ: begin
            if (req_take && req_idx == k[2:0]) ent_state[k] <= ST_PASS;
          end

          ST_PASS: begin
            if (bi_pass_valid && bi_pass_idx == k[2:0]) ent_state[k] <= ST_FILL;
          end

          ST_FILL: begin
            if (lld_wr_done_valid && lld_wr_done_buf == {BUF_BI_BASE[6:3], k[2:0]}) begin
              if (ent_reinstall[k] && !(bi_re_done && bi_re_idx == k[2:0])) begin
                ent_state[k] <= ST_HOLD;
              end else begin
                ent_state[k] <= ST_FREE;
                ent_gen[k]   <= ent_gen[k] + 2'd1;
              end
            end
          end

          // Another op in the set may do the reinstall while the entry waits for its own pass. A
          // pass that finds the reinstall still to do sends the entry back to ask again, after a
          // backoff of 16, 32, 64 and then 128 cycles when the pass reinstalled nothing at all.
          ST_HOLD, ST_REPASS: begin
            if (ent_waiting[k]) ent_backoff[k] <= ent_backoff[k] - 1'b1;
            if (bi_re_done && bi_re_idx == k[2:0]) begin
              ent_state[k] <= (bi_ins_valid && bi_ins_idx == k[2:0]) ? ST_SEND : ST_FREE;
              ent_gen[k]   <= ent_gen[k] + 2'd1;
            end else if (ent_state[k] == ST_HOLD) begin
              if (req_take && req_idx == k[2:0]) ent_state[k] <= ST_REPASS;
            end else if (bi_repass_valid && bi_pass_idx == k[2:0]) begin
              ent_state[k] <= ST_HOLD;
              if (!bi_re_done) begin
                ent_backoff[k] <= backoff_len(ent_backoff_step[k]);
                if (ent_backoff_step[k] != BACKOFF_LAST)
                  ent_backoff_step[k] <= ent_backoff_step[k] + 2'd1;
              end
            end
          end

          default: ent_state[k] <= ST_FREE;
        endcase

        if (bi_ins_valid && bi_ins_idx == k[2:0]) begin
          ent_gen[k]          <= bi_ins_gen;
          ent_timer[k]        <= 4'd0;
          ent_snp_done[k]     <= 1'b0;
          ent_dhome[k]        <= 1'b0;
          ent_data_done[k]    <= 1'b0;
          ent_dirty[k]        <= 1'b0;
          ent_expired[k]      <= 1'b0;
          ent_lost[k]         <= 1'b0;
          ent_abort_pend[k]   <= 1'b0;
          ent_close_pend[k]   <= 1'b0;
          ent_reinstall[k]    <= 1'b0;
          ent_backoff[k]      <= {BACKOFF_W{1'b0}};
          ent_backoff_step[k] <= 2'd0;
        end
        if (ev_take && ev_idx == k[2:0]) begin
          if (ent_ev_first[k]) ent_ev_first[k] <= 1'b0;
          else if (ent_ev_lost[k]) ent_ev_lost[k] <= 1'b0;
          else ent_ev_unc[k] <= 1'b0;
        end
        if (abort_any && abort_idx == k[2:0]) ent_abort_pend[k] <= 1'b0;
        if ((close_any && close_idx == k[2:0]) || ent_data_now[k]) ent_close_pend[k] <= 1'b0;
        if (bi_re_done && bi_re_idx == k[2:0]) ent_reinstall[k] <= 1'b0;
      end
    end
  end

  // Entry payload. An owner that answered has given the line up, so it is dropped here and the
  // reinstall then names no owner.
  always @(posedge clk) begin
    if (bi_ins_valid) begin
      ent_sla[bi_ins_idx] <= ins_sla;
      ent_vec[bi_ins_idx] <= bi_ins_vec;
      ent_own_state[bi_ins_idx] <= (bi_ins_state == VH_SF_U || bi_ins_state == VH_SF_O) ?
          bi_ins_state : VH_SF_S;
      ent_owner[bi_ins_idx] <= bi_ins_owner;
    end
    if (snp_sf_done_valid) begin
      ent_vec[snp_sf_done_bi] <= snp_sf_done_unanswered;
      if (!snp_sf_done_unanswered[ent_owner[snp_sf_done_bi]])
        ent_own_state[snp_sf_done_bi] <= VH_SF_S;
    end
  end

endmodule

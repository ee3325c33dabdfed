// Back-invalidation buffer of the snoop filter.
// Each of the eight entries holds a line that has left the filter (an eviction victim or a way
// with an uncorrectable state word) until every listed core has been invalidated. An entry sends
// one SnpCleanInvalid job, collects the snoop and data completions, asks for a BIA pass when dirty
// data came home, and retires on the fill of its line buffer. An owner that has not answered when
// the job ends owes its data, so the entry keeps the line for one more timer run and takes the
// owner's late SnpResp and SnpData in it, and the late SnpResps of the other snooped cores.
// Whatever is still missing then is poisoned and the line goes into the LLC dirty. After a timeout
// the cores that did not answer go back into the filter, a silent owner that sent nothing as owner
// and every other core as a sharer, with a pass of the entry's own unless another op in its set
// does it first. A core that was snooped by a timed-out job owes its SnpResp, and no later job of
// that entry and generation snoops it until the answer has come. vh_sf_bi_slot picks the entry
// and generation of each new victim, and vh_sf_bi_send holds what leaves the buffer.
`include "vh_widths.vh"

module vh_sf_bi #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [  `VH_SLICE_W-1:0] strap_slice_idx,
    input wire [   `VH_CORE_N-1:0] fence_cores,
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
    output wire                      bi_look_free_moved,
    input  wire                      bi_look_miss,
    output wire                      bi_look_reinstall,
    output wire                      bi_look_reinstall_own,
    output wire [      `VH_BI_W-1:0] bi_look_reinstall_idx,
    output wire [     `VH_GEN_W-1:0] bi_look_reinstall_gen,
    output wire                      bi_look_own_valid,
    output wire [    `VH_CORE_N-1:0] bi_look_own_owed,
    input  wire                      bi_look_own_miss,
    output wire [    `VH_CORE_N-1:0] bi_look_reinstall_vec,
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
    output wire                  sf_snp_job_owner_valid,
    output wire [`VH_CORE_W-1:0] sf_snp_job_owner,
    input  wire                  snp_sf_job_ready,
    output wire                  sf_snp_abort_valid,
    output wire [  `VH_BI_W-1:0] sf_snp_abort_bi,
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
    input  wire                  snp_sf_late_dhome,
    input  wire                  snp_sf_late_owed,

    // Fields of the inbound SnpResp, for the answer passed on as late a cycle later
    input wire [2:0] ing_rsp_resp,
    input wire       ing_rsp_wbpend,

    // Silent owners whose data run is open, for the snoop engine's stray check
    output wire [           `VH_BI_N-1:0] sf_snp_owed_open,
    output wire [ `VH_BI_N*`VH_GEN_W-1:0] sf_snp_owed_gen,
    output wire [`VH_BI_N*`VH_CORE_W-1:0] sf_snp_owed_core,

    // Fence, and data owed to ended uses by one core each
    input  wire [               `VH_RQ_N-1:0] fence_nodes,
    input  wire [           `VH_BI_USE_N-1:0] dbuf_sf_owed_use,
    input  wire [`VH_BI_USE_N*`VH_CORE_W-1:0] dbuf_sf_owed_core,
    output wire [             `VH_CORE_N-1:0] sf_fence_owed,

    // Line buffers
    output wire                  sf_dbuf_arm_valid,
    output wire [  `VH_BI_W-1:0] sf_dbuf_arm_bi,
    output wire [ `VH_GEN_W-1:0] sf_dbuf_arm_gen,
    output wire [`VH_NODE_W-1:0] sf_dbuf_arm_node,
    output wire                  sf_dbuf_close_valid,
    output wire [  `VH_BI_W-1:0] sf_dbuf_close_bi,
    input  wire                  dbuf_sf_done_valid,
    input  wire [  `VH_BI_W-1:0] dbuf_sf_done_bi,
    input  wire                  dbuf_sf_done_pdirty,
    input  wire                  dbuf_sf_done_closed,
    input  wire                  lld_wr_done_valid,
    input  wire [ `VH_BUF_W-1:0] lld_wr_done_buf,

    // Pipeline pass requests
    output wire                 sf_p0_req_valid,
    output wire [`VH_OPK_W-1:0] sf_p0_req_kind,
    output wire [ `VH_BI_W-1:0] sf_p0_req_bi,
    output wire [`VH_SLA_W-1:0] sf_p0_req_sla,
    input  wire                 trk_sf_p0_gnt,
    output wire                 bi_freed,

    // Timeout and uncontained events
    output wire                  bi_ev_timeout,
    output wire                  bi_ev_uncontained,
    output wire [  `VH_BI_W-1:0] bi_ev_idx,
    output wire [`VH_LINE_W-1:0] bi_ev_line,

    // line of a fenced-owner record
    input  wire [  `VH_BI_W-1:0] snp_owner_ev_bi,
    output wire [`VH_LINE_W-1:0] sf_owner_ev_line
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_func.vh"
  `include "vh_flit.vh"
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
  // Owner of the evicted line and its state. U or O stays only while that owner is silent and has
  // sent no data, else S.
  reg  [VH_SF_STATE_W-1:0] ent_own_state       [0:VH_BI_N-1];
  reg  [    VH_CORE_W-1:0] ent_owner           [0:VH_BI_N-1];
  reg  [      VH_BI_N-1:0] ent_snp_done;
  reg  [      VH_BI_N-1:0] ent_dhome;
  // The line buffer is armed for the owner, which alone can send data
  reg  [      VH_BI_N-1:0] ent_named;
  // A late SnpResp of the owner said that no data went home
  reg  [      VH_BI_N-1:0] ent_own_clear;
  // The owner had not answered when the job ended, and its SnpResp has not come since
  reg  [      VH_BI_N-1:0] ent_own_silent;
  // Data runs open in the cycle before, when the SnpResp now passed on as late reached the port
  reg  [      VH_BI_N-1:0] ent_run_seen;
  // That SnpResp would keep its core listed after any snoop
  reg                      late_keep;
  reg  [      VH_BI_N-1:0] ent_data_wait;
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
  wire [      VH_BI_N-1:0] ent_late_clear;
  wire [      VH_BI_N-1:0] ent_run_open;
  wire [      VH_BI_N-1:0] ent_late_owner;
  wire [      VH_BI_N-1:0] ent_late_taken;

  // Lookup addresses, kept apart from the pipeline's own copies so the compares load nothing else
  reg  [     VH_SLA_W-1:0] look_p2_sla;
  reg  [        SET_W-1:0] look_p3_set;
  reg  [        SET_W-1:0] look_p4_set;
  reg  [      VH_BI_N-1:0] look_p3_match;
  wire [     VH_SLA_W-1:0] ins_sla;

  // A run ends on the limit-th tick, 0 acting as 1, as the tracker timeout does. The compare is
  // >= so that a limit lowered below the ticks already counted ends the run at the next tick.
  wire [              3:0] timer_last;

  assign timer_last = (cfg_bi_timeout == 4'd0) ? 4'd0 : cfg_bi_timeout - 4'd1;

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
          (ent_timer[gi] >= timer_last) && (ent_snp_done[gi] ? (ent_dhome[gi] &&
          ent_data_wait[gi] && !ent_data_done[gi] && !ent_lost[gi] && !ent_data_now[gi]) :
          !ent_expired[gi]);
      assign ent_has_data[gi] = ent_data_wait[gi] && ent_data_done[gi] && ent_dirty[gi];
      // An answer taken in the run holds the completion back a cycle, so that the reinstall
      // is decided on the vector that leaves that core out
      assign ent_complete[gi] = (ent_state[gi] == ST_WAIT) && ent_snp_done[gi] &&
          (!ent_data_wait[gi] || ent_data_done[gi]) && !ent_late_taken[gi];
      assign ent_late_clear[gi] = snp_sf_late_valid && !snp_sf_late_dhome &&
          snp_sf_late_bi == gi && snp_sf_late_gen == ent_gen[gi] && ent_named[gi] &&
          snp_sf_late_core == ent_owner[gi] && !ent_snp_done[gi];
      // The data run takes answers only while the entry cannot complete, so no answer it takes
      // arrives after the reinstall has been decided
      assign ent_run_open[gi] = (ent_state[gi] == ST_WAIT) && ent_snp_done[gi] &&
          ent_dhome[gi] && ent_data_wait[gi] && !ent_data_done[gi];
      assign ent_late_owner[gi] = snp_sf_late_valid && snp_sf_late_owed &&
          snp_sf_late_bi == gi && snp_sf_late_gen == ent_gen[gi];
      assign ent_late_taken[gi] = snp_sf_late_valid && snp_sf_late_bi == gi &&
          snp_sf_late_gen == ent_gen[gi] && (snp_sf_late_owed || ent_run_seen[gi]);
      assign ent_waiting[gi] = ent_backoff[gi] != {BACKOFF_W{1'b0}};
    end
  endgenerate

  assign ent_ev_pend = ent_ev_first | ent_ev_lost | ent_ev_unc;

  // P3 lookup, counting the insert now in P4. An entry named by a waiting pass request keeps its
  // line until the grant, and an entry with a timeout still to log keeps it until the log takes
  // it, so neither is handed out again before then.
  wire req_lock;
  wire [2:0] req_idx;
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

  // Entry fields for the slot choice and the sends
  wire [ VH_BI_N*VH_GEN_W-1:0] ent_gen_flat;
  wire [ VH_BI_N*VH_SLA_W-1:0] ent_sla_flat;
  wire [VH_BI_N*VH_CORE_N-1:0] ent_vec_flat;

  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_flat
      assign ent_gen_flat[gi*VH_GEN_W+:VH_GEN_W]   = ent_gen[gi];
      assign ent_sla_flat[gi*VH_SLA_W+:VH_SLA_W]   = ent_sla[gi];
      assign ent_vec_flat[gi*VH_CORE_N+:VH_CORE_N] = ent_vec[gi];
    end
  endgenerate

  // Open data runs
  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_owed
      assign sf_snp_owed_core[gi*VH_CORE_W+:VH_CORE_W] = ent_owner[gi];
    end
  endgenerate

  assign sf_snp_owed_open = ent_run_open & ent_own_silent;
  assign sf_snp_owed_gen  = ent_gen_flat;

  // Runs and keep bit as the snoop engine saw them when it passed a SnpResp on as late
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ent_run_seen <= {VH_BI_N{1'b0}};
    else ent_run_seen <= ent_run_open;
  end

  always @(posedge clk) late_keep <= ing_rsp_resp != VH_ST_I || ing_rsp_wbpend;

  // The entry waits for its job to be reported, so its line is still there for the record
  assign sf_owner_ev_line = vh_line_of_sla(ent_sla[snp_owner_ev_bi], strap_slice_idx);

  // Holding entry that may carry the reinstall of the op now in P2
  wire [ VH_BI_N-1:0] own_match;
  wire                own_valid;
  wire [ VH_BI_W-1:0] own_idx;
  wire [VH_GEN_W-1:0] own_gen;

  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_own
      assign own_match[gi] = ent_reinstall[gi] &&
          (ent_sla[gi][SET_W-1:0] == look_p2_sla[SET_W-1:0]) && (ent_state[gi] == ST_REQ ||
          ent_state[gi] == ST_PASS || ent_state[gi] == ST_FILL || ent_idle[gi]);
    end
  endgenerate

  assign bi_look_own_valid = |own_match;

  assign bi_look_reinstall_idx = first_of8(ent_reinstall_match);
  assign bi_look_reinstall = |(ent_reinstall_match);

  // Offered entry and generation
  vh_sf_bi_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .ent_gen_flat(ent_gen_flat),
      .free_vec(free_vec),
      .snp_sf_done_valid(snp_sf_done_valid),
      .snp_sf_done_bi(snp_sf_done_bi),
      .snp_sf_done_owed(snp_sf_done_owed),
      .fence_nodes(fence_nodes),
      .dbuf_sf_owed_use(dbuf_sf_owed_use),
      .dbuf_sf_owed_core(dbuf_sf_owed_core),
      .sf_fence_owed(sf_fence_owed),
      .snp_sf_late_valid(snp_sf_late_valid),
      .snp_sf_late_bi(snp_sf_late_bi),
      .snp_sf_late_gen(snp_sf_late_gen),
      .snp_sf_late_core(snp_sf_late_core),
      .bi_ins_valid(bi_ins_valid),
      .bi_ins_idx(bi_ins_idx),
      .bi_look_miss(bi_look_miss),
      .bi_look_free_any(bi_look_free_any),
      .bi_look_free_idx(bi_look_free_idx),
      .bi_look_free_gen(bi_look_free_gen),
      .bi_look_free_clean(bi_look_free_clean),
      .bi_look_free_owed(bi_look_free_owed),
      .bi_look_free_moved(bi_look_free_moved),
      .own_match(own_match),
      .bi_look_own_miss(bi_look_own_miss),
      .bi_look_reinstall_idx(bi_look_reinstall_idx),
      .own_valid(own_valid),
      .own_idx(own_idx),
      .own_gen(own_gen),
      .bi_look_own_owed(bi_look_own_owed)
  );

  // The pipeline checks the victim against the owed cores it saw in P2
  assign bi_look_reinstall_own = ent_idle[bi_look_reinstall_idx] &&
      !req_onehot[bi_look_reinstall_idx] && !ent_ev_pend[bi_look_reinstall_idx] &&
      own_valid && own_idx == bi_look_reinstall_idx;
  assign bi_look_reinstall_gen = own_gen;

  assign bi_look_reinstall_vec = ent_vec[bi_look_reinstall_idx];

  // Owner of a job, for the snoop engine's answer on a fenced core
  assign sf_snp_job_owner_valid = (ent_own_state[sf_snp_job_bi] == VH_SF_U) ||
      (ent_own_state[sf_snp_job_bi] == VH_SF_O);
  assign sf_snp_job_owner = ent_owner[sf_snp_job_bi];
  wire [VH_CORE_N-1:0] done_owner_bit = ent_named[snp_sf_done_bi] ?
      ({{(VH_CORE_N - 1) {1'b0}}, 1'b1} << ent_owner[snp_sf_done_bi]) : {VH_CORE_N{1'b0}};

  // Job end. An owner that did not answer, silent or fenced, counts as having promised its data,
  // unless its late SnpResp has already said that none went home. The timeout stands only when a
  // core other than a fenced owner is still unanswered. A job whose every answer was taken before
  // the abort reached it ends as if the timer had not run out, so no answer is both taken and late.
  wire done_owner_silent = |(snp_sf_done_unanswered & done_owner_bit) &&
      !ent_own_clear[snp_sf_done_bi];
  wire done_promised = snp_sf_done_dhome || done_owner_silent;
  wire done_timed_out = (ent_expired[snp_sf_done_bi] || ent_expire[snp_sf_done_bi]) &&
      |(snp_sf_done_unanswered & ~(fence_cores & done_owner_bit));
  assign bi_look_reinstall_state = ent_own_state[bi_look_reinstall_idx];
  assign bi_look_reinstall_owner = ent_owner[bi_look_reinstall_idx];
  assign bi_look_reinstall_tag   = ent_sla[bi_look_reinstall_idx][36:SET_W];

  // Jobs, pass requests, aborts, closes, arms and events
  wire [VH_BI_W-1:0] job_idx;
  wire               job_take;
  wire               req_take;
  wire               abort_any;
  wire [VH_BI_W-1:0] abort_idx;
  wire               close_any;
  wire [VH_BI_W-1:0] close_idx;
  wire               ev_take;
  wire [VH_BI_W-1:0] ev_idx;

  vh_sf_bi_send u_send (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(strap_slice_idx),
      .ent_gen_flat(ent_gen_flat),
      .ent_sla_flat(ent_sla_flat),
      .ent_vec_flat(ent_vec_flat),
      .ent_send(ent_send),
      .ent_req(ent_req),
      .ent_hold(ent_hold),
      .ent_waiting(ent_waiting),
      .ent_reinstall_match(ent_reinstall_match),
      .ent_abort_pend(ent_abort_pend),
      .ent_close_pend(ent_close_pend),
      .ent_ev_first(ent_ev_first),
      .ent_ev_lost(ent_ev_lost),
      .ent_ev_pend(ent_ev_pend),
      .bi_ins_valid(bi_ins_valid),
      .bi_ins_idx(bi_ins_idx),
      .bi_ins_gen(bi_ins_gen),
      .bi_ins_node(bi_ins_node),
      .bi_re_done(bi_re_done),
      .bi_re_idx(bi_re_idx),
      .sf_snp_job_valid(sf_snp_job_valid),
      .sf_snp_job_bi(sf_snp_job_bi),
      .sf_snp_job_gen(sf_snp_job_gen),
      .sf_snp_job_line(sf_snp_job_line),
      .sf_snp_job_vec(sf_snp_job_vec),
      .snp_sf_job_ready(snp_sf_job_ready),
      .sf_snp_abort_valid(sf_snp_abort_valid),
      .sf_snp_abort_bi(sf_snp_abort_bi),
      .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
      .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
      .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
      .sf_dbuf_arm_node(sf_dbuf_arm_node),
      .sf_dbuf_close_valid(sf_dbuf_close_valid),
      .sf_dbuf_close_bi(sf_dbuf_close_bi),
      .sf_p0_req_valid(sf_p0_req_valid),
      .sf_p0_req_kind(sf_p0_req_kind),
      .sf_p0_req_bi(sf_p0_req_bi),
      .sf_p0_req_sla(sf_p0_req_sla),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .bi_ev_ready(bi_ev_ready),
      .bi_ev_timeout(bi_ev_timeout),
      .bi_ev_uncontained(bi_ev_uncontained),
      .bi_ev_idx(bi_ev_idx),
      .bi_ev_line(bi_ev_line),
      .job_idx(job_idx),
      .job_take(job_take),
      .req_lock(req_lock),
      .req_idx(req_idx),
      .req_take(req_take),
      .abort_any(abort_any),
      .abort_idx(abort_idx),
      .close_any(close_any),
      .close_idx(close_idx),
      .ev_take(ev_take),
      .ev_idx(ev_idx)
  );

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
      ent_named      <= {VH_BI_N{1'b0}};
      ent_own_clear  <= {VH_BI_N{1'b0}};
      ent_own_silent <= {VH_BI_N{1'b0}};
      ent_data_wait  <= {VH_BI_N{1'b0}};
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
            // The records wait for the job end and for the closed buffer, since an answer taken
            // in the meantime cancels the timeout
            if (ent_expire[k]) begin
              if (ent_snp_done[k]) begin
                ent_lost[k] <= 1'b1;
                ent_close_pend[k] <= 1'b1;
              end else begin
                ent_expired[k] <= 1'b1;
                if (!(snp_sf_done_valid && snp_sf_done_bi == k[2:0])) ent_abort_pend[k] <= 1'b1;
              end
            end

            // Late owner with nothing home
            if (ent_late_clear[k]) ent_own_clear[k] <= 1'b1;
            if (ent_late_owner[k]) begin
              ent_own_silent[k] <= 1'b0;
              if (!snp_sf_late_dhome && !ent_lost[k] && !ent_data_done[k] && !ent_data_now[k])
                ent_data_wait[k] <= 1'b0;
            end

            // Job end. Without a promise after a timeout a buffer open to any core is closed, so
            // that beats taken from a core whose SnpResp was dropped are reported with any
            // missing chunk poisoned. A buffer armed for an owner that answered gets nothing more.
            if (snp_sf_done_valid && snp_sf_done_bi == k[2:0]) begin
              ent_timer[k]      <= 4'd0;
              ent_snp_done[k]   <= 1'b1;
              ent_dhome[k]      <= done_promised;
              ent_own_silent[k] <= done_owner_silent;
              ent_data_wait[k]  <= done_promised || (done_timed_out && !ent_named[k]);
              ent_expired[k]    <= done_timed_out;
              ent_ev_first[k]   <= done_timed_out;
              if (snp_sf_done_pdirty) ent_dirty[k] <= 1'b1;
              if (done_timed_out && !done_promised && !ent_named[k] && !ent_data_done[k] &&
                  !ent_data_now[k])
                ent_close_pend[k] <= 1'b1;
            end

            // A close after the data run poisoned promised data that never came, and the line
            // goes into the LLC whatever came. BI_TIMEOUT is logged there only for a job that
            // ended in time. A close at the job end fills the LLC when a beat was dirty. Data
            // that completes the buffer before the close cancels the timeout.
            if (ent_data_now[k]) begin
              ent_data_done[k] <= 1'b1;
              if (dbuf_sf_done_pdirty) ent_dirty[k] <= 1'b1;
              if (dbuf_sf_done_closed && ent_lost[k]) begin
                ent_dirty[k]   <= 1'b1;
                ent_ev_lost[k] <= !ent_expired[k];
                ent_ev_unc[k]  <= 1'b1;
              end else if (dbuf_sf_done_closed && (dbuf_sf_done_pdirty || ent_dirty[k])) begin
                ent_ev_unc[k] <= 1'b1;
              end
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
          ent_named[k]        <= bi_ins_state == VH_SF_U || bi_ins_state == VH_SF_O;
          ent_own_clear[k]    <= 1'b0;
          ent_own_silent[k]   <= 1'b0;
          ent_data_wait[k]    <= 1'b0;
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

  // Entry payload. An owner that answered, or whose data came home, goes back as a sharer at most.
  // A silent owner that sent nothing stays owner, because its snoop may only be late and it may
  // still hold the line unique.
  always @(posedge clk) begin
    if (bi_ins_valid) begin
      ent_sla[bi_ins_idx] <= ins_sla;
      ent_vec[bi_ins_idx] <= bi_ins_vec;
      ent_own_state[bi_ins_idx] <= (bi_ins_state == VH_SF_U || bi_ins_state == VH_SF_O) ?
          bi_ins_state : VH_SF_S;
      ent_owner[bi_ins_idx] <= bi_ins_owner;
    end
    // A fenced sharer is not put back, but a fenced owner still is, since its line may be dirty
    if (snp_sf_done_valid) begin
      ent_vec[snp_sf_done_bi] <= snp_sf_done_unanswered & ~(fence_cores & ~done_owner_bit);
      if (!done_owner_silent) ent_own_state[snp_sf_done_bi] <= VH_SF_S;
    end
    if (dbuf_sf_done_valid && dbuf_sf_done_pdirty) ent_own_state[dbuf_sf_done_bi] <= VH_SF_S;

    // Late answers in the data run. The snoop engine counts the silent owner's wbpend answer,
    // so the owner always leaves. Any other core stays listed when its answer would keep it
    // listed after any snoop, because its writeback must then find it.
    if (snp_sf_late_valid && snp_sf_late_gen == ent_gen[snp_sf_late_bi]) begin
      if (snp_sf_late_owed) begin
        ent_vec[snp_sf_late_bi][snp_sf_late_core] <= 1'b0;
        ent_own_state[snp_sf_late_bi] <= VH_SF_S;
      end else if (ent_run_seen[snp_sf_late_bi] && !late_keep) begin
        ent_vec[snp_sf_late_bi][snp_sf_late_core] <= 1'b0;
      end
    end
  end

endmodule

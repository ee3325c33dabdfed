// Transaction-level reference monitor of one home slice, watching its ports only
// The monitor takes every slice port with the slice's own names, and decodes whole
// flits, so some ports and fields are left unread on purpose.
/* verilator lint_off UNUSEDSIGNAL */
module vh_ref_mon (
    input logic clk,
    input logic rst_n,
    input logic [6:0] strap_node_id,
    input logic [4:0] strap_slice_idx,

    input logic         req_in_valid,
    input logic [ 80:0] req_in_flit,
    input logic         req_in_crd,
    input logic         snp_in_valid,
    input logic [ 83:0] snp_in_flit,
    input logic         snp_in_crd,
    input logic         rsp_in_valid,
    input logic [ 45:0] rsp_in_flit,
    input logic         rsp_in_crd,
    input logic         dat_in_valid,
    input logic [333:0] dat_in_flit,
    input logic         dat_in_crd,

    input logic         snp_out_valid,
    input logic [ 83:0] snp_out_flit,
    input logic         snp_out_crd,
    input logic         rsp_out_valid,
    input logic [ 45:0] rsp_out_flit,
    input logic         rsp_out_crd,
    input logic         dat_out_valid,
    input logic [333:0] dat_out_flit,
    input logic         dat_out_crd,

    input logic [  5:0] axi_awid,
    input logic [ 47:0] axi_awaddr,
    input logic [  7:0] axi_awlen,
    input logic [  2:0] axi_awsize,
    input logic [  1:0] axi_awburst,
    input logic         axi_awvalid,
    input logic         axi_awready,
    input logic [255:0] axi_wdata,
    input logic [ 31:0] axi_wstrb,
    input logic         axi_wlast,
    input logic [  3:0] axi_wuser,
    input logic         axi_wvalid,
    input logic         axi_wready,
    input logic [  5:0] axi_bid,
    input logic [  1:0] axi_bresp,
    input logic         axi_bvalid,
    input logic         axi_bready,
    input logic [  5:0] axi_arid,
    input logic [ 47:0] axi_araddr,
    input logic [  7:0] axi_arlen,
    input logic [  2:0] axi_arsize,
    input logic [  1:0] axi_arburst,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [  5:0] axi_rid,
    input logic [255:0] axi_rdata,
    input logic [  1:0] axi_rresp,
    input logic         axi_rlast,
    input logic [  3:0] axi_ruser,
    input logic         axi_rvalid,
    input logic         axi_rready,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        irq,

    output logic [31:0] ref_errors,
    output logic [31:0] ref_checked
);

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  `include "vh_regmap.vh"

  typedef logic [VH_LINE_W-1:0] line_t;

  // Request kinds as the directory sees them
  typedef enum {
    K_READ,
    K_READ_UNIQUE,
    K_UPGRADE,
    K_WRITEBACK,
    K_EVICT,
    K_CLEAN_SHARED,
    K_MAKE_INVALID,
    K_READ_NOSNP,
    K_WRITE_NOSNP,
    K_EXCL_STORE,
    K_ATOMIC,
    K_MALFORMED
  } kind_e;

  typedef struct {
    int unsigned serial;
    logic [6:0] src;
    logic [7:0] txnid;
    logic [4:0] opc;
    logic [1:0] qos;
    logic [2:0] size;
    logic [47:0] addr;
    line_t line;
    kind_e kind;
    bit retried;
    bit closed;
    bit started;
    bit handed_over;
    bit credited;
    bit had_grant;
    bit late_claim;
    bit grant_waiter;
    longint taken_left;
    bit near_claim;
    bit dbid_sent;
    bit overtaken;
    bit responded;
    bit [1:0] data_beats;
    bit [1:0] data_needed;
    bit need_ack;
    bit acked;
    bit need_wrdata;
    bit [1:0] wr_beats;
    bit [1:0] wr_needed;
    bit [1:0] wr_got;
    logic [8:0] htid;
    bit htid_valid;
    logic [2:0] granted;
    logic [511:0] wr_data;
    logic [63:0] wr_be;
    logic [7:0] wr_psn;
    logic [511:0] rsp_data;
    logic [7:0] rsp_psn;
    logic [3:0] fwd_opc;

    // Completion bound
    longint t_arrive;
    longint starved_arrive;
    int ahead;
    longint step;
    int unsigned fence_limit;
    bit final_sent;
    bit late;

    // Tracker timeout: the count restarts somewhere between t_lo and t_hi
    longint t_lo;
    longint t_hi;
    int mem_reads;
    bit mem_read_seen;
    bit fwd_done;
    bit wr_closed;
    bit data_lost;
    bit fill_lost;
    bit [1:0] beats_sent;
    bit [1:0] beats_taken;
    bit [1:0] lost_beats;
    bit data_home;
    longint final_at;
    longint dbid_at;
    longint older_fire;
    longint raised_at;
    longint due_credit;

    // CleanShared: the owner's data written to memory, and the recall of an owner left in U
    longint home_at;
    longint home_b_at;
    bit home_b_closed;
    int left_owner;
    bit recalled;
    bit owner_raced;
  } req_t;

  // Directory view of one line, a superset of what the slice may list
  typedef struct {
    logic [31:0] listed;
    logic [31:0] kept;
    int owner;
    bit value_known;
    logic [511:0] value;
    logic [7:0] psn;
    logic [31:0] loose;
    bit active;
    logic [8:0] active_htid;
    int unsigned active_serial;
  } line_rec_t;

  typedef struct {
    logic [8:0] htid;
    logic [6:0] tgt;
    logic [3:0] opc;
    line_t line;
    logic [6:0] fwd_node;
    logic [7:0] fwd_txnid;
    bit answered;
    bit sender;
    bit data_due;
    bit [1:0] data_beats;
    logic [511:0] data;
    logic [7:0] psn;
    bit pdirty;
    longint sent_at;
    bit late_owner;
  } snoop_t;

  typedef struct {
    logic [5:0] id;
    line_t line;
    longint aw_at;
    bit data_done;
    bit [1:0] beats;
    logic [511:0] data;
    logic [7:0] psn;
  } axi_wr_t;

  // One back-invalidation job, from its first snoop. Its start lies between start_lo and
  // start_hi, and each SnpResp time is kept (-1 while none came).
  typedef struct {
    logic [8:0] htid;
    line_t line;
    longint start_lo;
    longint start_hi;
    longint tick_lo;
    longint tick_hi;
    longint ticks_lo;
    longint ticks_hi;
    logic [31:0] snooped;
    longint resp_at[32];
    bit promised;
    bit promised_sure;
    int owner;
    bit owner_heard;
    longint owner_clear_at;
    logic [31:0] in_run;
    int data_beats;
    longint data_first_at;
    longint data_at;
    bit ended;
    longint ended_at;
  } bi_job_t;

  // A write of a line in the write queue, as far as the ports show it
  typedef struct {
    line_t line;
    logic [5:0] id;
    longint since;
    bit failed;
    longint failed_at;
  } queued_t;

  typedef logic [511:0] value_q_t[$];

  // A UC grant that no memory read served, until the next request to its line
  typedef struct {
    longint at;
    string  what;
  } uc_grant_t;

  // A TRK_TIMEOUT the slice must have had, or may have had
  typedef struct {
    logic [47:0] addr;
    logic [6:0] node;
    logic [8:0] htid;
    bit htid_valid;
  } timeout_t;

  req_t reqs[$];
  line_rec_t lines[line_t];
  value_q_t history[line_t];
  int unsigned error_count = 0;
  int unsigned check_count = 0;
  snoop_t snoops[$];
  axi_wr_t writes[$];
  queued_t queued[$];
  bi_job_t bi_jobs[$];
  longint bi_cleared_at;
  longint uncontained_cleared_at;
  typedef struct {
    longint at;
    logic [31:0] addr_lo;
    logic [15:0] info;
  } berr_t;
  berr_t berrs[$];
  int unsigned array_uncontained_sure;
  int unsigned array_uncontained_maybe;
  longint rsp_idle_at;
  bit rsp_crd_prev;
  typedef struct {
    longint at;
    int node;
    int qos;
    int unsigned passed;
  } retry_seen_t;
  retry_seen_t retry_acks[$];
  int retry_owed;
  bit retry_overflow;
  logic [31:0] qos_share;
  logic [7:0] qos_aging;
  longint qos_changed_at;
  longint order_checked;
  longint snp_idle_at;
  longint snp_zero_cycles;
  longint snp_zero_at_idle;
  bit snp_crd_prev;
  longint owed[int];
  line_t read_line[int];
  longint read_since[int];
  int unsigned read_owner[int];
  int unsigned read_beat[int];
  logic [7:0] read_psn[line_t];

  // B and R beats whose ID names nothing outstanding, sent on purpose by a test
  bit stray_axi;
  int unsigned pending_grants[int];
  int unsigned live_grants[int];
  longint grant_left[int][$];
  int unsigned grant_unsure[int];
  longint grant_frozen_at[int];
  int unsigned reclaim_cycles;
  int unsigned reclaims_sure;
  int unsigned reclaims_maybe;
  longint reclaim_times[$];
  bit reclaim_keys[int];
  int unsigned wbpend_count[int];
  int unsigned serial_next;

  // Writers whose writeback of a line a crossing snoop other than SnpOnce left stale
  typedef logic [VH_NODE_W+VH_LINE_W-1:0] wb_key_t;
  bit wb_stale[wb_key_t];

  // Each writeback or Evict keeps a lower bound on the wbpend answers its core has counted
  // when the slice takes it: the answers surely taken before it arrived, less one for every
  // writeback of the core that arrived before or after it. An answer taken while the
  // back-invalidation still holds the line of a waiting writeback counts for that writeback.
  typedef struct {
    int src;
    line_t line;
    longint at;
    int base;
    int arrivals;
  } wb_cover_t;
  wb_cover_t wb_covers[$];
  int wbpend_sure[int];
  int wb_arrivals[int];
  int unsigned crd_in[4];
  int unsigned crd_out[3];
  bit init_wait;

  longint now;
  longint starved;
  longint write_wait;
  longint aw_since[int];
  longint berr_at[line_t];
  bit restore_poison[line_t];
  uc_grant_t uc_grants[line_t];
  longint last_aw[line_t];
  longint aw_wait[int];
  int unsigned tick_div;
  int unsigned limit;
  int unsigned bi_limit;
  timeout_t timeouts[$];
  timeout_t long_lived[$];
  longint timeout_times[$];
  logic [31:0] log_info[9];
  logic [31:0] log_addr[9];
  bit log_info_valid[9];
  bit log_addr_valid[9];
  longint worst_elapsed;
  longint worst_bound;
  string worst_what;
  longint least_margin;
  longint least_margin_bound;
  string least_margin_what;
  longint atomic_step_min;
  longint atomic_last_done[line_t];

  // Reporting

  assign ref_errors  = error_count;
  assign ref_checked = check_count;

  // +ref_trace prints every message the monitor takes
  bit trace;
  initial trace = $test$plusargs("ref_trace");

  function automatic void note(string what);
    if (trace) $display("%t vh_ref_mon: %s", $time, what);
  endfunction

  function automatic void fail(string what);
    error_count++;
    $display("%t REF-ERROR vh_ref_mon: %s", $time, what);
  endfunction

  function automatic void pass();
    check_count++;
  endfunction

  function automatic void expect_eq(bit ok, string what);
    if (ok) pass();
    else fail(what);
  endfunction

  // Completion bound, in cycles: acceptance, then one step per request ahead on the line and
  // one of its own, with five outside waits in a step. Each wait can be held past its timeout
  // by flits with the tracker's htid, and the snoops of a step leave through the pick over
  // the 72 job slots, a job of 32 targets and one recall. The passes term holds four passes,
  // each with a P0 wait, P1 to P4, and one replay backoff. In the P0 wait every op ahead
  // may be of the same set and then costs the pass 5 cycles with the set interlock: two
  // passes of each other tracker (pool or successor port, and atomic port), one per
  // back-invalidation entry and twelve aged scrub passes, plus 4 cycles for an op of the set
  // issued just before. An LLC read can be held for a waiting line buffer write in 7 of
  // every 12 cycles, with two reads started in every 12.
  localparam longint BOUND_ACCEPT = 3 + 7;
  localparam longint BOUND_P0_WAIT = 5 * (2 * 63 + 8 + 12) + 4;
  localparam longint BOUND_PASSES = 4 * (BOUND_P0_WAIT + 4 + 31);
  localparam longint BOUND_READ = 32 * 12 + 7 + 4;
  localparam longint BOUND_EGRESS = 63 * 2 + 2 + 2;
  localparam longint BOUND_BI_FREE = 32;
  localparam longint BOUND_HOLD = 16;
  localparam longint BOUND_SNOOP_SEND = 72 * 33;

  // Cycles between a timeout and the monitor giving up on an answer. The tracker hears an
  // answer in the cycle it is taken at the port. Every timeout in the tests lasts far longer.
  localparam longint TIMER_SLACK = 16;

  function automatic longint at_least_one(int unsigned n);
    return (n == 0) ? 1 : longint'(n);
  endfunction

  // Tracker timeout settings over time
  // A TRK_TIMEOUT write can land while a wait is open. We take the prescaler to tick at the
  // divider in force for each tick and a wait to fire on the first tick that reaches the
  // limit in force, so an open wait sees every setting of its life. The tick running when
  // the divider changes may end at once or last up to both dividers.
  typedef struct {
    longint at;
    int unsigned limit;
    int unsigned div;
  } tmo_setting_t;

  tmo_setting_t tmo_settings[$];
  longint step_last;
  longint step_hold;
  longint step_hold_until;

  function automatic void tmo_record();
    tmo_setting_t s;
    if (tmo_settings.size() > 0 && tmo_settings[$].limit == limit && tmo_settings[$].div == tick_div)
      return;
    s.at = now;
    s.limit = limit;
    s.div = tick_div;
    tmo_settings.push_back(s);
  endfunction

  function automatic bit tmo_changed_since(longint from);
    return tmo_settings.size() > 1 && tmo_settings[$].at > from;
  endfunction

  // Smallest and largest limit and divider in force from cycle `from` to now
  function automatic void tmo_span(longint from, output longint lim_lo, output longint lim_hi,
                                   output longint div_lo, output longint div_hi);
    lim_lo = at_least_one(limit);
    lim_hi = lim_lo;
    div_lo = at_least_one(tick_div);
    div_hi = div_lo;
    for (int i = tmo_settings.size() - 1; i >= 0; i--) begin
      longint l = at_least_one(tmo_settings[i].limit);
      longint d = at_least_one(tmo_settings[i].div);
      if (l < lim_lo) lim_lo = l;
      if (l > lim_hi) lim_hi = l;
      if (d < div_lo) div_lo = d;
      if (d > div_hi) div_hi = d;
      if (tmo_settings[i].at <= from) break;
    end
  endfunction

  // The latest a timeout fires after a count restarted at `from`
  function automatic longint timeout_cycles(longint from);
    longint lim_lo;
    longint lim_hi;
    longint div_lo;
    longint div_hi;
    if (!tmo_changed_since(from)) return at_least_one(limit) * at_least_one(tick_div);
    tmo_span(from, lim_lo, lim_hi, div_lo, div_hi);
    return (lim_hi + 1) * div_hi;
  endfunction

  // A timeout fires on the limit-th tick, so never sooner than this after the count restarts
  function automatic longint timeout_earliest(longint from);
    longint lim_lo;
    longint lim_hi;
    longint div_lo;
    longint div_hi;
    if (!tmo_changed_since(from)) return (at_least_one(limit) - 1) * at_least_one(tick_div) + 1;
    tmo_span(from, lim_lo, lim_hi, div_lo, div_hi);
    return (lim_lo < 2) ? 1 : (lim_lo - 2) * div_lo + 1;
  endfunction

  // Waits that started before a lowered setting still run on the old one. A request that
  // arrives within one old step of the write keeps the old step, and no request takes a
  // shorter step than one ahead of it on its line. With no request and no back-invalidation
  // job open at the write, no wait runs on the old setting and the new step holds at once.
  // A changed divider can also cut short or stretch the tick of a running
  // back-invalidation job, which costs it one tick each way.
  function automatic void timeout_settings_written();
    longint step = step_cycles();
    int unsigned div_before = tmo_settings[$].div;
    bit busy = 0;
    foreach (reqs[i]) if (!reqs[i].closed) busy = 1;
    foreach (bi_jobs[j]) if (!bi_jobs[j].ended) busy = 1;
    if (!busy) step_hold_until = 0;
    if (busy && step < step_last && !(now < step_hold_until && step_hold >= step_last)) begin
      step_hold = step_last;
      step_hold_until = now + step_last;
    end
    step_last = step;
    tmo_record();
    if (at_least_one(tick_div) != at_least_one(div_before))
      foreach (bi_jobs[j])
      if (!bi_jobs[j].ended) begin
        if (bi_jobs[j].ticks_lo > 1) bi_jobs[j].ticks_lo--;
        bi_jobs[j].ticks_hi++;
      end
  endfunction

  function automatic longint arrival_step(line_t line);
    longint step = step_cycles();
    if (now < step_hold_until && step_hold > step) step = step_hold;
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].line == line && reqs[i].step > step) step = reqs[i].step;
    return step;
  endfunction

  function automatic longint step_cycles();
    longint div = at_least_one(tick_div);
    return 5 * (at_least_one(
        limit
    ) * div + BOUND_HOLD) + 2 * (2 * at_least_one(
        bi_limit
    ) * div + BOUND_BI_FREE) + write_wait + BOUND_SNOOP_SEND + BOUND_PASSES + BOUND_READ +
        BOUND_EGRESS;
  endfunction

  // The fence term counts only for a request during which some node owed, with the largest
  // limit that a fence clock took meanwhile
  function automatic longint bound_of(int idx);
    longint step;
    step = (reqs[idx].step > step_cycles()) ? reqs[idx].step : step_cycles();
    step += 2 * fence_term(reqs[idx].fence_limit);
    return BOUND_ACCEPT + longint'(reqs[idx].ahead + 1) * step;
  endfunction

  // Cycles without an outbound credit belong to the mesh, not to the slice
  function automatic longint elapsed(int idx);
    return now - reqs[idx].t_arrive - (starved - reqs[idx].starved_arrive);
  endfunction

  function automatic string describe(int idx);
    return $sformatf(
        "src %0d txnid %0d opcode %h addr %h",
        reqs[idx].src,
        reqs[idx].txnid,
        reqs[idx].opc,
        reqs[idx].addr
    );
  endfunction

  function automatic void late(int idx);
    reqs[idx].late = 1;
    fail($sformatf(
         "request %s not complete after %0d cycles, over its bound of %0d (%0d ahead on the line)",
         describe(
             idx
         ),
         elapsed(
             idx
         ),
         bound_of(
             idx
         ),
         reqs[idx].ahead
         ));
  endfunction

  // The request's last message to its requester has left
  function automatic void completed(int idx);
    longint took;
    longint bound;
    if (reqs[idx].kind == K_MALFORMED || reqs[idx].final_sent) return;
    reqs[idx].final_sent = 1;
    reqs[idx].final_at = now;
    took = elapsed(idx);
    bound = bound_of(idx);
    if (took > worst_elapsed) begin
      worst_elapsed = took;
      worst_bound = bound;
      worst_what = describe(idx);
    end
    if (bound - took < least_margin) begin
      least_margin = bound - took;
      least_margin_bound = bound;
      least_margin_what = describe(idx);
    end
    if (took > bound) begin
      if (!reqs[idx].late) late(idx);
    end else pass();
  endfunction

  function automatic void check_bounds();
    foreach (reqs[i])
    if (!reqs[i].closed && !reqs[i].final_sent && !reqs[i].late && reqs[i].kind != K_MALFORMED
          && elapsed(
            i
        ) > bound_of(
            i
        ))
      late(i);
  endfunction

  // Tracker timeout
  // The count restarts at every answer and while the tracker waits on nothing outside, so we
  // keep the earliest and the latest cycle at which it can have restarted.

  // The earliest cycle at which the request's next timeout can fire
  function automatic longint first_firing(int idx);
    return reqs[idx].t_lo + timeout_earliest(reqs[idx].t_lo) - 2;
  endfunction

  // An answer only cancels a timeout that has not fired yet. Once a timeout can have fired,
  // the count restarted either at that timeout or at this answer, so the earliest restart
  // moves to the earliest firing and no further. The waits still open from before may have
  // been closed by that firing, so we keep it for them. An answer that leaves nothing open
  // restarts the count for good, because a tracker waiting on nothing keeps restarting it.
  function automatic void answered(int idx);
    longint firing = first_firing(idx);
    if (!waits(idx)) begin
      reqs[idx].t_lo = now;
      reqs[idx].older_fire = -1;
    end else if (now < firing) begin
      reqs[idx].t_lo = now;
    end else begin
      if (reqs[idx].older_fire < 0 || firing < reqs[idx].older_fire) reqs[idx].older_fire = firing;
      reqs[idx].raised_at = now;
      reqs[idx].t_lo = firing;
    end
    reqs[idx].t_hi = now;
  endfunction

  // The count restarts when a timeout fires. The monitor closes the waits only once the
  // timeout must have fired, so the restart lies between the earliest firing and now.
  function automatic void restarted_by_timeout(int idx);
    longint firing = first_firing(idx);
    reqs[idx].t_lo = (now < firing) ? now : firing;
    reqs[idx].t_hi = now;
    reqs[idx].older_fire = -1;
  endfunction

  // The cycle at which the oldest wait still open began
  function automatic longint oldest_wait(int idx);
    longint since = now;
    if (acks_due(idx) && reqs[idx].final_at < since) since = reqs[idx].final_at;
    if (wrdata_due(idx) && reqs[idx].dbid_at < since) since = reqs[idx].dbid_at;
    if (reqs[idx].mem_reads > 0)
      foreach (read_owner[id])
      if (read_owner[id] == reqs[idx].serial && read_since.exists(id) && read_since[id] < since)
        since = read_since[id];
    if (reqs[idx].htid_valid)
      foreach (snoops[i])
      if (snoops[i].line == reqs[idx].line && snoops[i].htid == reqs[idx].htid
          && (!snoops[i].answered || snoops[i].data_due) && snoops[i].sent_at < since)
        since = snoops[i].sent_at;
    return since;
  endfunction

  // A timeout can have closed the open waits by now
  function automatic bit can_close(int idx);
    if (now >= first_firing(idx)) return 1;
    return reqs[idx].older_fire >= 0 && oldest_wait(
        idx
    ) < reqs[idx].raised_at && now >= reqs[idx].older_fire;
  endfunction

  // Called before the new wait is recorded
  function automatic void starts_wait(int idx);
    if (!waits(idx)) reqs[idx].t_hi = now;
  endfunction

  // None of the tracker's waits count until the last snoop of its job is picked, so the
  // count restarts at every snoop of the job. Egress picks a snoop a cycle before the port.
  function automatic void snoop_left(int idx);
    reqs[idx].t_hi = now;
  endfunction

  // A later pass can still start a job until the request's last message has left, and an
  // I/O write sends its CompDBIDResp ahead of its passes
  function automatic bit may_start_job(int idx);
    if (reqs[idx].kind inside {K_WRITEBACK, K_EVICT}) return 0;
    return !reqs[idx].final_sent || reqs[idx].kind == K_WRITE_NOSNP;
  endfunction

  // A snoop that was still to be picked at cycle `due_at`, the latest firing of a timeout,
  // is on the SNP port within SNOOP_PICK_CYCLES cycles of credit. None is left once the port
  // has been idle with credit 3 cycles after a job start.
  localparam longint SNOOP_PICK_CYCLES = 74 + 2;

  function automatic longint snp_credit_cycles();
    return now - snp_zero_cycles;
  endfunction

  function automatic bit snoop_may_wait(int idx, longint due_at);
    if (!may_start_job(idx) || snp_idle_at >= due_at + 3) return 0;
    if (reqs[idx].due_credit < 0) reqs[idx].due_credit = snp_credit_cycles();
    return snp_credit_cycles() - reqs[idx].due_credit < SNOOP_PICK_CYCLES;
  endfunction

  // A CompAck or WrData wait opens only once the Comp, CompDBIDResp or DBIDResp that it
  // answers has left. Until then the tracker waits on nothing outside unless another wait
  // is open, so its count starts here. Egress takes the flit a cycle or two before the port.
  function automatic void own_message_left(int idx);
    if (waits(idx)) return;
    reqs[idx].t_lo = now - 2;
    reqs[idx].t_hi = now;
    reqs[idx].older_fire = -1;
  endfunction

  function automatic bit acks_due(int idx);
    return reqs[idx].kind inside {K_READ, K_READ_UNIQUE, K_UPGRADE, K_EXCL_STORE}
        && reqs[idx].final_sent && !reqs[idx].acked;
  endfunction

  function automatic bit wrdata_due(int idx);
    return reqs[idx].need_wrdata && !reqs[idx].wr_closed
        && reqs[idx].wr_beats < reqs[idx].wr_needed
        && !(reqs[idx].kind == K_ATOMIC && reqs[idx].responded);
  endfunction

  function automatic bit snoops_due(int idx);
    if (!reqs[idx].htid_valid) return 0;
    return htid_snooping(reqs[idx].line, reqs[idx].htid);
  endfunction

  function automatic bit waits(int idx);
    if (reqs[idx].closed || reqs[idx].kind == K_MALFORMED) return 0;
    return acks_due(idx) || wrdata_due(idx) || reqs[idx].mem_reads > 0 || snoops_due(idx);
  endfunction

  // A CleanShared whose owner sends only one beat of its data writes that beat to memory
  // with the other half poisoned once the timeout closes the wait, so from the first beat
  // on the write may carry that half line
  bit half_beat[line_t];

  function automatic void half_line_home(int sidx, logic [8:0] htid, bit beat);
    line_t line;
    int idx;
    line = snoops[sidx].line;
    idx  = find_line_htid(line, htid);
    if (idx < 0 || reqs[idx].kind != K_CLEAN_SHARED) return;
    half_beat[line] = beat;
    history[line].push_back(snoops[sidx].data);
    if (history[line].size() > 6) void'(history[line].pop_front());
  endfunction

  // The timeout writes that half line, which is then the value that memory and the LLC serve
  function automatic void half_line_written(int idx, int sidx);
    logic [7:0] psn;
    if (reqs[idx].kind != K_CLEAN_SHARED || snoops[sidx].data_beats != 1) return;
    psn = snoops[sidx].psn;
    if (half_beat.exists(snoops[sidx].line) && half_beat[snoops[sidx].line]) psn[3:0] = 4'hf;
    else psn[7:4] = 4'hf;
    set_value(snoops[sidx].line, snoops[sidx].data, psn);
  endfunction

  // Everything outstanding is closed at once, and the count restarts
  function automatic void time_out(int idx);
    timeout_t rec;
    line_t line;
    bit recall_over;
    int fresh_reads;
    line = reqs[idx].line;
    recall_over = 0;
    touch(line);
    rec.addr = reqs[idx].addr;
    rec.node = reqs[idx].src;
    rec.htid = reqs[idx].htid;
    rec.htid_valid = reqs[idx].htid_valid;
    timeouts.push_back(rec);
    timeout_times.push_back(now);
    note($sformatf("tracker timeout of %s", describe(idx)));

    // A core that never answered stays listed, and data it promised home is lost
    for (int i = snoops.size() - 1; i >= 0; i--)
    if (reqs[idx].htid_valid && snoops[i].line == line && snoops[i].htid == reqs[idx].htid
          && (!snoops[i].answered || snoops[i].data_due)) begin
      half_line_written(idx, i);
      if (!snoops[i].answered) lines[line].kept[snoops[i].tgt[4:0]] = 1'b1;
      // A CleanShared snoops only the owner, so its silence leaves dirty data unwritten
      if (snoops[i].answered || reqs[idx].kind == K_CLEAN_SHARED) reqs[idx].data_lost = 1;
      // A recalled owner that stays silent is kept as a sharer only
      if (reqs[idx].kind == K_CLEAN_SHARED && snoops[i].opc == VH_SNP_UNIQUE) begin
        if (lines[line].owner == int'(snoops[i].tgt)) lines[line].owner = -1;
        if (snoops[i].answered) lines[line].value_known = 0;
        else recall_over = 1;
      end
      snoops.delete(i);
    end
    if (recall_over) recall_ended(idx);
    if (reqs[idx].data_lost) reqs[idx].lost_beats = ~reqs[idx].beats_sent;

    // A read asked of memory once the timeout could have fired may be the LLC or memory copy
    // that stands in for a silent sharer, so it stays open when every open read is such
    fresh_reads = 0;
    foreach (read_owner[id]) begin
      if (read_owner[id] != reqs[idx].serial || !read_since.exists(id)) continue;
      if (read_since[id] >= first_firing(idx)) fresh_reads++;
    end
    if (reqs[idx].mem_reads > 0 && fresh_reads < reqs[idx].mem_reads) begin
      reqs[idx].mem_reads = 0;
      if (reqs[idx].kind == K_WRITE_NOSNP) reqs[idx].fill_lost = 1;
      else begin
        reqs[idx].data_lost  = 1;
        // A beat taken from R before the timeout is memory's own, even while it waits for
        // DAT credit
        reqs[idx].lost_beats = ~(reqs[idx].beats_sent | reqs[idx].beats_taken);
      end
      foreach (read_owner[id]) if (read_owner[id] == reqs[idx].serial) read_owner.delete(id);
    end

    if (wrdata_due(idx)) reqs[idx].wr_closed = 1;
    restarted_by_timeout(idx);
    if (reqs[idx].kind == K_WRITEBACK && reqs[idx].wr_closed) close_writeback(idx);
    else if (acks_due(idx)) close_req(idx);
  endfunction

  function automatic void check_timers();
    foreach (reqs[i]) begin
      longint due_at;
      if (reqs[i].closed) continue;
      due_at = reqs[i].t_hi + timeout_cycles(reqs[i].t_lo) + TIMER_SLACK;
      if (now <= due_at) begin
        reqs[i].due_credit = -1;
        continue;
      end
      if (fence_ack_end(i)) continue;
      if (!waits(i)) reqs[i].t_hi = now;
      else if (!snoop_may_wait(i, due_at)) time_out(i);
    end
  endfunction

  // The line has moved on to a later request, so every earlier one still waiting has been
  // closed by its timeout. That timeout cannot have fired yet if the line moves on too soon.
  function automatic void expire_ahead(line_t line, int unsigned serial, string who);
    foreach (reqs[i]) begin
      if (reqs[i].closed || reqs[i].kind == K_MALFORMED || reqs[i].line != line
          || reqs[i].serial >= serial || !waits(
              i
          ))
        continue;
      if (fence_ack_end(i)) continue;
      if (can_close(i)) time_out(i);
      else if (acks_due(i) || (reqs[i].kind == K_WRITEBACK && wrdata_due(i)))
        fail($sformatf(
             "line %h moved on to %s %0d cycles after the last answer to %s, before its timeout",
             line,
             who,
             now - reqs[i].t_lo,
             describe(
                 i
             )
             ));
    end
  endfunction

  // The request that an AXI read of the line serves. Requests to a line are served in order,
  // so it is the oldest one that can still read memory. A request reads memory at most once,
  // a read only before its data leaves, and a partial write only when no dirty data came home.
  function automatic bit may_read_memory(int i);
    if (reqs[i].closed || reqs[i].kind == K_MALFORMED || reqs[i].mem_read_seen) return 0;
    if (reqs[i].kind inside {K_READ, K_READ_UNIQUE, K_UPGRADE, K_EXCL_STORE, K_READ_NOSNP,
                             K_ATOMIC})
      return !reqs[i].final_sent;
    return reqs[i].kind == K_WRITE_NOSNP && reqs[i].opc == VH_REQ_WR_NOSNP_PTL
        && !reqs[i].data_home;
  endfunction

  function automatic int mem_reader(line_t line, int unsigned after);
    foreach (reqs[i]) begin
      if (reqs[i].line != line || reqs[i].serial <= after) continue;
      if (lines.exists(line) && lines[line].active && lines[line].active_serial > reqs[i].serial)
        continue;
      if (may_read_memory(i)) return i;
    end
    return -1;
  endfunction

  // A read given to a request that turns out not to have made it (one retried, or one that
  // handed the line on before its timeout could fire) belongs to the next that can read
  function automatic void move_reads(int idx);
    int next;
    int unsigned serial;
    if (reqs[idx].mem_reads == 0) return;
    serial = reqs[idx].serial;
    reqs[idx].mem_reads = 0;
    reqs[idx].mem_read_seen = 0;
    next = mem_reader(reqs[idx].line, serial);
    foreach (read_owner[id])
    if (read_owner[id] == serial) begin
      if (next < 0) read_owner.delete(id);
      else begin
        read_owner[id] = reqs[next].serial;
        reqs[next].mem_reads++;
        reqs[next].mem_read_seen = 1;
      end
    end
  endfunction

  // A partial write that misses the LLC writes its line back to memory before the line moves
  // on. With no AW of the line since the read, it hit the LLC, and the read was a later one's.
  function automatic bit merged_in_llc(int idx);
    longint since = now;
    if (reqs[idx].kind != K_WRITE_NOSNP) return 0;
    foreach (read_owner[id])
    if (read_owner[id] == reqs[idx].serial && read_since.exists(id) && read_since[id] < since)
      since = read_since[id];
    return !(last_aw.exists(reqs[idx].line) && last_aw[reqs[idx].line] >= since);
  endfunction

  // An answer the monitor cannot tie to one request only delays what it expects
  function automatic void line_answered(line_t line);
    foreach (reqs[i]) if (!reqs[i].closed && reqs[i].line == line) reqs[i].t_hi = now;
  endfunction

  // Back-invalidation timeout
  // An entry's timer runs on the prescaler of TRK_TIMEOUT. It covers the SnpResps of the job
  // from the job start, and then once more any data promised home from the end of the job.
  // Each run fires on its B-th tick, between (B - 1) x D + 1 and B x D cycles after it
  // starts. Ports show a SnpResp a few cycles before the entry counts it.
  localparam longint BI_SLACK = 4;

  // Job start J against its first snoop F on the port: F >= J + 3, and F <= J + 74 plus one
  // cycle for every cycle from J + 1 with a zero SNP counter. The port is never idle with a
  // nonzero counter the cycle before from J + 3 on, so the last such cycle t bounds J >= t - 2.
  localparam longint BI_FIRST_SNOOP_MIN = 3;
  localparam longint BI_FIRST_SNOOP_MAX = 74;

  function automatic longint bi_start_lo();
    longint by_idle = snp_idle_at - 2;
    longint by_delay = now - BI_FIRST_SNOOP_MAX - (snp_zero_cycles - snp_zero_at_idle);
    longint lo = (by_idle > by_delay) ? by_idle : by_delay;
    return (lo < 0) ? 0 : lo;
  endfunction

  // The slice's SNP counter in the previous cycle takes a credit one cycle after its pulse
  function automatic void track_snp_port();
    int counter = int'(crd_out[0]) - int'(snp_crd_prev);
    if (counter <= 0) snp_zero_cycles++;
    else if (!snp_out_valid) begin
      snp_idle_at = now;
      snp_zero_at_idle = snp_zero_cycles;
    end
    snp_crd_prev = snp_out_crd;
  endfunction

  function automatic longint bi_fire_lo(longint from, int j);
    return from + (bi_jobs[j].ticks_lo - 1) * bi_jobs[j].tick_lo + 1 - BI_SLACK;
  endfunction

  function automatic longint bi_fire_hi(longint from, int j);
    return from + bi_jobs[j].ticks_hi * bi_jobs[j].tick_hi;
  endfunction

  // A register write while a job runs leaves its timer between the old and the new setting
  function automatic void bi_settings();
    longint tick = at_least_one(tick_div);
    longint ticks = at_least_one(bi_limit);
    foreach (bi_jobs[j])
    if (!bi_jobs[j].ended) begin
      if (tick < bi_jobs[j].tick_lo) bi_jobs[j].tick_lo = tick;
      if (tick > bi_jobs[j].tick_hi) bi_jobs[j].tick_hi = tick;
      if (ticks < bi_jobs[j].ticks_lo) bi_jobs[j].ticks_lo = ticks;
      if (ticks > bi_jobs[j].ticks_hi) bi_jobs[j].ticks_hi = ticks;
    end
  endfunction

  // The latest SnpResp of the job, or -1 while a snooped core has not answered
  function automatic longint bi_last_answer(int j);
    longint last = 0;
    for (int c = 0; c < VH_CORE_N; c++)
    if (bi_jobs[j].snooped[c]) begin
      if (bi_jobs[j].resp_at[c] < 0) return -1;
      if (bi_jobs[j].resp_at[c] > last) last = bi_jobs[j].resp_at[c];
    end
    return last;
  endfunction

  // The first run fires unless every SnpResp counted before it did
  function automatic bit bi_first_possible(int j, longint at);
    longint last = bi_last_answer(j);
    longint lo = bi_fire_lo(bi_jobs[j].start_lo, j);
    return at >= lo && (last < 0 || last >= lo);
  endfunction

  function automatic bit bi_first_sure(int j, longint at);
    longint last = bi_last_answer(j);
    longint hi = bi_fire_hi(bi_jobs[j].start_hi, j);
    return at > hi && (last < 0 || last > hi);
  endfunction

  // The job ends with its last counted SnpResp or with the first firing
  function automatic void bi_end(int j, output longint end_lo, output longint end_hi);
    longint last = bi_last_answer(j);
    longint lo = bi_fire_lo(bi_jobs[j].start_lo, j);
    longint hi = bi_fire_hi(bi_jobs[j].start_hi, j);
    if (last >= 0 && last < lo) begin
      end_lo = last;
      end_hi = last;
    end else begin
      end_lo = lo;
      end_hi = (last >= 0 && last < hi) ? last : hi;
    end
  endfunction

  // The second run fires when promised data is still missing
  function automatic bit bi_second_possible(int j, longint at);
    longint end_lo;
    longint end_hi;
    longint lo;
    if (!bi_jobs[j].promised && !bi_owner_silent(j)) return 0;
    bi_end(j, end_lo, end_hi);
    lo = bi_fire_lo(end_lo, j);
    return at >= lo && (bi_jobs[j].data_at < 0 || bi_jobs[j].data_at >= lo);
  endfunction

  function automatic bit bi_second_sure(int j, longint at);
    longint end_lo;
    longint end_hi;
    longint hi;
    if (!bi_jobs[j].promised_sure) return 0;
    bi_end(j, end_lo, end_hi);
    hi = bi_fire_hi(end_hi, j);
    return at > hi && (bi_jobs[j].data_at < 0 || bi_jobs[j].data_at > hi);
  endfunction

  function automatic int owed_key(logic [6:0] core, logic [8:0] htid);
    return int'(core) * 512 + int'(htid);
  endfunction

  // A tracker whose snoop job ended with a core still owing its SnpResp is given out again
  // only after that answer, so no newer generation of it may show before then
  function automatic void tracker_owed_check(logic [8:0] htid, string what);
    if (htid[VH_HTID_BI_BIT]) return;
    foreach (owed[key]) begin
      logic [8:0] old_htid = 9'(key % 512);
      if (!old_htid[VH_HTID_BI_BIT] && old_htid[5:0] == htid[5:0] && old_htid[7:6] != htid[7:6]) begin
        fail($sformatf(
             "%s with HTID %h reuses tracker %0d while core %0d still owes a SnpResp with HTID %h from cycle %0d",
             what,
             htid,
             htid[5:0],
             key / 512,
             old_htid,
             owed[key]
             ));
        return;
      end
    end
  endfunction

  function automatic int bi_live(logic [8:0] htid);
    foreach (bi_jobs[j])
    if (!bi_jobs[j].ended && bi_jobs[j].htid[2:0] == htid[2:0])
      return (bi_jobs[j].htid == htid) ? j : -1;
    return -1;
  endfunction

  // A new job of an entry ends the one before, which must have been able to end by then
  function automatic void bi_reuse(logic [8:0] htid, line_t line);
    foreach (bi_jobs[j])
    if (!bi_jobs[j].ended && bi_jobs[j].htid[2:0] == htid[2:0]) begin
      bi_jobs[j].ended = 1;
      bi_jobs[j].ended_at = now;
      if (bi_last_answer(j) < 0 && !bi_first_possible(j, now))
        fail($sformatf(
             "back-invalidation entry %0d snoops line %h %0d cycles after its first snoop of line %h, before that job's timeout could fire",
             htid[2:0],
             line,
             now - bi_jobs[j].start_hi - BI_FIRST_SNOOP_MIN,
             bi_jobs[j].line
             ));
      else if (bi_jobs[j].promised_sure && bi_jobs[j].data_beats < 2 && !bi_second_possible(j, now))
        fail($sformatf(
             "back-invalidation entry %0d snoops line %h while data promised home for line %h is missing, before its timeout could fire",
             htid[2:0],
             line,
             bi_jobs[j].line
             ));
      // The entry keeps the line for the data run of an owner that has not answered at all
      else if (bi_owner_silent(
              j
          ) && !bi_jobs[j].owner_heard && bi_jobs[j].data_beats < 2 && !bi_second_possible(
              j, now
          ))
        fail($sformatf(
             "back-invalidation entry %0d snoops line %h before the data run of the silent owner of line %h could end",
             htid[2:0],
             line,
             bi_jobs[j].line
             ));
      else pass();
    end
  endfunction

  function automatic void bi_snoop(logic [8:0] htid, line_t line, logic [6:0] tgt);
    bi_job_t job;
    int j = bi_live(htid);
    if (j < 0 || bi_jobs[j].line != line) begin
      bi_reuse(htid, line);
      job.htid = htid;
      job.line = line;
      job.start_lo = bi_start_lo();
      job.start_hi = now - BI_FIRST_SNOOP_MIN;
      job.tick_lo = at_least_one(tick_div);
      job.tick_hi = job.tick_lo;
      job.ticks_lo = at_least_one(bi_limit);
      job.ticks_hi = job.ticks_lo;
      job.snooped = '0;
      foreach (job.resp_at[c]) job.resp_at[c] = -1;
      job.promised = 0;
      job.promised_sure = 0;
      job.owner = -1;
      job.owner_heard = 0;
      job.owner_clear_at = -1;
      job.in_run = '0;
      job.data_beats = 0;
      job.data_first_at = -1;
      job.data_at = -1;
      job.ended = 0;
      job.ended_at = 0;
      bi_jobs.push_back(job);
      j = bi_jobs.size() - 1;
    end
    if (tgt < VH_CORE_N) bi_jobs[j].snooped[tgt[4:0]] = 1'b1;
    if (tgt < VH_CORE_N && lines.exists(line) && lines[line].owner == int'(tgt))
      bi_jobs[j].owner = int'(tgt);
  endfunction

  // An owner that has not answered when the first run fires counts as having promised its
  // data home, and the entry waits for that data once more. Its late SnpResp with dhome clear
  // may end that wait without a fill, so the second run is only ever possible.
  function automatic bit bi_owner_silent(int j);
    int o = bi_jobs[j].owner;
    if (o < 0) return 0;
    return bi_jobs[j].resp_at[o] < 0 || bi_jobs[j].resp_at[o] >= bi_fire_lo(bi_jobs[j].start_lo, j);
  endfunction

  function automatic int bi_owner_of(logic [8:0] htid);
    int j = bi_live(htid);
    return (j < 0) ? -1 : bi_jobs[j].owner;
  endfunction

  // How a SnpResp of a job counts. Taken in time, taken in the job or in its data run, either
  // taken or a stray, or a stray for sure.
  localparam int BI_IN_TIME = 0;
  localparam int BI_EITHER = 1;
  localparam int BI_STRAY = 2;
  localparam int BI_TAKEN = 3;

  // The data run after the first firing, whether it surely or possibly comes, and the
  // cycles between which it closes: on its own timer, when the owed data is complete, or
  // when the owner answers with dhome clear
  function automatic void bi_run(int j, output bit sure, output bit possible,
                                 output longint close_lo, output longint close_hi);
    int o = bi_jobs[j].owner;
    longint lo = bi_fire_lo(bi_jobs[j].start_lo, j);
    longint hi = bi_fire_hi(bi_jobs[j].start_hi, j);
    longint data_at = bi_jobs[j].data_at;
    longint clear_at = bi_jobs[j].owner_clear_at;
    longint end_lo;
    longint end_hi;
    bit data_early = data_at >= 0 && data_at < lo;
    bit data_late = data_at < 0 || data_at > hi;

    possible = (bi_jobs[j].promised || bi_owner_silent(j)) && !data_early;
    sure = data_late && ((o >= 0 && (bi_jobs[j].resp_at[o] < 0 || bi_jobs[j].resp_at[o] > hi))
        || bi_jobs[j].promised_sure);
    bi_end(j, end_lo, end_hi);
    close_lo = bi_fire_lo(end_lo, j);
    close_hi = bi_fire_hi(end_hi, j);
    if (data_at >= 0 && data_at - BI_SLACK < close_lo) close_lo = data_at - BI_SLACK;
    if (data_at >= 0 && data_at < close_hi) close_hi = data_at;
    if (clear_at >= 0 && !bi_jobs[j].promised) begin
      if (clear_at - BI_SLACK < close_lo) close_lo = clear_at - BI_SLACK;
      if (clear_at < close_hi) close_hi = clear_at;
    end
  endfunction

  // A core that has not answered when the first run fires may still answer in the data run,
  // which then takes its SnpResp. Around either firing and the close of the run, the port
  // shows a SnpResp up to BI_SLACK cycles before the entry counts it.
  function automatic int bi_lateness(int j);
    longint lo = bi_fire_lo(bi_jobs[j].start_lo, j);
    longint hi = bi_fire_hi(bi_jobs[j].start_hi, j);
    longint close_lo;
    longint close_hi;
    bit sure;
    bit possible;
    if (now < lo) return BI_IN_TIME;
    bi_run(j, sure, possible, close_lo, close_hi);
    if (sure && now < close_lo) return BI_TAKEN;
    if (now <= hi) return BI_EITHER;
    if (!possible || now > close_hi + BI_SLACK) return BI_STRAY;
    return BI_EITHER;
  endfunction

  function automatic int bi_answer(logic [8:0] htid, logic [6:0] src, bit dhome);
    int j = bi_live(htid);
    int late;
    if (j < 0 || src >= VH_CORE_N || !bi_jobs[j].snooped[src[4:0]]) return BI_STRAY;
    if (int'(src) == bi_jobs[j].owner) bi_jobs[j].owner_heard = 1;
    if (bi_jobs[j].resp_at[src[4:0]] >= 0) return BI_STRAY;
    late = bi_lateness(j);
    if (late == BI_STRAY) return late;
    bi_jobs[j].resp_at[src[4:0]] = now;
    if (late == BI_TAKEN) bi_jobs[j].in_run[src[4:0]] = 1'b1;
    if (dhome) bi_jobs[j].promised = 1;
    if (dhome && late == BI_IN_TIME) bi_jobs[j].promised_sure = 1;
    if (!dhome && int'(src) == bi_jobs[j].owner && late != BI_IN_TIME)
      bi_jobs[j].owner_clear_at = now;
    return late;
  endfunction

  // A SnpResp that may have come after the first firing, whose SnpData may then come after
  // the data run has filled the line with poison
  function automatic bit bi_after_first(logic [8:0] htid);
    int j = bi_live(htid);
    return j >= 0 && now > bi_fire_hi(bi_jobs[j].start_hi, j);
  endfunction

  // Data that completes the buffer closes the data run. A SnpResp taken as in the run that
  // came at most BI_SLACK cycles before may only be counted after the close, so its core may
  // be listed again.
  function automatic void bi_data(logic [8:0] htid);
    int j = bi_live(htid);
    line_t line;
    if (j < 0 || bi_jobs[j].data_beats >= 2) return;
    bi_jobs[j].data_beats++;
    if (bi_jobs[j].data_beats == 1) bi_jobs[j].data_first_at = now;
    if (bi_jobs[j].data_beats < 2) return;
    bi_jobs[j].data_at = now;
    line = bi_jobs[j].line;
    for (int c = 0; c < VH_CORE_N; c++)
    if (bi_jobs[j].in_run[c] && bi_jobs[j].resp_at[c] >= now - BI_SLACK && lines.exists(line)) begin
      lines[line].listed[c] = 1'b1;
      lines[line].loose[c]  = 1'b1;
    end
  endfunction

  // A job logs one timeout at most. The data run logs it only when every SnpResp came in
  // time, so that the first run never fired.
  function automatic bit bi_first_never(int j);
    longint last = bi_last_answer(j);
    return last >= 0 && last < bi_fire_lo(bi_jobs[j].start_lo, j);
  endfunction

  function automatic bit bi_first_always(int j);
    longint last = bi_last_answer(j);
    return last < 0 || last > bi_fire_hi(bi_jobs[j].start_hi, j);
  endfunction

  function automatic bit bi_data_run_possible(int j, longint at);
    return (bi_jobs[j].promised || bi_owner_silent(j)) && !bi_first_always(j) &&
        bi_second_possible(j, at);
  endfunction

  // Timeouts counted since the last clear: low those that surely fired after it, high those
  // that may have
  function automatic void bi_counts(output longint low, output longint high);
    longint end_lo;
    longint end_hi;
    bit may;
    bit sure;
    low  = 0;
    high = 0;
    foreach (bi_jobs[j]) begin
      bi_end(j, end_lo, end_hi);
      may = bi_first_possible(j, now) && bi_fire_hi(bi_jobs[j].start_hi, j) > bi_cleared_at;
      if (bi_data_run_possible(j, now) && bi_fire_hi(end_hi, j) > bi_cleared_at) may = 1;
      sure = bi_first_sure(j, now - 8) && bi_fire_lo(bi_jobs[j].start_lo, j) > bi_cleared_at;
      if (bi_first_never(j) && bi_second_sure(j, now - 8) && bi_fire_lo(end_lo, j) > bi_cleared_at)
        sure = 1;
      if (may) high++;
      if (sure) low++;
    end
  endfunction

  // UNCONTAINED
  // Every B error logs one, and so does a back-invalidation entry whose close fills half a
  // line with poison or whose second timeout runs out. Array errors are found inside the
  // slice, so a test that injects one tells us through uncontained_found().

  // The close at the first timeout poisons the missing half of a line of which one SnpData beat
  // came and no SnpResp promised data, and the second timeout poisons data promised and still
  // missing. An entry logs at most one of the two.
  function automatic void bi_uncontained(output longint low, output longint high);
    longint end_lo;
    longint end_hi;
    longint fire_lo;
    longint fire_hi;
    bit half_sure;
    bit half_possible;
    bit second_sure;
    bit second_possible;
    low  = 0;
    high = 0;
    foreach (bi_jobs[j]) begin
      fire_lo = bi_fire_lo(bi_jobs[j].start_lo, j);
      fire_hi = bi_fire_hi(bi_jobs[j].start_hi, j) + BI_SLACK;

      second_sure = 0;
      second_possible = 0;
      if (bi_jobs[j].promised || bi_owner_silent(j)) begin
        bi_end(j, end_lo, end_hi);
        second_sure = bi_second_sure(j, now - 8) && bi_fire_lo(end_lo, j) > uncontained_cleared_at;
        second_possible = bi_second_possible(j, now) &&
            bi_fire_hi(end_hi, j) > uncontained_cleared_at - 8;
      end

      half_sure = bi_jobs[j].data_beats >= 1 && bi_jobs[j].data_first_at < fire_lo
          && !(bi_jobs[j].data_at >= 0 && bi_jobs[j].data_at <= fire_hi)
          && !bi_jobs[j].promised && fire_lo > uncontained_cleared_at
          && bi_first_sure(j, now - 8);
      half_possible = bi_jobs[j].data_beats >= 1 && bi_jobs[j].data_first_at <= fire_hi
          && !(bi_jobs[j].data_at >= 0 && bi_jobs[j].data_at + BI_SLACK < fire_lo)
          && !bi_jobs[j].promised_sure && fire_hi > uncontained_cleared_at - 8
          && bi_first_possible(j, now);

      if (second_sure || half_sure) low++;
      if (second_possible || half_possible) high++;
    end
  endfunction

  function automatic bit bi_uncontained_record(logic [31:0] addr_lo, logic [2:0] entry);
    logic [47:0] addr;
    longint fire_hi;
    foreach (bi_jobs[j]) begin
      addr = {bi_jobs[j].line, 6'd0};
      fire_hi = bi_fire_hi(bi_jobs[j].start_hi, j) + BI_SLACK;
      if (bi_jobs[j].htid[2:0] != entry || addr[31:0] != addr_lo) continue;
      if (bi_second_possible(j, now)) return 1;
      if (bi_first_possible(
              j, now
          ) && bi_jobs[j].data_beats >= 1 && bi_jobs[j].data_first_at <= fire_hi &&
              !bi_jobs[j].promised_sure)
        return 1;
    end
    return 0;
  endfunction

  // A B error is counted a few cycles after the B handshake
  function automatic void berr_uncontained(output longint low, output longint high);
    low  = 0;
    high = 0;
    foreach (berrs[i]) begin
      if (berrs[i].at > uncontained_cleared_at && berrs[i].at + 8 < now) low++;
      if (berrs[i].at > uncontained_cleared_at - 8) high++;
    end
  endfunction

  function automatic void take_berr(line_t line, logic [1:0] resp, logic [5:0] id);
    logic [47:0] addr = {line, 6'd0};
    berrs.push_back('{now, addr[31:0], {9'd0, resp, id[4:0]}});
  endfunction

  // Called by a test once the slice has found an injected array error that it logs as
  // uncontained (sure), or may log so (an LLC tag that may have been dirty)
  function automatic void uncontained_found(bit sure);
    if (sure) array_uncontained_sure++;
    else array_uncontained_maybe++;
    note($sformatf("array error found, uncontained %s", sure ? "for sure" : "maybe"));
  endfunction

  // Every fence logs one too. A node known to be fenced before the count was cleared is left
  // out, and one that may have been fenced before it counts only towards the upper bound, as
  // does every line that a fenced core may own.
  function automatic void fence_uncontained(output longint low, output longint high);
    low  = 0;
    high = longint'(fenced_owner_line.num());
    for (int n = 0; n < VH_RQ_N; n++) begin
      if (!fence_maybe[n] || (fence_sure[n] && fence_sure_at[n] < uncontained_cleared_at)) continue;
      high++;
      if (fence_sure[n] && fence_maybe_at[n] > uncontained_cleared_at) low++;
    end
  endfunction

  function automatic void check_uncontained_count(logic [31:0] value);
    longint bi_low;
    longint bi_high;
    longint b_low;
    longint b_high;
    longint f_low;
    longint f_high;
    longint low;
    longint high;
    bi_uncontained(bi_low, bi_high);
    berr_uncontained(b_low, b_high);
    fence_uncontained(f_low, f_high);
    low = bi_low + b_low + f_low + longint'(array_uncontained_sure);
    high = bi_high + b_high + f_high + longint'(array_uncontained_sure)
        + longint'(array_uncontained_maybe);
    expect_eq(longint'(value) >= low && longint'(value) <= high, $sformatf(
              "ERR_CNT[UNCONTAINED] reads %0d, expected %0d to %0d (B errors %0d to %0d, back-invalidations %0d to %0d, fences %0d to %0d, array errors %0d to %0d)",
              value,
              low,
              high,
              b_low,
              b_high,
              bi_low,
              bi_high,
              f_low,
              f_high,
              array_uncontained_sure,
              array_uncontained_sure + array_uncontained_maybe
              ));
    if (low != high)
      $display(
          "UNCONTAINED ERR_CNT[UNCONTAINED] reads %0d, the monitor counts %0d to %0d",
          value,
          low,
          high
      );
  endfunction

  // An UNCONTAINED record names node 0 and, for a B error, the line, BRESP and write slot of
  // one, or for a back-invalidation the line and entry of one that may have logged it. The
  // slice puts the job's generation above the entry, which the specification leaves open.
  function automatic void check_uncontained_record(logic [31:0] info, logic [31:0] addr_lo,
                                                   logic [31:0] syn);
    bit found = array_uncontained_sure + array_uncontained_maybe > 0;
    if (syn[15:0] == 16'h8000 && fenced_now(info[14:8])) return;
    foreach (berrs[i]) if (berrs[i].addr_lo == addr_lo && berrs[i].info == syn[15:0]) found = 1;
    if (bi_uncontained_record(addr_lo, syn[2:0])) found = 1;
    foreach (fenced_owner_line[line]) begin
      logic [47:0] addr = {line, 6'd0};
      if (addr[31:0] == addr_lo) found = 1;
    end
    expect_eq(info[14:8] == 0 && found, $sformatf(
              "UNCONTAINED record with node %0d address %h info %h, which matches no B error or back-invalidation",
              info[14:8],
              addr_lo,
              syn[15:0]
              ));
  endfunction

  function automatic void check_bi_count(logic [31:0] value);
    longint low;
    longint high;
    bi_counts(low, high);
    expect_eq(longint'(value) >= low && longint'(value) <= high, $sformatf(
              "ERR_CNT[BI_TIMEOUT] reads %0d, expected %0d to %0d back-invalidation timeouts",
              value,
              low,
              high
              ));
  endfunction

  // A BI_TIMEOUT record names the line and entry of a job that may have timed out
  function automatic bit bi_record_possible(logic [31:0] addr_lo, logic [2:0] entry);
    logic [47:0] addr;
    foreach (bi_jobs[j]) begin
      addr = {bi_jobs[j].line, 6'd0};
      if (bi_jobs[j].htid[2:0] == entry && addr[31:0] == addr_lo && (bi_first_possible(
              j, now
          ) || bi_data_run_possible(
              j, now
          )))
        return 1;
    end
    return 0;
  endfunction

  // Grant reclaim
  // A grant is live from the cycle after its PCrdGrant leaves, and a credited resend takes the
  // live grant of its requester and class that left first when it leaves the REQ buffer. An
  // unused grant is reclaimed GRANT_RECLAIM + 3 cycles after it left, later by every cycle in
  // which a resend of its requester and class waits, a late grant is decided or another grant
  // is reclaimed. A resend that arrives by GRANT_RECLAIM cycles after the PCrdGrant therefore
  // finds it, and one that arrives later may find it or the next one, which we count as
  // either. The ports show neither late grants nor reclaims, so a grant counts as surely
  // reclaimed only RECLAIM_SLACK cycles after its deadline.
  localparam longint RECLAIM_SLACK = 32;

  // The slice reclaims no grant of a requester and class while a credited request of theirs
  // waits for its decision, however long it waits in the REQ buffer. We count that from its
  // arrival until it is retried or answered, which is as long or longer.
  function automatic bit grant_frozen(int key);
    foreach (reqs[i])
    if (reqs[i].credited && reqs[i].kind != K_MALFORMED && !reqs[i].closed && !reqs[i].retried
          && !reqs[i].responded && !reqs[i].dbid_sent && !reqs[i].htid_valid
          && int'(reqs[i].src) * 4 + int'(reqs[i].qos) == key)
      return 1;
    return 0;
  endfunction

  function automatic bit grant_expired(int key);
    return grant_left[key].size() > 0
        && now - grant_left[key][0] > longint'(reclaim_cycles) + RECLAIM_SLACK;
  endfunction

  function automatic bit grant_thawed(int key);
    return !grant_frozen_at.exists(key) || now - grant_frozen_at[key] > RECLAIM_SLACK;
  endfunction

  function automatic bit grant_reclaimable(int key);
    return grant_expired(key) && grant_thawed(key);
  endfunction

  function automatic void expire_grants();
    settle_waiters();
    foreach (grant_left[key]) begin
      if (grant_expired(key) && grant_frozen(key)) grant_frozen_at[key] = now;
      while (grant_reclaimable(
          key
      )) begin
        void'(grant_left[key].pop_front());
        reclaims_sure++;
        reclaim_times.push_back(now);
        reclaim_keys[key] = 1;
        if (grant_left[key].size() == 0) grant_unsure[key] = 0;
      end
    end
  endfunction

  function automatic bit near_reclaim(longint left);
    return now - left > longint'(reclaim_cycles);
  endfunction

  // A resend near a deadline may have taken the next grant instead, so the list can hold
  // one grant per such resend that the slice no longer has. Returns 1 for such a resend.
  function automatic bit use_grant(int key);
    bit near = 0;
    if (!grant_left.exists(key) || grant_left[key].size() == 0) return 0;
    if (near_reclaim(grant_left[key][0])) begin
      near = 1;
      reclaims_maybe++;
      reclaim_keys[key] = 1;
      grant_unsure[key] = grant_unsure.exists(key) ? grant_unsure[key] + 1 : 1;
    end
    void'(grant_left[key].pop_front());
    if (grant_left[key].size() == 0) grant_unsure[key] = 0;
    return near;
  endfunction

  // A resend with a live grant is always accepted, so a RetryAck or Declined to one that came
  // near its grant's deadline shows that the grant was reclaimed before it could take it
  function automatic void near_retried(int idx);
    int key = int'(reqs[idx].src) * 4 + int'(reqs[idx].qos);
    if (!reqs[idx].near_claim) return;
    reqs[idx].near_claim = 0;
    if (reclaims_maybe > 0) reclaims_maybe--;
    reclaims_sure++;
    reclaim_times.push_back(now);
    if (grant_unsure.exists(key) && grant_unsure[key] > 0) grant_unsure[key]--;
  endfunction

  // A credited resend that found no grant is handled as new once it leaves the REQ buffer,
  // which can be after a grant of its requester and class has left. It may then take that
  // grant, so each such resend not yet answered makes one grant unsure.
  function automatic void grant_claimed(int key);
    foreach (reqs[i])
    if (reqs[i].credited && !reqs[i].had_grant && !reqs[i].late_claim && !reqs[i].retried
          && !reqs[i].responded && !reqs[i].dbid_sent && !reqs[i].htid_valid
          && int'(reqs[i].src) * 4 + int'(reqs[i].qos) == key) begin
      reqs[i].late_claim = 1;
      grant_unsure[key]  = grant_unsure.exists(key) ? grant_unsure[key] + 1 : 1;
    end
  endfunction

  // A resend that arrives while its requester holds no grant of the class waits for one. A
  // PCrdGrant that leaves while it waits goes to the oldest such resend, which takes it if it
  // leaves the REQ buffer after the grant went live. A RetryAck or Declined shows it did not,
  // and the grant passes on. An accepted resend may have taken it or been accepted as new,
  // unless the grant was live before the resend could leave the buffer.
  function automatic void offer_grant(int key, longint left);
    int at;
    foreach (reqs[i])
    if (reqs[i].grant_waiter && reqs[i].taken_left < 0 && !reqs[i].retried
          && !reqs[i].responded && !reqs[i].dbid_sent && !reqs[i].htid_valid && !reqs[i].closed
          && int'(reqs[i].src) * 4 + int'(reqs[i].qos) == key) begin
      reqs[i].taken_left = left;
      return;
    end
    at = grant_left[key].size();
    while (at > 0 && grant_left[key][at-1] > left) at--;
    grant_left[key].insert(at, left);
    grant_claimed(key);
  endfunction

  function automatic void waiter_retried(int idx);
    if (!reqs[idx].grant_waiter || reqs[idx].taken_left < 0) return;
    offer_grant(int'(reqs[idx].src) * 4 + int'(reqs[idx].qos), reqs[idx].taken_left);
    reqs[idx].taken_left = -1;
  endfunction

  function automatic void settle_waiters();
    int key;
    foreach (reqs[i]) begin
      if (!reqs[i].grant_waiter || reqs[i].taken_left < 0 || reqs[i].retried) continue;
      if (!(reqs[i].responded || reqs[i].dbid_sent || reqs[i].htid_valid || reqs[i].closed))
        continue;
      key = int'(reqs[i].src) * 4 + int'(reqs[i].qos);
      if (reqs[i].taken_left >= reqs[i].t_arrive + 3) begin
        reclaims_maybe++;
        reclaim_keys[key] = 1;
      end
      reqs[i].grant_waiter = 0;
      reqs[i].taken_left   = -1;
    end
  endfunction

  // The requester surely holds a live grant of the class
  function automatic bit grant_sure(int key);
    int unsigned fresh = 0;
    if (!grant_left.exists(key)) return 0;
    foreach (grant_left[key][i]) if (!near_reclaim(grant_left[key][i])) fresh++;
    return fresh > (grant_unsure.exists(key) ? grant_unsure[key] : 0);
  endfunction

  function automatic bit reclaim_possible(int key);
    if (reclaim_keys.exists(key)) return 1;
    if (grant_left.exists(key))
      foreach (grant_left[key][i]) if (near_reclaim(grant_left[key][i])) return 1;
    return 0;
  endfunction

  function automatic void check_reclaim_count(logic [31:0] value);
    longint low = 0;
    longint high = longint'(reclaims_sure) + longint'(reclaims_maybe);
    foreach (reclaim_times[i]) if (reclaim_times[i] + 8 < now) low++;
    low -= longint'(reclaims_maybe);
    foreach (grant_left[key])
    foreach (grant_left[key][i]) if (near_reclaim(grant_left[key][i])) high++;
    expect_eq(longint'(value) >= low && longint'(value) <= high, $sformatf(
              "ERR_CNT[GRANT_RECLAIM] reads %0d, expected %0d to %0d reclaimed grants",
              value,
              low < 0 ? 0 : low,
              high
              ));
    $display("RECLAIM ERR_CNT[GRANT_RECLAIM] reads %0d, the monitor counts %0d to %0d", value,
             low < 0 ? 0 : low, high);
  endfunction

  // Cross-class grant order
  // Room is known at the ports only for a class whose share is 64 or more, or when every share
  // is 0, because a grant is sent only while a tracker is free. While the retries owed stay
  // well inside the 128-entry queue, we check that every grant of a class goes to its oldest
  // retry, and that a retry surely owed with room sees at most QOS_AGING grants go to younger
  // retries.
  //
  // We take the grants in the order they leave, which is the arbiter's order. A grant left
  // after an RSP cycle that was idle with a nonzero counter the cycle before, since egress
  // holds nothing then, so it was picked after that cycle less the arbiter's latency. A retry
  // whose RetryAck left ORDER_MARGIN cycles before that idle cycle was owed when the grant was
  // picked. Retries are checked only while at most 128 less ORDER_MARGIN are owed, and the
  // checks stay off after more until none is owed, because the overflow has no retry order.
  localparam longint ORDER_MARGIN = 16;

  function automatic int unsigned class_share(int c);
    return int'(qos_share[c*8+:7]);
  endfunction

  function automatic bit room_sure(int c);
    return (qos_share & 32'h7f7f_7f7f) == 0 || class_share(c) >= 64;
  endfunction

  function automatic void track_rsp_port();
    int counter = int'(crd_out[1]) - int'(rsp_crd_prev);
    if (counter > 0 && !rsp_out_valid) rsp_idle_at = now;
    rsp_crd_prev = rsp_out_crd;
  endfunction

  function automatic void order_retry(int node, int c);
    retry_seen_t r;
    r.at = now;
    r.node = node;
    r.qos = c;
    r.passed = 0;
    retry_acks.push_back(r);
    retry_owed++;
    if (retry_owed > 128 - int'(ORDER_MARGIN)) retry_overflow = 1;
  endfunction

  function automatic void order_grant(int node, int x);
    bit settled = rsp_idle_at - ORDER_MARGIN > qos_changed_at + 1;
    int unsigned aging = at_least_one(qos_aging);
    int pick = -1;
    int own = -1;

    // The retry taken out is the oldest of its node and class, so the list stays exact
    // while the overflow is served out of retry order
    foreach (retry_acks[i]) begin
      if (pick < 0 && retry_acks[i].qos == x) pick = i;
      if (own < 0 && retry_acks[i].qos == x && retry_acks[i].node == node) own = i;
    end
    if (own < 0) own = pick;

    if (pick >= 0 && settled && !retry_overflow) begin
      order_checked++;
      if (retry_acks[pick].node != node)
        fail($sformatf(
             "PCrdGrant of class %0d to node %0d, while the oldest retry of the class is of node %0d",
             x,
             node,
             retry_acks[pick].node
             ));
      else pass();
      for (int i = 0; i < pick; i++) begin
        if (!room_sure(retry_acks[i].qos) || retry_acks[i].at > rsp_idle_at - ORDER_MARGIN)
          continue;
        retry_acks[i].passed++;
        if (retry_acks[i].passed > aging)
          fail($sformatf(
               "retry of node %0d class %0d owed a grant with room has been passed over by %0d younger retries, QOS_AGING is %0d",
               retry_acks[i].node,
               retry_acks[i].qos,
               retry_acks[i].passed,
               aging
               ));
      end
    end
    if (own >= 0) retry_acks.delete(own);
    retry_owed--;
    if (retry_owed <= 0) begin
      retry_owed = 0;
      retry_overflow = 0;
    end
  endfunction

  // A changed value restarts the counts once the arbiter takes it up
  function automatic void order_settings();
    logic [31:0] share = qos_share;
    logic [ 7:0] aging = qos_aging;
    for (int b = 0; b < 4; b++) if (apb_pstrb[b]) share[b*8+:8] = {1'b0, apb_pwdata[b*8+:7]};
    if (apb_paddr == VH_REG_QOS_SHARE) begin
      if (share == qos_share) return;
      qos_share = share;
    end else begin
      if (apb_pstrb[0]) aging = (apb_pwdata[7:0] == 0) ? 8'd1 : apb_pwdata[7:0];
      if (aging == qos_aging) return;
      qos_aging = aging;
    end
    qos_changed_at = now;
    foreach (retry_acks[i]) retry_acks[i].passed = 0;
  endfunction

  function automatic void order_reset();
    rsp_idle_at = 0;
    rsp_crd_prev = 0;
    qos_share = {4{1'b0, VH_RST_QOS_SHARE}};
    qos_aging = VH_RST_QOS_AGING;
    qos_changed_at = 0;
    retry_acks.delete();
    retry_owed = 0;
    retry_overflow = 0;
  endfunction

  // Failed-node fence
  // A node that still owes an answer or data once a timeout has ended its wait runs a fence
  // clock, and it is fenced when it has owed for FENCE_LIMIT ticks of 256 cycles without a
  // break. From the ports a debt is known only within a window, so for each node we keep the
  // earliest cycle at which its clock can have started and the cycle since which it has
  // surely owed. The slice's own fence register and log records then tell us the rest.

  localparam logic [11:0] FENCE_LIMIT_REG = 12'h02c;
  localparam logic [11:0] FENCE_CORES_REG = 12'h030;
  localparam logic [11:0] FENCE_IO_REG = 12'h034;
  localparam int EV_FENCED = 30;
  localparam int EV_FENCED_OWNER = 31;
  localparam longint FENCE_TICK = 256;
  localparam int unsigned FENCE_FLOOR = 64;
  localparam int unsigned FENCE_RESET = 32'h400;
  localparam longint FENCE_SLACK = 48;

  // Data a node owes home: promised SnpData (kind 0) or WrData after a DBID response (kind 1)
  typedef struct {
    int node;
    logic [8:0] htid;
    int kind;
    bit [1:0] got;
    bit [1:0] needed;
    longint since;
  } data_debt_t;

  data_debt_t data_debts[$];
  bit [1:0] early_beats[int];
  longint snoop_earliest[int];
  int unsigned fence_limit;
  int unsigned fence_owing_limit;
  longint clock_lo[VH_RQ_N];
  longint clock_hi[VH_RQ_N];
  int unsigned clock_min[VH_RQ_N];
  int unsigned clock_max[VH_RQ_N];
  bit fence_maybe[VH_RQ_N];
  bit fence_sure[VH_RQ_N];
  longint fence_sure_at[VH_RQ_N];
  longint fence_maybe_at[VH_RQ_N];
  longint fenced_low;
  longint fenced_high;

  // Lines whose owner may be fenced. The back-invalidation of such a line snoops nobody for
  // the owner, so we see no job, yet its data run fills the line with poison and logs
  // UNCONTAINED once.
  longint fenced_owner_line[line_t];

  function automatic void fence_owner_lines(int node);
    foreach (lines[line])
    if (lines[line].owner == node && !fenced_owner_line.exists(line)) fenced_owner_line[line] = now;
  endfunction

  function automatic void fence_clear();
    data_debts.delete();
    fenced_owner_line.delete();
    early_beats.delete();
    snoop_earliest.delete();
    fence_limit = FENCE_RESET;
    fence_owing_limit = 0;
    for (int n = 0; n < VH_RQ_N; n++) begin
      clock_lo[n] = -1;
      clock_hi[n] = -1;
      fence_maybe[n] = 0;
      fence_sure[n] = 0;
      fence_sure_at[n] = -1;
      fence_maybe_at[n] = -1;
    end
    fenced_low  = 0;
    fenced_high = 0;
  endfunction

  function automatic longint fence_term(int unsigned clock_limit);
    return (clock_limit == 0) ? 0 : FENCE_TICK * longint'(clock_limit) + 48;
  endfunction

  function automatic bit fenced_now(logic [6:0] node);
    return node < VH_RQ_N && (fence_maybe[node] || fence_sure[node]);
  endfunction

  function automatic int bi_job_of(logic [8:0] htid);
    for (int j = bi_jobs.size() - 1; j >= 0; j--) if (bi_jobs[j].htid == htid) return j;
    return -1;
  endfunction

  // A snoop still in the model is one whose job has not ended by a timeout
  function automatic bit snoop_waits(int core, logic [8:0] htid, bit data);
    foreach (snoops[i])
    if (int'(snoops[i].tgt) == core && snoops[i].htid == htid
        && (data ? snoops[i].data_due : !snoops[i].answered))
      return 1;
    return 0;
  endfunction

  // Earliest cycle at which an owed SnpResp can have become a debt, and whether it surely has
  function automatic longint resp_debt_from(int key);
    logic [8:0] htid = 9'(key % 512);
    int j;
    longint earliest = timeout_earliest(now);
    // The timer may run on the setting held when the snoop left or on a later one
    if (!htid[VH_HTID_BI_BIT]) begin
      if (snoop_earliest.exists(key) && snoop_earliest[key] < earliest)
        earliest = snoop_earliest[key];
      return owed[key] + earliest - FENCE_SLACK;
    end
    j = bi_job_of(htid);
    if (j < 0) return owed[key];
    return bi_fire_lo(bi_jobs[j].start_lo, j) - FENCE_SLACK;
  endfunction

  function automatic bit resp_debt_sure(int key);
    logic [8:0] htid = 9'(key % 512);
    int j;
    if (!htid[VH_HTID_BI_BIT]) return !snoop_waits(key / 512, htid, 0);
    j = bi_job_of(htid);
    return j >= 0 && bi_first_sure(j, now);
  endfunction

  function automatic bit data_debt_sure(int d);
    int idx;
    int j;
    if (data_debts[d].kind == 1) begin
      idx = find_req_htid(7'(data_debts[d].node), data_debts[d].htid);
      return idx < 0 || reqs[idx].wr_closed || reqs[idx].closed;
    end
    if (!data_debts[d].htid[VH_HTID_BI_BIT])
      return !snoop_waits(data_debts[d].node, data_debts[d].htid, 1);
    j = bi_job_of(data_debts[d].htid);
    return j >= 0 && bi_second_sure(j, now);
  endfunction

  function automatic bit ended_by_timeout(int idx);
    foreach (timeouts[i])
    if (timeouts[i].htid_valid && reqs[idx].htid_valid && timeouts[i].htid == reqs[idx].htid
        && timeouts[i].node == reqs[idx].src && timeouts[i].addr == reqs[idx].addr)
      return 1;
    return 0;
  endfunction

  // Every hold on the node ends. A fenced sharer counts as answering I, and a fenced owner of
  // a tracker job as having promised data that never comes.
  function automatic void fence_release(int node);
    int idx;
    int keys[$];
    line_t line;
    logic [8:0] htid;
    if (fence_sure[node]) return;
    fence_sure[node] = 1;
    fence_owner_lines(node);
    if (!fence_maybe[node]) fence_maybe_at[node] = now;
    fence_maybe[node]   = 1;
    fence_sure_at[node] = now;
    note($sformatf("node %0d fenced", node));
    foreach (owed[key]) if (key / 512 == node) keys.push_back(key);
    foreach (keys[k]) owed.delete(keys[k]);
    for (int d = data_debts.size() - 1; d >= 0; d--)
    if (data_debts[d].node == node) data_debts.delete(d);
    for (int i = snoops.size() - 1; i >= 0; i--) begin
      if (int'(snoops[i].tgt) != node || (snoops[i].answered && !snoops[i].data_due)) continue;
      line = snoops[i].line;
      htid = snoops[i].htid;
      touch(line);
      if (htid[VH_HTID_BI_BIT]) begin
        if (!snoops[i].answered) void'(bi_answer(htid, 7'(node), lines[line].owner == node));
        snoops[i].answered = 1;
        continue;
      end
      idx = find_line_htid(line, htid);
      if (lines[line].owner == node || snoops[i].data_due) begin
        lines[line].kept[node[4:0]] = 1'b1;
        lines[line].value_known = 0;
        if (idx >= 0) begin
          reqs[idx].data_lost  = 1;
          reqs[idx].lost_beats = ~reqs[idx].beats_sent;
        end
      end
      snoops.delete(i);
      if (idx >= 0 && !snoops_unanswered(line, htid)) answered(idx);
    end
  endfunction

  // The fence may come any time now, so a job that waits for the node may end as if its
  // timeout had fired
  function automatic void fence_possible(int node);
    int idx;
    int keys[$];
    if (fence_maybe[node]) return;
    fence_maybe[node] = 1;
    fence_maybe_at[node] = now;
    fence_owner_lines(node);
    note($sformatf("node %0d may be fenced", node));

    // The fence cancels the node's debts, so from now on the slice may reuse what they held
    foreach (owed[key]) if (key / 512 == node) keys.push_back(key);
    foreach (keys[k]) owed.delete(keys[k]);
    for (int d = data_debts.size() - 1; d >= 0; d--)
    if (data_debts[d].node == node) data_debts.delete(d);

    foreach (snoops[i])
    if (int'(snoops[i].tgt) == node && !snoops[i].htid[VH_HTID_BI_BIT]) begin
      idx = find_line_htid(snoops[i].line, snoops[i].htid);
      if (idx >= 0 && reqs[idx].t_lo > now - timeout_earliest(now))
        reqs[idx].t_lo = now - timeout_earliest(now);
    end
  endfunction

  function automatic void fence_tick();
    longint start[VH_RQ_N];
    bit sure[VH_RQ_N];
    int node;
    int unsigned owing_limit;
    for (int n = 0; n < VH_RQ_N; n++) begin
      start[n] = -1;
      sure[n]  = 0;
    end
    foreach (owed[key]) begin
      longint from;
      node = key / 512;
      if (node >= VH_RQ_N || fence_sure[node]) continue;
      from = resp_debt_from(key);
      if (from > now) continue;
      if (start[node] < 0 || from < start[node]) start[node] = from;
      if (!sure[node] && resp_debt_sure(key)) sure[node] = 1;
    end
    foreach (data_debts[d]) begin
      node = data_debts[d].node;
      if (fence_sure[node]) continue;
      if (start[node] < 0 || data_debts[d].since < start[node]) start[node] = data_debts[d].since;
      if (!sure[node] && data_debt_sure(d)) sure[node] = 1;
    end

    for (int n = 0; n < VH_RQ_N; n++) begin
      if (fence_sure[n]) continue;
      if (start[n] < 0) begin
        clock_lo[n] = -1;
        clock_hi[n] = -1;
        continue;
      end
      if (clock_lo[n] < 0 || start[n] < clock_lo[n]) begin
        clock_lo[n]  = start[n];
        clock_min[n] = fence_limit;
        clock_max[n] = fence_limit;
      end
      if (!sure[n]) clock_hi[n] = -1;
      else if (clock_hi[n] < 0) clock_hi[n] = now;
      if (clock_hi[n] < 0 || clock_hi[n] == now) begin
        if (fence_limit < clock_min[n]) clock_min[n] = fence_limit;
        if (fence_limit > clock_max[n]) clock_max[n] = fence_limit;
      end
      if (now >= clock_lo[n] + (longint'(clock_min[n]) - 1) * FENCE_TICK + 1) fence_possible(n);
      if (clock_hi[n] >= 0 && now > clock_hi[n] + longint'(clock_max[n]) * FENCE_TICK + FENCE_SLACK)
        fence_release(n);
    end

    // Open requests see the largest limit of any clock that may run, and a request that
    // arrives later takes the value at its arrival. A node that may be fenced has had its
    // debts dropped here, but the slice holds them until the fence, which comes within one
    // more limit.
    owing_limit = 0;
    for (int n = 0; n < VH_RQ_N; n++)
    if (!fence_sure[n] && (clock_lo[n] >= 0 || (fence_maybe[n]
        && now < fence_maybe_at[n] + FENCE_TICK * longint'(clock_max[n]) + FENCE_SLACK))
        && clock_max[n] > owing_limit)
      owing_limit = clock_max[n];
    if (owing_limit > fence_owing_limit)
      foreach (reqs[i])
      if (!reqs[i].closed && !reqs[i].final_sent && reqs[i].fence_limit < owing_limit)
        reqs[i].fence_limit = owing_limit;
    fence_owing_limit = owing_limit;
  endfunction

  // Inbound RSP and DAT. Returns 1 for a flit the slice surely drops.
  function automatic bit fence_takes_rsp(logic [45:0] flit);
    logic [6:0] src = flit[VH_RSP_SRC_LSB+:VH_NODE_W];
    logic [8:0] htid = flit[VH_RSP_HTID_LSB+:VH_HTID_W];
    if (src >= VH_RQ_N) return 0;
    if (fence_sure[src]) begin
      fenced_low++;
      fenced_high++;
      return 1;
    end
    if (fence_maybe[src]) fenced_high++;
    // SnpData may come ahead of its SnpResp
    // Only the first answer to a snoop promises data, not a duplicate
    if (flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] == VH_RSP_SNP_RESP && flit[VH_RSP_DHOME_BIT]
        && flit[VH_RSP_RESP_LSB+:3] <= VH_ST_SD
        && (owed.exists(
            owed_key(src, htid)
        ) || snoop_waits(
            int'(src), htid, 0
        ))) begin
      foreach (data_debts[d])
      if (data_debts[d].node == int'(src) && data_debts[d].htid == htid && data_debts[d].kind == 0)
        return 0;
      if (early_beats.exists(owed_key(src, htid))) begin
        if (early_beats[owed_key(src, htid)] != 2'b11)
          data_debts.push_back('{int'(src), htid, 0, early_beats[owed_key(src, htid)], 2'b11, now});
        early_beats.delete(owed_key(src, htid));
      end else data_debts.push_back('{int'(src), htid, 0, 2'b00, 2'b11, now});
    end
    return 0;
  endfunction

  function automatic bit fence_takes_dat(logic [333:0] flit);
    logic [6:0] src = flit[VH_DAT_SRC_LSB+:VH_NODE_W];
    logic [8:0] htid = flit[VH_DAT_HTID_LSB+:VH_HTID_W];
    logic [2:0] opc = flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W];
    int kind = (opc == VH_DAT_SNP_DATA) ? 0 : 1;
    if (src >= VH_RQ_N) return 0;
    if (fence_sure[src]) begin
      fenced_low++;
      fenced_high++;
      return 1;
    end
    if (fence_maybe[src]) fenced_high++;
    for (int d = data_debts.size() - 1; d >= 0; d--)
    if (data_debts[d].node == int'(src) && data_debts[d].htid == htid && data_debts[d].kind == kind)
    begin
      data_debts[d].got[flit[VH_DAT_BEAT_BIT]] = 1'b1;
      if ((data_debts[d].got & data_debts[d].needed) == data_debts[d].needed) data_debts.delete(d);
      return 0;
    end
    if (kind == 0) begin
      if (!early_beats.exists(owed_key(src, htid))) early_beats[owed_key(src, htid)] = 2'b00;
      early_beats[owed_key(src, htid)][flit[VH_DAT_BEAT_BIT]] = 1'b1;
    end
    return 0;
  endfunction

  // A request from a fenced node is refused
  function automatic bit fence_refuses(logic [6:0] src);
    if (src >= VH_RQ_N || !fenced_now(src)) return 0;
    fenced_high++;
    if (fence_sure[src]) fenced_low++;
    return fence_sure[src];
  endfunction

  // A request of a fenced node that was in a tracker ends with the error completion of a
  // malformed request, which carries htid 0. Only a CleanShared also ends with DERR of its
  // own, and that one carries its tracker's htid.
  function automatic void fence_error_end(int idx, logic [8:0] htid, logic [1:0] err);
    if (err != VH_ERR_DERR || !fenced_now(reqs[idx].src) || reqs[idx].kind == K_MALFORMED) return;
    if (htid != 0 && reqs[idx].kind == K_CLEAN_SHARED) return;
    note($sformatf("%s ended by the fence of its requester", describe(idx)));
    // Its pass may have put an owner's line into the LLC poisoned
    touch(reqs[idx].line);
    lines[reqs[idx].line].value_known = 0;
    // The fenced pass waits for no CompAck, so the line goes on to the next request
    if (lines[reqs[idx].line].active && lines[reqs[idx].line].active_serial == reqs[idx].serial)
      lines[reqs[idx].line].active = 0;
    if (htid != 0)
      fail($sformatf(
           "error completion of %s at its fenced pass carries htid %h", describe(idx), htid));
    reqs[idx].kind = K_MALFORMED;
  endfunction

  // The fenced pass of a request waits for no CompAck, and the requester's CompAck is
  // dropped anyway, so its wait ends without a timeout
  function automatic bit fence_ack_end(int idx);
    timeout_t rec;
    if (!fenced_now(
            reqs[idx].src
        ) || !acks_due(
            idx
        ) || wrdata_due(
            idx
        ) || reqs[idx].mem_reads > 0 || snoops_due(
            idx
        ))
      return 0;
    note($sformatf("%s waits for no CompAck from its fenced requester", describe(idx)));
    // The pass may have come before the fence and then timed out, so a record may follow
    rec.addr = reqs[idx].addr;
    rec.node = reqs[idx].src;
    rec.htid = reqs[idx].htid;
    rec.htid_valid = reqs[idx].htid_valid;
    timeouts.push_back(rec);
    reqs[idx].acked = 1;
    close_req(idx);
    return 1;
  endfunction

  // A tracker that a node owes data is given out again only once the data is in or the node
  // is fenced
  function automatic void data_owed_check(logic [8:0] htid, string what);
    if (htid[VH_HTID_BI_BIT]) return;
    foreach (data_debts[d])
    if (!data_debts[d].htid[VH_HTID_BI_BIT] && data_debts[d].htid[5:0] == htid[5:0]
        && data_debts[d].htid[7:6] != htid[7:6] && data_debt_sure(
            d
        )) begin
      fail($sformatf(
           "%s with HTID %h reuses tracker %0d while node %0d still owes it data with HTID %h",
           what,
           htid,
           htid[5:0],
           data_debts[d].node,
           data_debts[d].htid
           ));
      return;
    end
  endfunction

  // Outbound messages: DBID responses start WrData waits, and no snoop goes to a fenced core
  function automatic void fence_rsp_out(logic [45:0] flit);
    logic [3:0] opc = flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
    logic [6:0] tgt = flit[VH_RSP_TGT_LSB+:VH_NODE_W];
    logic [8:0] htid = flit[VH_RSP_HTID_LSB+:VH_HTID_W];
    logic [1:0] err = flit[VH_RSP_ERR_LSB+:2];
    if (!(opc inside {VH_RSP_COMP, VH_RSP_COMP_DBID, VH_RSP_DBID}) || (htid == 0 && err == VH_ERR_DERR))
      return;
    data_owed_check(htid, $sformatf("RSP opcode %0d", opc));
    if (opc != VH_RSP_COMP && tgt < VH_RQ_N && !fence_sure[tgt])
      data_debts.push_back('{int'(tgt), htid, 1, 2'b00, (opc == VH_RSP_DBID) ? 2'b01 : 2'b11, now});
  endfunction

  function automatic void fence_dat_out(logic [333:0] flit);
    logic [8:0] htid = flit[VH_DAT_HTID_LSB+:VH_HTID_W];
    if (!(htid == 0 && flit[VH_DAT_ERR_LSB+:2] == VH_ERR_DERR)) data_owed_check(htid, "CompData");
  endfunction

  function automatic void fence_snp_out(logic [83:0] flit);
    logic [6:0] tgt = flit[VH_SNP_TGT_LSB+:VH_NODE_W];
    snoop_earliest[owed_key(tgt, flit[VH_SNP_HTID_LSB+:VH_HTID_W])] = timeout_earliest(now);
    data_owed_check(flit[VH_SNP_HTID_LSB+:VH_HTID_W], "snoop");
    if (tgt < VH_RQ_N && fence_sure[tgt] && now > fence_sure_at[tgt] + 2)
      fail($sformatf("snoop to core %0d, fenced since cycle %0d", tgt, fence_sure_at[tgt]));
  endfunction

  // Fence register reads, FENCED counts and fence records
  function automatic void fence_bits(logic [31:0] value, int first, int count);
    for (int b = 0; b < count; b++) begin
      int n = first + b;
      if (value[b]) begin
        expect_eq(fenced_now(7'(n)), $sformatf(
                  "node %0d fenced although it cannot have owed for its limit", n));
        fence_release(n);
      end else
        expect_eq(!fence_sure[n], $sformatf(
                  "node %0d not fenced although it has owed since cycle %0d", n, clock_hi[n]));
    end
  endfunction

  function automatic void fence_apb();
    logic [31:0] value;
    if (apb_pwrite) begin
      if (apb_paddr == FENCE_LIMIT_REG) begin
        value = fence_limit;
        if (apb_pstrb[0]) value[7:0] = apb_pwdata[7:0];
        if (apb_pstrb[1]) value[11:8] = apb_pwdata[11:8];
        fence_limit = (value[11:0] < FENCE_FLOOR) ? FENCE_FLOOR : int'(value[11:0]);
        set_step();
      end
      if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * EV_FENCED)) begin
        fenced_low  = 0;
        fenced_high = 0;
      end
      return;
    end
    if (apb_pslverr) return;
    value = apb_prdata;
    if (apb_paddr == FENCE_LIMIT_REG)
      expect_eq(value == 32'(fence_limit), $sformatf(
                "FENCE_LIMIT reads %h, expected %h", value, fence_limit));
    if (apb_paddr == FENCE_CORES_REG) fence_bits(value, 0, VH_CORE_N);
    if (apb_paddr == FENCE_IO_REG) begin
      expect_eq(value[31:8] == 0, "FENCE_IO has bits set above agent 39");
      fence_bits(value, VH_CORE_N, VH_RQ_N - VH_CORE_N);
    end
    if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * EV_FENCED))
      expect_eq(longint'(value) >= fenced_low && longint'(value) <= fenced_high, $sformatf(
                "ERR_CNT[FENCED] reads %0d, expected %0d to %0d", value, fenced_low, fenced_high));
  endfunction

  // Word 3 of a log entry or of RAS_FIRST, once its info word has been read
  function automatic void fence_record(int entry, logic [31:0] value);
    int node;
    if (!log_info_valid[entry] || !log_info[entry][31]) return;
    node = int'(log_info[entry][14:8]);
    if (log_info[entry][4:0] == VH_EV_UNCONTAINED && value[15:0] == 16'h8000) begin
      expect_eq(node < VH_RQ_N && fenced_now(7'(node)), $sformatf(
                "fence record for node %0d, which cannot have owed for its limit", node));
      if (node < VH_RQ_N) fence_release(node);
    end
    if (log_info[entry][4:0] == EV_FENCED_OWNER)
      expect_eq(node < VH_CORE_N && fenced_now(7'(node)), $sformatf(
                "FENCED_OWNER record for core %0d, which is not fenced", node));
  endfunction

  // Registers and records seen through the APB port

  function automatic void set_step();
    longint step;
    step = step_cycles();
    foreach (reqs[i]) if (reqs[i].step < step) reqs[i].step = step;
  endfunction

  function automatic bit timeout_matches(timeout_t rec, logic [31:0] addr_lo, logic [6:0] node);
    return rec.node == node && (rec.addr[31:0] == addr_lo || {rec.addr[31:6], 6'd0} == addr_lo);
  endfunction

  // A TRK_TIMEOUT record names a request that was closed by a timeout, or that lived long
  // enough for one of its waits to have been
  function automatic bit timeout_possible(logic [31:0] addr_lo, logic [6:0] node);
    timeout_t rec;
    foreach (timeouts[i]) if (timeout_matches(timeouts[i], addr_lo, node)) return 1;
    foreach (long_lived[i]) if (timeout_matches(long_lived[i], addr_lo, node)) return 1;
    foreach (reqs[i])
    if (!reqs[i].closed && now - reqs[i].t_arrive >= timeout_earliest(reqs[i].t_arrive)) begin
      rec.addr = reqs[i].addr;
      rec.node = reqs[i].src;
      if (timeout_matches(rec, addr_lo, node)) return 1;
    end
    return 0;
  endfunction

  function automatic void check_log_word(int entry, int word, logic [31:0] value);
    bit named;
    bit found;
    case (word)
      0: begin
        log_info[entry] = value;
        log_info_valid[entry] = 1;
        log_addr_valid[entry] = 0;
      end
      1: begin
        log_addr[entry] = value;
        log_addr_valid[entry] = 1;
        if (log_info_valid[entry] && log_info[entry][31]
            && log_info[entry][4:0] == VH_EV_WB_UNLISTED)
          expect_eq(wb_unlisted_possible(log_info[entry][14:8], value), $sformatf(
                    "WB_UNLISTED record for core %0d address %h, whose writebacks of the line all found a counted wbpend answer",
                    log_info[entry][14:8],
                    value
                    ));
        if (log_info_valid[entry] && log_info[entry][31]
            && log_info[entry][4:0] == VH_EV_TRK_TIMEOUT)
          expect_eq(timeout_possible(value, log_info[entry][14:8]), $sformatf(
                    "TRK_TIMEOUT record for node %0d address %h, which no request could have had",
                    log_info[entry][14:8],
                    value
                    ));
      end
      3: begin
        fence_record(entry, value);
        if (log_info_valid[entry] && log_addr_valid[entry] && log_info[entry][31]
            && log_info[entry][4:0] == VH_EV_UNCONTAINED)
          check_uncontained_record(log_info[entry], log_addr[entry], value);
        if (log_info_valid[entry] && log_addr_valid[entry] && log_info[entry][31]
            && log_info[entry][4:0] == VH_EV_GRANT_RECLAIM)
          expect_eq(log_addr[entry] == 0 && reclaim_possible(
                    int'(log_info[entry][14:8]) * 4 + int'(value[15:14])), $sformatf(
                    "GRANT_RECLAIM record for node %0d class %0d address %h, which had no grant to reclaim",
                    log_info[entry][14:8],
                    value[15:14],
                    log_addr[entry]
                    ));
        if (log_info_valid[entry] && log_addr_valid[entry] && log_info[entry][31]
            && log_info[entry][4:0] == VH_EV_BI_TIMEOUT)
          expect_eq(log_info[entry][14:8] == 0 && bi_record_possible(log_addr[entry], value[2:0]),
                    $sformatf(
                    "BI_TIMEOUT record for address %h info %h node %0d, which no back-invalidation could have had",
                    log_addr[entry],
                    value[15:0],
                    log_info[entry][14:8]
                    ));
        if (!log_info_valid[entry] || !log_addr_valid[entry] || !log_info[entry][31]
            || log_info[entry][4:0] != VH_EV_TRK_TIMEOUT)
          return;
        named = 0;
        found = 0;
        foreach (timeouts[i])
        if (timeouts[i].htid_valid && timeout_matches(
                timeouts[i], log_addr[entry], log_info[entry][14:8]
            )) begin
          named = 1;
          if (timeouts[i].htid[5:0] == value[5:0]) found = 1;
        end
        if (named)
          expect_eq(
              found, $sformatf(
              "TRK_TIMEOUT record for address %h names tracker %0d", log_addr[entry], value[5:0]));
      end
      default: ;
    endcase
  endfunction

  function automatic void take_apb();
    int entry;
    int counted;
    fence_apb();
    if (apb_pwrite) begin
      if (apb_paddr == VH_REG_QOS_SHARE || apb_paddr == VH_REG_QOS_AGING) order_settings();
      if (apb_paddr == VH_REG_TRK_TIMEOUT) begin
        if (apb_pstrb[0]) tick_div[7:0] = apb_pwdata[7:0];
        if (apb_pstrb[1]) tick_div[15:8] = apb_pwdata[15:8];
        if (apb_pstrb[2]) limit[3:0] = apb_pwdata[19:16];
        set_step();
        bi_settings();
        timeout_settings_written();
      end
      if (apb_paddr == VH_REG_BI_TIMEOUT) begin
        if (apb_pstrb[0]) bi_limit[3:0] = apb_pwdata[3:0];
        if (bi_limit < 3) bi_limit = 3;
        set_step();
        bi_settings();
        timeout_settings_written();
      end
      if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_TRK_TIMEOUT)) timeout_times.delete();
      if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_BI_TIMEOUT)) bi_cleared_at = now;
      if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_UNCONTAINED)) begin
        uncontained_cleared_at  = now;
        array_uncontained_sure  = 0;
        array_uncontained_maybe = 0;
      end
      if (apb_paddr == VH_REG_GRANT_RECLAIM) begin
        if (apb_pstrb[0]) reclaim_cycles[7:0] = apb_pwdata[7:0];
        if (apb_pstrb[1]) reclaim_cycles[15:8] = apb_pwdata[15:8];
        if (reclaim_cycles < 32'h100) reclaim_cycles = 32'h100;
      end
      if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_GRANT_RECLAIM)) begin
        reclaims_sure  = 0;
        reclaims_maybe = 0;
        reclaim_times.delete();
      end
      if (apb_paddr == VH_REG_RAS_LOG_CTRL && apb_pstrb[3] && apb_pwdata[31])
        for (int e = 0; e < 9; e++) log_info_valid[e] = 0;
      return;
    end
    if (apb_pslverr) return;

    // The count of timeouts the monitor is sure of, once the event has had time to count
    if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_TRK_TIMEOUT)) begin
      counted = 0;
      foreach (timeout_times[i]) if (timeout_times[i] + 8 < now) counted++;
      expect_eq(apb_prdata >= 32'(counted), $sformatf(
                "ERR_CNT[TRK_TIMEOUT] reads %0d, but %0d tracker timeouts must have fired",
                apb_prdata,
                counted
                ));
    end
    if (apb_paddr >= VH_REG_RAS_LOG_BASE && apb_paddr < VH_REG_RAS_LOG_BASE + 12'h80) begin
      entry = int'(apb_paddr - VH_REG_RAS_LOG_BASE) / 16;
      check_log_word(entry, int'(apb_paddr[3:2]), apb_prdata);
    end
    if (apb_paddr >= VH_REG_RAS_FIRST_INFO && apb_paddr <= VH_REG_RAS_FIRST_SYN)
      check_log_word(8, int'(apb_paddr - VH_REG_RAS_FIRST_INFO) / 4, apb_prdata);
    if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_GRANT_RECLAIM))
      check_reclaim_count(apb_prdata);
    if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_BI_TIMEOUT)) check_bi_count(apb_prdata);
    if (apb_paddr == 12'(VH_REG_ERR_CNT_BASE + 4 * VH_EV_UNCONTAINED))
      check_uncontained_count(apb_prdata);
  endfunction

  // Field helpers

  function automatic bit is_core(logic [6:0] node);
    return node < VH_CORE_N;
  endfunction

  function automatic bit is_io(logic [6:0] node);
    return node >= VH_IO_BASE && node < VH_RQ_N;
  endfunction

  function automatic line_rec_t new_line();
    line_rec_t rec;
    rec.listed = '0;
    rec.kept = '0;
    rec.loose = '0;
    rec.owner = -1;
    rec.value_known = 0;
    rec.value = '0;
    rec.psn = '0;
    rec.active = 0;
    rec.active_htid = '0;
    rec.active_serial = 0;
    return rec;
  endfunction

  function automatic void touch(line_t line);
    if (!lines.exists(line)) lines[line] = new_line();
  endfunction

  // A newer value also takes over from a failed write that a restore would put back
  function automatic void set_value(line_t line, logic [511:0] value, logic [7:0] psn);
    touch(line);
    if (restore_poison.exists(line)) restore_poison.delete(line);
    history[line].push_back(value);
    if (history[line].size() > 6) void'(history[line].pop_front());
    lines[line].value = value;
    lines[line].psn = psn;
    lines[line].value_known = 1;
  endfunction

  function automatic bit line_request(logic [4:0] opc);
    return opc inside {VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE, VH_REQ_UPGRADE, VH_REQ_WB_DIRTY,
                       VH_REQ_WB_CLEAN, VH_REQ_EVICT, VH_REQ_CLEAN_SHARED,
                       VH_REQ_MAKE_INVALID, VH_REQ_EXCL_LOAD, VH_REQ_EXCL_STORE,
                       VH_REQ_PREFETCH, VH_REQ_WR_NOSNP_FULL};
  endfunction

  function automatic bit is_atomic(logic [4:0] opc);
    return opc >= VH_REQ_ATOM_ADD && opc <= VH_REQ_ATOM_UMAX;
  endfunction

  function automatic bit known_opcode(logic [4:0] opc);
    return opc <= VH_REQ_PREFETCH || is_atomic(opc);
  endfunction

  function automatic bit io_allowed(logic [4:0] opc);
    return opc inside {VH_REQ_RD_NOSNP, VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL,
                       VH_REQ_CLEAN_SHARED, VH_REQ_MAKE_INVALID} || is_atomic(opc);
  endfunction

  function automatic bit core_allowed(logic [4:0] opc);
    return !(opc inside {VH_REQ_RD_NOSNP, VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL});
  endfunction

  function automatic bit size_ok(logic [4:0] opc, logic [2:0] size, logic [47:0] addr);
    logic [47:0] mask;
    mask = (48'd1 << size) - 48'd1;
    if (line_request(opc)) return size == VH_SIZE_LINE && addr[5:0] == 6'd0;
    if (opc == VH_REQ_RD_NOSNP || opc == VH_REQ_WR_NOSNP_PTL)
      return size <= VH_SIZE_LINE && (addr & mask) == 48'd0;
    if (is_atomic(opc)) return (size == 3'd2 || size == 3'd3) && (addr & mask) == 48'd0;
    return 1;
  endfunction

  function automatic bit in_slice(logic [47:0] addr);
    return (addr[10:6] ^ vh_fold_sla(addr[47:11])) == strap_slice_idx;
  endfunction

  function automatic kind_e kind_of(logic [4:0] opc);
    case (opc)
      VH_REQ_RD_SHARED, VH_REQ_EXCL_LOAD, VH_REQ_PREFETCH: return K_READ;
      VH_REQ_RD_UNIQUE: return K_READ_UNIQUE;
      VH_REQ_UPGRADE: return K_UPGRADE;
      VH_REQ_WB_DIRTY, VH_REQ_WB_CLEAN: return K_WRITEBACK;
      VH_REQ_EVICT: return K_EVICT;
      VH_REQ_CLEAN_SHARED: return K_CLEAN_SHARED;
      VH_REQ_MAKE_INVALID: return K_MAKE_INVALID;
      VH_REQ_RD_NOSNP: return K_READ_NOSNP;
      VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL: return K_WRITE_NOSNP;
      VH_REQ_EXCL_STORE: return K_EXCL_STORE;
      default: return K_ATOMIC;
    endcase
  endfunction

  // An I/O write whose data has gone out is over for its requester, which may reuse the
  // txnid, while the write itself still waits for its turn on the line
  function automatic bit requester_done(int i);
    return reqs[i].kind == K_WRITE_NOSNP && reqs[i].dbid_sent
        && reqs[i].wr_beats == reqs[i].wr_needed;
  endfunction

  function automatic int find_req(logic [6:0] src, logic [7:0] txnid);
    foreach (reqs[i])
    if (!reqs[i].closed && !requester_done(i) && reqs[i].src == src && reqs[i].txnid == txnid)
      return i;
    return -1;
  endfunction

  // The newest holder of an HTID is the live one, because the slice reuses an HTID only
  // after its tracker frees, and an older request still open here was closed by a timeout
  function automatic int find_req_htid(logic [6:0] src, logic [8:0] htid);
    int found = -1;
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].src == src && reqs[i].htid_valid && reqs[i].htid == htid)
      found = i;
    return found;
  endfunction

  function automatic int find_line_htid(line_t line, logic [8:0] htid);
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].kind != K_MALFORMED && reqs[i].line == line
        && reqs[i].htid_valid && reqs[i].htid == htid)
      return i;
    return -1;
  endfunction

  function automatic int find_snoop(logic [6:0] tgt, logic [8:0] htid);
    foreach (snoops[i]) if (snoops[i].tgt == tgt && snoops[i].htid == htid) return i;
    return -1;
  endfunction

  // Atomic ALU on one operand width
  function automatic logic [63:0] atomic_result(logic [4:0] opc, logic [2:0] size, logic [63:0] old,
                                                logic [63:0] operand, logic [63:0] compare);
    logic [63:0] mask;
    logic [63:0] a;
    logic [63:0] b;
    logic signed [63:0] sa;
    logic signed [63:0] sb;
    mask = (size == 3'd3) ? '1 : 64'h0000_0000_ffff_ffff;
    a = old & mask;
    b = operand & mask;
    sa = (size == 3'd3) ? a : {{32{a[31]}}, a[31:0]};
    sb = (size == 3'd3) ? b : {{32{b[31]}}, b[31:0]};
    case (opc)
      VH_REQ_ATOM_ADD: return (a + b) & mask;
      VH_REQ_ATOM_SWAP: return b;
      VH_REQ_ATOM_CAS: return (a == (compare & mask)) ? b : a;
      VH_REQ_ATOM_SMIN: return (sa < sb) ? a : b;
      VH_REQ_ATOM_SMAX: return (sa > sb) ? a : b;
      VH_REQ_ATOM_UMIN: return (a < b) ? a : b;
      default: return (a > b) ? a : b;
    endcase
  endfunction

  // Completion order: an accepted request must not be overtaken on its line

  function automatic void first_response(int idx);
    line_t line;
    line = reqs[idx].line;
    if (reqs[idx].responded) return;
    reqs[idx].responded = 1;
    if (reqs[idx].overtaken)
      fail($sformatf(
           "request src %0d txnid %0d was overtaken by a later one on line %h",
           reqs[idx].src,
           reqs[idx].txnid,
           line
           ));
    else pass();
    foreach (reqs[i])
    if (i != idx && !reqs[i].closed && reqs[i].line == line && reqs[i].kind != K_MALFORMED
          && reqs[i].serial < reqs[idx].serial
          && !reqs[i].retried && !reqs[i].responded)
      reqs[i].overtaken = 1;
  endfunction

  function automatic void close_req(int idx);
    line_t line;
    line = reqs[idx].line;
    reqs[idx].closed = 1;
    // A read forwarded by a snoopee closes at its CompAck, but its tracker still waits for the
    // SnpData promised home, so that wait can time out later
    if (reqs[idx].kind != K_MALFORMED && (now - reqs[idx].t_arrive >= timeout_earliest(
            reqs[idx].t_arrive
        ) || snoops_due(
            idx
        )))
      long_lived.push_back('{reqs[idx].addr, reqs[idx].src, reqs[idx].htid, reqs[idx].htid_valid});
    if (lines.exists(
            line
        ) && lines[line].active && lines[line].active_serial == reqs[idx].serial) begin
      lines[line].active = 0;
      lines[line].kept   = '0;
    end
  endfunction

  // I/O write taking effect
  // The write is invisible at the ports when it lands in the LLC, so it is applied when the
  // next transaction on the line shows up or when memory receives the written line.
  function automatic void settle_write(int idx);
    line_t line;
    logic [511:0] data;
    logic [63:0] be;
    logic [7:0] psn;
    logic [511:0] merged;
    logic [7:0] merged_psn;
    line = reqs[idx].line;
    touch(line);

    // The write may land once its timeout has closed a snoop job that never ended
    if (waits(idx) && can_close(idx)) time_out(idx);

    // Missing beats are written poisoned, as after a tracker timeout
    data = reqs[idx].wr_data;
    be   = reqs[idx].wr_be;
    psn  = reqs[idx].wr_psn;
    for (int b = 0; b < 2; b++)
    if (!reqs[idx].wr_got[b]) begin
      data[b*256+:256] = '0;
      be[b*32+:32] = '1;
      psn[b*4+:4] = 4'hf;
    end

    foreach (snoops[i])
    if (snoops[i].line == line && snoops[i].htid == reqs[idx].htid
          && (!snoops[i].answered || snoops[i].data_due))
      fail($sformatf(
           "I/O write on line %h took effect before its snoop to core %0d was answered",
           line,
           snoops[i].tgt
           ));
    expect_eq((lines[line].listed & ~lines[line].kept & ~lines[line].loose) == '0, $sformatf(
              "I/O write to line %h while cores %h may still hold it",
              line,
              lines[line].listed & ~lines[line].kept & ~lines[line].loose
              ));
    // The fenced pass of a fenced agent's write drops its data and writes no SF, and it may
    // put an owner's line into the LLC poisoned
    if (fenced_now(reqs[idx].src)) begin
      lines[line].value_known = 0;
      close_req(idx);
      return;
    end
    // An owner whose snoop was dropped may have held the only current copy, so every chunk
    // that the write does not cover is poisoned
    if (lines[line].owner >= 0 && lines[line].kept[lines[line].owner]) begin
      for (int c = 0; c < 8; c++) if (be[c*8+:8] != 8'hff) psn[c] = 1'b1;
      be = '1;
    end
    // A core whose late answer may have been a stray may still be listed
    lines[line].listed = lines[line].kept | lines[line].loose;
    lines[line].owner  = -1;

    if (reqs[idx].opc == VH_REQ_WR_NOSNP_FULL || be == '1) begin
      set_value(line, data, psn);
    end else if (lines[line].value_known || reqs[idx].fill_lost) begin
      // A fill closed by the timeout reads as zero with every chunk poisoned
      merged = reqs[idx].fill_lost ? '0 : lines[line].value;
      merged_psn = reqs[idx].fill_lost ? '1 : lines[line].psn;
      for (int b = 0; b < 64; b++) if (be[b]) merged[b*8+:8] = data[b*8+:8];
      for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) merged_psn[c] = psn[c];
      set_value(line, merged, merged_psn);
    end
    close_req(idx);
  endfunction

  // A writeback closed by the timeout writes its missing chunks poisoned. A stale one writes
  // nothing, because the line has moved on to a newer copy. A WriteBackClean writes nothing
  // on an LLC hit or beside another owner, which the ports do not tell apart from a miss, so
  // its line may read as before or poisoned.
  function automatic void close_writeback(int idx);
    logic [511:0] data;
    logic [7:0] psn;
    wb_key_t key;
    key = {reqs[idx].src, reqs[idx].line};
    if (wb_stale.exists(key) || reqs[idx].opc == VH_REQ_WB_CLEAN) begin
      wb_stale.delete(key);
      close_req(idx);
      return;
    end
    data = reqs[idx].wr_data;
    psn  = reqs[idx].wr_psn;
    for (int b = 0; b < 2; b++)
    if (!reqs[idx].wr_got[b]) begin
      data[b*256+:256] = '0;
      psn[b*4+:4] = 4'hf;
    end
    set_value(reqs[idx].line, data, psn);
    close_req(idx);
  endfunction

  // Every accepted I/O write ahead of a transaction in line order has taken effect
  function automatic void settle_line(line_t line, int unsigned serial);
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].kind == K_WRITE_NOSNP && reqs[i].dbid_sent
          && reqs[i].line == line && reqs[i].serial < serial)
      settle_write(i);
  endfunction

  // A non-forwarding snoop was given to the oldest request that calls for it, but the slice
  // may have served a later one while the older still waited for its RetryAck to leave
  function automatic bit misnamed(line_t line, logic [8:0] htid, int idx);
    if (lines[line].active_htid != htid) return 0;
    foreach (reqs[i])
    if (i != idx && reqs[i].serial == lines[line].active_serial && !reqs[i].closed
          && !reqs[i].responded && reqs[i].htid_valid && reqs[i].htid == htid) begin
      reqs[i].htid_valid = 0;
      return 1;
    end
    return 0;
  endfunction

  // An atomic hands the line to the atomic behind it once its final pass has left P3, before
  // its CompData, so the follower's snoops may reach cores first
  function automatic bit atomic_hand_over(line_t line, int idx);
    if (!lines[line].active || lines[line].active_serial == reqs[idx].serial) return 0;
    if (reqs[idx].kind != K_ATOMIC) return 0;
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].line == line && reqs[i].serial == lines[line].active_serial
          && reqs[i].kind == K_ATOMIC && reqs[i].started && reqs[i].serial < reqs[idx].serial
          && !reqs[i].handed_over) begin
      reqs[i].handed_over = 1;
      note($sformatf("%s hands the line to %s", describe(i), describe(idx)));
      return 1;
    end
    return 0;
  endfunction

  function automatic void start_on_line(int idx, logic [8:0] htid);
    line_t line;
    line = reqs[idx].line;
    touch(line);
    if (reqs[idx].htid_valid && reqs[idx].htid != htid
        && reqs[idx].kind inside {K_READ, K_READ_UNIQUE, K_UPGRADE, K_EXCL_STORE})
      fail($sformatf(
           "completion to src %0d txnid %0d carries HTID %h, its snoops carried %h",
           reqs[idx].src,
           reqs[idx].txnid,
           htid,
           reqs[idx].htid
           ));
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].line == line && reqs[i].serial < reqs[idx].serial
          && reqs[i].mem_reads > 0 && (!can_close(
            i
        ) || merged_in_llc(
            i
        )))
      move_reads(i);
    expire_ahead(line, reqs[idx].serial, describe(idx));
    settle_line(line, reqs[idx].serial);
    // An atomic that handed the line on sends its CompData behind the follower's snoops
    if (reqs[idx].handed_over) begin
      pass();
      return;
    end
    // A snoop seen first leaves the transaction unnamed until its completion shows the HTID
    if (atomic_hand_over(line, idx)) pass();
    else if (lines[line].active && lines[line].active_serial != reqs[idx].serial
        && !(lines[line].active_serial == 0 && lines[line].active_htid == htid)
        && !misnamed(
            line, htid, idx
        ))
      fail($sformatf(
           "line %h served for src %0d before the previous request finished", line, reqs[idx].src));
    else pass();
    lines[line].active = 1;
    lines[line].active_htid = htid;
    lines[line].active_serial = reqs[idx].serial;
    reqs[idx].started = 1;
  endfunction

  function automatic void retire_if_done(int idx);
    if (reqs[idx].closed || !reqs[idx].responded) return;
    if (reqs[idx].kind == K_WRITE_NOSNP) return;
    if (reqs[idx].data_beats != reqs[idx].data_needed) return;
    if (reqs[idx].need_ack && !reqs[idx].acked) return;
    if (reqs[idx].kind != K_ATOMIC && reqs[idx].need_wrdata
        && reqs[idx].wr_beats != reqs[idx].wr_needed)
      return;
    close_req(idx);
  endfunction

  // Closed requests leave the queue once per cycle, so no index is held across a delete
  function automatic void sweep();
    for (int i = reqs.size() - 1; i >= 0; i--) if (reqs[i].closed) reqs.delete(i);
  endfunction

  // Requests arriving

  function automatic void take_request(logic [80:0] flit);
    req_t req;
    int   key;
    req.serial = serial_next;
    serial_next++;
    req.opc = flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W];
    req.src = flit[VH_REQ_SRC_LSB+:VH_NODE_W];
    req.txnid = flit[VH_REQ_TXN_LSB+:VH_TXN_W];
    req.qos = flit[VH_REQ_QOS_LSB+:VH_QOS_W];
    req.size = flit[VH_REQ_SIZE_LSB+:VH_REQ_SIZE_W];
    req.addr = flit[VH_REQ_ADDR_LSB+:VH_PA_W];
    req.line = req.addr[47:6];
    req.retried = 0;
    req.closed = 0;
    req.started = 0;
    req.handed_over = 0;
    req.credited = 0;
    req.had_grant = 0;
    req.late_claim = 0;
    req.grant_waiter = 0;
    req.taken_left = -1;
    req.near_claim = 0;
    req.dbid_sent = 0;
    req.overtaken = 0;
    req.responded = 0;
    req.data_beats = 0;
    req.data_needed = 0;
    req.need_ack = 0;
    req.acked = 0;
    req.need_wrdata = 0;
    req.wr_beats = 0;
    req.wr_needed = 0;
    req.wr_got = '0;
    req.htid = '0;
    req.htid_valid = 0;
    req.granted = VH_ST_I;
    req.wr_data = '0;
    req.wr_be = '0;
    req.wr_psn = '0;
    req.rsp_data = '0;
    req.rsp_psn = '0;
    req.fwd_opc = '0;
    req.t_arrive = now;
    req.starved_arrive = starved;
    req.ahead = 0;
    req.step = arrival_step(req.line);
    req.fence_limit = fence_owing_limit;
    req.final_sent = 0;
    req.late = 0;
    req.t_lo = now;
    req.t_hi = now;
    req.mem_reads = 0;
    req.mem_read_seen = 0;
    req.fwd_done = 0;
    req.wr_closed = 0;
    req.data_lost = 0;
    req.fill_lost = 0;
    req.beats_sent = '0;
    req.beats_taken = '0;
    req.lost_beats = '0;
    req.data_home = 0;
    req.final_at = 0;
    req.dbid_at = 0;
    req.older_fire = -1;
    req.raised_at = 0;
    req.due_credit = -1;
    req.home_at = 0;
    req.home_b_at = -1;
    req.home_b_closed = 0;
    req.left_owner = -1;
    req.recalled = 0;
    req.owner_raced = 0;

    note($sformatf(
         "REQ opc %0h src %0d txnid %0d addr %h credited %0d",
         req.opc,
         req.src,
         req.txnid,
         req.addr,
         flit[VH_REQ_CRD_BIT]
         ));

    // A source outside the requesters is dropped with no answer
    if (req.src >= VH_RQ_N) return;

    if (!known_opcode(
            req.opc
        ) || !size_ok(
            req.opc, req.size, req.addr
        ) || !in_slice(
            req.addr
        ) || (is_core(
            req.src
        ) && !core_allowed(
            req.opc
        )) || (is_io(
            req.src
        ) && !io_allowed(
            req.opc
        ))) begin
      req.kind = K_MALFORMED;
    end else begin
      req.kind = kind_of(req.opc);
    end
    if (fence_refuses(req.src)) req.kind = K_MALFORMED;
    if (req.kind inside {K_WRITEBACK, K_EVICT}) wb_arrival(int'(req.src), req.line);

    // A credited resend without a live grant is legal, and the slice treats it as new
    if (flit[VH_REQ_CRD_BIT] && req.kind != K_MALFORMED) begin
      key = int'(req.src) * 4 + int'(req.qos);
      if (live_grants.exists(key) && live_grants[key] > 0) live_grants[key]--;
      req.credited  = 1;
      req.had_grant = grant_sure(key);
      if (!grant_left.exists(key) || grant_left[key].size() == 0) req.grant_waiter = 1;
      else req.near_claim = use_grant(key);
    end

    if (find_req(req.src, req.txnid) >= 0)
      fail($sformatf("txnid %0d of node %0d reused while outstanding", req.txnid, req.src));
    if (uc_grants.exists(req.line)) uc_grants.delete(req.line);

    // Place in the line's chain, as far as the ports tell: every earlier request to the line
    // still open, less those retried later
    if (req.kind != K_MALFORMED)
      foreach (reqs[i])
      if (!reqs[i].closed && reqs[i].kind != K_MALFORMED && reqs[i].line == req.line) req.ahead++;
    reqs.push_back(req);
  endfunction

  // Responses leaving on RSP

  function automatic void take_rsp_out(logic [45:0] flit);
    logic [3:0] opc;
    logic [6:0] tgt;
    logic [7:0] txnid;
    logic [8:0] htid;
    logic [2:0] resp;
    logic [1:0] err;
    logic [1:0] qos;
    int idx;
    int key;
    opc   = flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
    tgt   = flit[VH_RSP_TGT_LSB+:VH_NODE_W];
    txnid = flit[VH_RSP_TXN_LSB+:VH_TXN_W];
    htid  = flit[VH_RSP_HTID_LSB+:VH_HTID_W];
    resp  = flit[VH_RSP_RESP_LSB+:3];
    err   = flit[VH_RSP_ERR_LSB+:2];
    qos   = flit[VH_RSP_QOS_LSB+:VH_QOS_W];
    note($sformatf(
         "RSP out opc %0d tgt %0d txnid %0d htid %h resp %0d err %0d",
         opc,
         tgt,
         txnid,
         htid,
         resp,
         err
         ));
    expect_eq(flit[VH_RSP_SRC_LSB+:VH_NODE_W] == strap_node_id, "RSP src is not this slice");
    fence_rsp_out(flit);
    if (opc inside {VH_RSP_COMP, VH_RSP_COMP_DBID, VH_RSP_DBID} && !(htid == 0 && err == VH_ERR_DERR))
      tracker_owed_check(htid, $sformatf("RSP opcode %0d", opc));

    if (opc == VH_RSP_PCRD_GRANT) begin
      key = int'(tgt) * 4 + int'(qos);
      if (!pending_grants.exists(key) || pending_grants[key] == 0)
        fail($sformatf("PCrdGrant to node %0d class %0d with no retried request", tgt, qos));
      else begin
        pending_grants[key]--;
        live_grants[key] = live_grants.exists(key) ? live_grants[key] + 1 : 1;
        offer_grant(key, now);
        order_grant(int'(tgt), int'(qos));
        pass();
      end
      return;
    end

    idx = find_req(tgt, txnid);
    if (idx < 0) begin
      fail($sformatf("RSP opcode %0d to node %0d txnid %0d matches no request", opc, tgt, txnid));
      return;
    end

    if (opc == VH_RSP_RETRY_ACK || opc == VH_RSP_DECLINED) begin
      if (reqs[idx].kind == K_MALFORMED || reqs[idx].responded)
        fail($sformatf(
             "%s to a request that may not get one",
             opc == VH_RSP_RETRY_ACK ? "RetryAck" : "Declined"
             ));
      else if (opc == VH_RSP_DECLINED && reqs[idx].opc != VH_REQ_PREFETCH)
        fail("Declined to a request other than PrefetchRead");
      else if (opc == VH_RSP_RETRY_ACK && qos != reqs[idx].qos)
        fail("RetryAck carries a class other than the request's");
      else if (reqs[idx].had_grant)
        fail($sformatf(
             "%s to the credited resend of %s, which arrived with a live grant",
             opc == VH_RSP_RETRY_ACK ? "RetryAck" : "Declined",
             describe(
                 idx
             )
             ));
      else begin
        pass();
        if (opc == VH_RSP_RETRY_ACK) begin
          key = int'(tgt) * 4 + int'(qos);
          pending_grants[key] = pending_grants.exists(key) ? pending_grants[key] + 1 : 1;
          order_retry(int'(tgt), int'(qos));
        end
      end
      // The request was not accepted, so it no longer counts for line order, and a snoop
      // or memory read given to it belongs to a later request
      reqs[idx].retried = 1;
      waiter_retried(idx);
      near_retried(idx);
      move_reads(idx);
      if (lines.exists(
              reqs[idx].line
          ) && lines[reqs[idx].line].active &&
              lines[reqs[idx].line].active_serial == reqs[idx].serial)
        lines[reqs[idx].line].active = 0;
      foreach (reqs[i])
      if (reqs[i].line == reqs[idx].line && reqs[i].serial > reqs[idx].serial && reqs[i].ahead > 0)
        reqs[i].ahead--;
      reqs.delete(idx);
      return;
    end

    // Error completion of a malformed request
    fence_error_end(idx, htid, err);
    if (reqs[idx].kind == K_MALFORMED) begin
      expect_eq(
          opc == VH_RSP_COMP && err == VH_ERR_DERR && resp == VH_ST_I && htid == 9'd0
                && !(reqs[idx].opc inside {VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE,
                     VH_REQ_RD_NOSNP, VH_REQ_EXCL_LOAD, VH_REQ_PREFETCH}
                     && known_opcode(
          reqs[idx].opc)) && !is_atomic(reqs[idx].opc),
          "malformed request answered other than by the specification's Comp DERR");
      reqs.delete(idx);
      return;
    end

    expect_eq(!htid[VH_HTID_BI_BIT], "completion carries a back-invalidation HTID");

    // I/O writes and atomics get their DBID as soon as a tracker is allocated, so it says
    // nothing about their place on the line
    if (reqs[idx].kind inside {K_WRITE_NOSNP, K_ATOMIC}) begin
      if (reqs[idx].dbid_sent) fail("second DBID response to one request");
      else if (reqs[idx].kind == K_WRITE_NOSNP)
        expect_eq(opc == VH_RSP_COMP_DBID && err == VH_ERR_OK,
                  "I/O write answered other than by CompDBIDResp");
      else
        expect_eq(opc == VH_RSP_DBID && err == VH_ERR_OK, "atomic answered other than by DBIDResp");
      // The CompDBIDResp of an I/O write is its completion, so it may pass earlier requests
      // but no later one may pass it
      if (reqs[idx].kind == K_WRITE_NOSNP) begin
        if (reqs[idx].overtaken)
          fail($sformatf(
               "I/O write src %0d txnid %0d was overtaken by a later one on line %h",
               reqs[idx].src,
               reqs[idx].txnid,
               reqs[idx].line
               ));
        else pass();
        reqs[idx].responded = 1;
      end
      own_message_left(idx);
      reqs[idx].dbid_sent = 1;
      reqs[idx].dbid_at = now;
      reqs[idx].htid = htid;
      reqs[idx].htid_valid = 1;
      reqs[idx].need_wrdata = 1;
      if (reqs[idx].kind == K_WRITE_NOSNP) completed(idx);
      reqs[idx].wr_needed = (reqs[idx].kind == K_ATOMIC) ? 2'd1 : 2'd2;
      if (reqs[idx].kind == K_ATOMIC) reqs[idx].data_needed = 1;
      return;
    end

    // Earlier requests on the line take effect before this one changes the directory
    starts_wait(idx);
    start_on_line(idx, htid);
    case (reqs[idx].kind)
      K_UPGRADE, K_EXCL_STORE: begin
        if (opc != VH_RSP_COMP) fail("Upgrade or ExclStore answered with the wrong RSP opcode");
        else if (reqs[idx].kind == K_EXCL_STORE && err == VH_ERR_EXFAIL) pass();
        else if (!(resp inside {VH_ST_UC, VH_ST_UD}))
          fail($sformatf("Upgrade Comp grants state %0d", resp));
        else if (reqs[idx].kind == K_EXCL_STORE && err != VH_ERR_EXOK)
          fail("successful ExclStore Comp without EXOK");
        else if (reqs[idx].kind == K_UPGRADE && err != VH_ERR_OK)
          fail("Upgrade Comp with an error");
        else begin
          pass();
          if (waits(idx) && snoops_due(idx) && can_close(idx)) time_out(idx);
          check_owner_dirty(idx, resp);
          grant_unique(idx);
        end
        reqs[idx].need_ack = 1;
      end
      K_WRITEBACK: begin
        expect_eq(opc == VH_RSP_COMP_DBID && err == VH_ERR_OK,
                  "writeback answered other than by CompDBIDResp");
        own_message_left(idx);
        reqs[idx].need_wrdata = 1;
        reqs[idx].wr_needed   = 2;
        reqs[idx].dbid_at     = now;
        drop_listing(reqs[idx].line, reqs[idx].src);
      end
      K_EVICT, K_CLEAN_SHARED, K_MAKE_INVALID: begin
        if (reqs[idx].kind == K_CLEAN_SHARED) check_clean_shared(idx, opc, err);
        else expect_eq(opc == VH_RSP_COMP && err == VH_ERR_OK, "Comp expected");
        if (reqs[idx].kind == K_EVICT) begin
          // An Evict leaves a clean copy behind, so the last value is still current
          touch(reqs[idx].line);
          wb_stale.delete({reqs[idx].src, reqs[idx].line});
          if (lines[reqs[idx].line].owner == int'(reqs[idx].src) && history.exists(
                  reqs[idx].line
              ) && history[reqs[idx].line].size() != 0)
            lines[reqs[idx].line].value_known = 1;
          drop_listing(reqs[idx].line, reqs[idx].src);
        end
        if (reqs[idx].kind == K_MAKE_INVALID) begin
          touch(reqs[idx].line);
          expect_eq(lines[reqs[idx].line].listed == '0,
                    "MakeInvalid completed while a core may hold the line");
          lines[reqs[idx].line].value_known = 0;
          drop_failed(reqs[idx].line);
        end
      end
      default: fail($sformatf("RSP opcode %0d to a request that expects data", opc));
    endcase

    reqs[idx].htid = htid;
    reqs[idx].htid_valid = 1;
    first_response(idx);
    if (reqs[idx].kind inside {K_UPGRADE, K_EXCL_STORE}) own_message_left(idx);
    completed(idx);
    retire_if_done(idx);
  endfunction

  // A line that the slice may lose without a snoop, by an injected error, is forgotten here
  // when the test says so
  function automatic void forget_holders(line_t line);
    touch(line);
    lines[line].listed = '0;
    lines[line].kept   = '0;
    lines[line].loose  = '0;
    lines[line].owner  = -1;
  endfunction

  function automatic void drop_listing(line_t line, logic [6:0] node);
    touch(line);
    if (node < VH_CORE_N) lines[line].listed[node[4:0]] = 1'b0;
    if (lines[line].owner == int'(node)) lines[line].owner = -1;
  endfunction

  // A core granted the line again is listed for sure
  function automatic void relisted(line_t line, logic [6:0] node);
    lines[line].listed[node[4:0]] = 1'b1;
    lines[line].loose[node[4:0]]  = 1'b0;
  endfunction

  // Unique grant: every other copy must already have been removed
  function automatic void grant_unique(int idx);
    line_t line;
    logic [31:0] others;
    line = reqs[idx].line;
    touch(line);
    others = lines[line].listed & ~lines[line].kept & ~lines[line].loose;
    if (reqs[idx].src < VH_CORE_N) others[reqs[idx].src[4:0]] = 1'b0;

    // A timeout ends the job with its snoops still in egress unseen, and their cores stay
    // listed
    if (others != '0 && (ended_by_timeout(idx) || can_close(idx))) begin
      lines[line].kept = lines[line].kept | others;
      others = '0;
    end
    if (others != '0)
      fail($sformatf("unique grant on line %h while cores %h may still hold it", line, others));
    else pass();
    // A core whose late answer may have been a stray may still be listed
    lines[line].listed = lines[line].kept | lines[line].loose;
    if (reqs[idx].src < VH_CORE_N) relisted(line, reqs[idx].src);
    lines[line].owner = int'(reqs[idx].src);
  endfunction

  // A core made owner while a write of the line is in the write queue gets it dirty, unless
  // its data came from memory. No write of the line can enter the queue between the grant's
  // directory pass and the grant, because the line is the requester's tracker's then, so
  // every write of the line seen on AW and not yet answered OK counts. A write that failed
  // counts until a later write of the line is answered OK, because until then the line keeps
  // one dirty copy, in the queue, the LLC or a core.
  //
  // A write can also sit in the queue unseen, its AW held up behind others. After a UC grant
  // that no memory read served, a write of the line enters the queue only through a later
  // request to the line or a back-invalidation, so an AW that comes before either was queued
  // ahead of the grant.
  function automatic void check_owner_dirty(int idx, logic [2:0] resp);
    if (resp != VH_ST_UC || reqs[idx].mem_read_seen) return;
    foreach (queued[i])
    if (queued[i].line == reqs[idx].line) begin
      fail($sformatf(
           "%s granted UC while a write of its line is in the write queue (AW from cycle %0d%s)",
           describe(
               idx
           ),
           queued[i].since,
           queued[i].failed ? ", B error" : ""
           ));
      return;
    end
    pass();
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].line == reqs[idx].line && reqs[i].serial > reqs[idx].serial)
      return;
    uc_grants[reqs[idx].line] = '{now, describe(idx)};
  endfunction

  function automatic void take_awvalid();
    foreach (queued[i]) if (!queued[i].failed && queued[i].id == axi_awid) return;
    if (uc_grants.exists(axi_awaddr[47:6])) begin
      fail($sformatf(
           "%s was granted UC in cycle %0d while a write of its line was in the write queue (AW now)",
           uc_grants[axi_awaddr[47:6]].what,
           uc_grants[axi_awaddr[47:6]].at
           ));
      uc_grants.delete(axi_awaddr[47:6]);
    end
    queued.push_back('{axi_awaddr[47:6], axi_awid, now, 1'b0, 0});
  endfunction

  function automatic void queue_answered(logic [5:0] id, bit error);
    queued_t done;
    int found = -1;
    foreach (queued[i]) if (!queued[i].failed && queued[i].id == id) found = i;
    if (found < 0) return;
    if (error) begin
      queued[found].failed = 1;
      queued[found].failed_at = now;
      return;
    end
    done = queued[found];
    queued.delete(found);
    for (int i = queued.size() - 1; i >= 0; i--)
    if (queued[i].failed && queued[i].line == done.line && queued[i].failed_at <= done.since)
      queued.delete(i);
  endfunction

  // MakeInvalid drops every copy without writing, so no dirty copy of a failed write is left
  function automatic void drop_failed(line_t line);
    for (int i = queued.size() - 1; i >= 0; i--)
    if (queued[i].failed && queued[i].line == line) queued.delete(i);
  endfunction

  // CleanShared
  // The owner's data that comes home is written to memory, and the request waits for the B.
  // The first B of the line after the data came is that write's, because the slice holds a
  // later write of the line until then.

  function automatic bit home_write_open(int idx);
    return reqs[idx].kind == K_CLEAN_SHARED && reqs[idx].data_home && reqs[idx].home_b_at < 0;
  endfunction

  function automatic bit home_write_failed(int idx);
    return reqs[idx].data_home && berr_at.exists(reqs[idx].line) &&
        berr_at[reqs[idx].line] >= reqs[idx].home_at;
  endfunction

  // With no B in, the wait can only have ended by the timeout, which the slice logs
  function automatic void home_wait_closed(int idx);
    timeout_t rec;
    if (reqs[idx].home_b_closed) return;
    reqs[idx].home_b_closed = 1;
    if (now < first_firing(idx))
      fail($sformatf(
           "%s gave up its memory write %0d cycles after its last answer, before its timeout could fire",
           describe(
               idx
           ),
           now - reqs[idx].t_lo
           ));
    else pass();
    rec.addr = reqs[idx].addr;
    rec.node = reqs[idx].src;
    rec.htid = reqs[idx].htid;
    rec.htid_valid = reqs[idx].htid_valid;
    timeouts.push_back(rec);
    timeout_times.push_back(now);
  endfunction

  // The recall is over and brought no data home. Once the write has failed, the restore
  // finds no owner and puts the line back poisoned. A B still to come decides it then.
  function automatic void recall_ended(int idx);
    line_t line;
    line = reqs[idx].line;
    if (home_write_failed(idx)) poison_restored(line);
    else if (home_write_open(idx)) restore_poison[line] = 1;
  endfunction

  function automatic void poison_restored(line_t line);
    if (restore_poison.exists(line)) restore_poison.delete(line);
    touch(line);
    if (lines[line].value_known && lines[line].owner < 0) set_value(line, lines[line].value, '1);
  endfunction

  // The owner's answer of a CleanShared came once the timeout could have fired. The tracker
  // hears the job and the data a few cycles after the port, so the timeout may still have
  // closed the wait and written the line poisoned, and the Comp may then carry DERR.
  function automatic void owner_raced(int idx);
    if (reqs[idx].kind != K_CLEAN_SHARED) return;
    reqs[idx].owner_raced = 1;
    touch(reqs[idx].line);
    lines[reqs[idx].line].value_known = 0;
  endfunction

  // CleanShared completes DERR when its write failed or the timeout closed the wait for the
  // B, and when the timeout leaves the owner's dirty data unwritten: the owner, the only core
  // it snoops, never answered, or its data never came. A B error on the line while it ran
  // may be a victim write's, so either err is taken then. An owner it left in U and still
  // lists must have been recalled first.
  function automatic void check_clean_shared(int idx, logic [3:0] opc, logic [1:0] err);
    bit lost;
    bit failed;
    bit closed;
    bit late_ok;
    line_t line;
    line = reqs[idx].line;
    lost = reqs[idx].data_lost;
    if (reqs[idx].htid_valid)
      foreach (snoops[i])
      if (snoops[i].line == line && snoops[i].htid == reqs[idx].htid
          && (!snoops[i].answered || snoops[i].data_due))
        lost = 1;
    if (lost && waits(idx)) time_out(idx);
    failed = berr_at.exists(line) && berr_at[line] >= reqs[idx].t_arrive;
    closed = home_write_open(idx);
    if (closed) home_wait_closed(idx);
    late_ok = reqs[idx].owner_raced ||
        (reqs[idx].home_b_at >= 0 && reqs[idx].home_b_at >= first_firing(idx));
    // A dirty LLC line written for the request whose B is still out: the timeout closed the wait
    foreach (writes[i])
    if (writes[i].line == line && writes[i].aw_at >= reqs[idx].t_arrive
        && now >= writes[i].aw_at + timeout_earliest(
            writes[i].aw_at
        ) - 2)
      late_ok = 1;
    if (opc != VH_RSP_COMP) fail("CleanShared answered other than by Comp");
    else if (lost || closed || reqs[idx].recalled)
      expect_eq(err == VH_ERR_DERR, $sformatf(
                "%s completes with err %0d, not DERR, after %s",
                describe(
                    idx
                ),
                err,
                lost ? "the timeout left the owner's data unwritten" :
                closed ? "the timeout closed the wait for its memory write" :
                "recalling the owner"
                ));
    else
      expect_eq(err == VH_ERR_OK || ((failed || late_ok) && err == VH_ERR_DERR), $sformatf(
                "%s completes with err %0d", describe(idx), err));
    if ((closed || home_write_failed(
            idx
        )) && reqs[idx].left_owner >= 0 && lines[line].owner == reqs[idx].left_owner)
      expect_eq(reqs[idx].recalled, $sformatf(
                "%s completes without recalling core %0d, left in U beside a write %s",
                describe(
                    idx
                ),
                reqs[idx].left_owner,
                closed ? "whose wait timed out" : "that failed"
                ));
  endfunction

  // Data leaving on DAT

  function automatic void take_dat_out(logic [333:0] flit);
    logic [6:0] tgt;
    logic [7:0] txnid;
    logic [8:0] htid;
    logic [2:0] resp;
    logic [1:0] err;
    bit beat;
    logic [3:0] psn;
    logic [255:0] data;
    int idx;
    tgt   = flit[VH_DAT_TGT_LSB+:VH_NODE_W];
    txnid = flit[VH_DAT_TXN_LSB+:VH_TXN_W];
    htid  = flit[VH_DAT_HTID_LSB+:VH_HTID_W];
    resp  = flit[VH_DAT_RESP_LSB+:3];
    err   = flit[VH_DAT_ERR_LSB+:2];
    beat  = flit[VH_DAT_BEAT_BIT];
    psn   = flit[VH_DAT_PSN_LSB+:VH_PSN_W];
    data  = flit[VH_DAT_DATA_LSB+:VH_BEAT_W];
    note($sformatf(
         "DAT out tgt %0d txnid %0d htid %h resp %0d err %0d beat %0d psn %h",
         tgt,
         txnid,
         htid,
         resp,
         err,
         beat,
         psn
         ));
    expect_eq(flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] == VH_DAT_COMP_DATA,
              "DAT leaving the slice is not CompData");
    expect_eq(flit[VH_DAT_SRC_LSB+:VH_NODE_W] == strap_node_id, "DAT src is not this slice");
    if (!(htid == 0 && err == VH_ERR_DERR)) tracker_owed_check(htid, "CompData");
    fence_dat_out(flit);

    idx = find_req(tgt, txnid);
    if (idx < 0) begin
      fail($sformatf("CompData to node %0d txnid %0d matches no request", tgt, txnid));
      return;
    end
    fence_error_end(idx, htid, err);

    if (reqs[idx].kind == K_MALFORMED) begin
      expect_eq(
          resp == VH_ST_I && err == VH_ERR_DERR && psn == 4'hf && data == '0
                && htid == 9'd0 && known_opcode(
          reqs[idx].opc
          ) && (reqs[idx].opc inside {VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE, VH_REQ_RD_NOSNP,
                                      VH_REQ_EXCL_LOAD, VH_REQ_PREFETCH} || (is_atomic(
          reqs[idx].opc) && !beat)),
          "malformed request answered other than by the specification's CompData DERR");
      reqs[idx].data_needed = is_atomic(reqs[idx].opc) ? 2'd1 : 2'd2;
      reqs[idx].data_beats++;
      reqs[idx].responded = 1;
      if (reqs[idx].data_beats >= reqs[idx].data_needed) reqs.delete(idx);
      return;
    end

    expect_eq(!htid[VH_HTID_BI_BIT], "CompData carries a back-invalidation HTID");
    if (reqs[idx].data_beats != 0 && reqs[idx].htid_valid && reqs[idx].htid != htid)
      fail("CompData beats of one request carry different HTIDs");

    // Granted state and error field per request
    case (reqs[idx].kind)
      K_READ: begin
        // UD only for a read held behind a write that got a B error, with every chunk poisoned
        expect_eq(resp inside {VH_ST_SC, VH_ST_UC} || (resp == VH_ST_UD && psn == 4'hf), $sformatf(
                  "read granted state %0d with poison %h", resp, psn));
        expect_eq(err == ((reqs[idx].opc == VH_REQ_EXCL_LOAD) ? VH_ERR_EXOK : VH_ERR_OK),
                  "read CompData error field");
        reqs[idx].need_ack = 1;
        reqs[idx].data_needed = 2;
      end
      K_READ_UNIQUE, K_UPGRADE, K_EXCL_STORE: begin
        expect_eq(resp inside {VH_ST_UC, VH_ST_UD}, $sformatf("unique read granted %0d", resp));
        expect_eq(err == ((reqs[idx].kind == K_EXCL_STORE) ? VH_ERR_EXOK : VH_ERR_OK),
                  "unique CompData error field");
        reqs[idx].need_ack = 1;
        reqs[idx].data_needed = 2;
      end
      K_READ_NOSNP: begin
        expect_eq(resp == VH_ST_I && err == VH_ERR_OK, "ReadNoSnp CompData resp or error");
        reqs[idx].data_needed = 2;
      end
      K_ATOMIC: begin
        expect_eq(resp == VH_ST_I && !beat, "atomic CompData is not one beat 0 with resp I");
        reqs[idx].data_needed = 1;
      end
      default: begin
        fail("CompData to a request that expects none");
        return;
      end
    endcase

    if (reqs[idx].data_beats >= reqs[idx].data_needed) begin
      fail("more CompData beats than the request expects");
      return;
    end
    if (beat) begin
      reqs[idx].rsp_data[511:256] = data;
      reqs[idx].rsp_psn[7:4] = psn;
    end else begin
      reqs[idx].rsp_data[255:0] = data;
      reqs[idx].rsp_psn[3:0] = psn;
    end
    reqs[idx].data_beats++;
    reqs[idx].beats_sent[beat] = 1'b1;
    reqs[idx].granted = resp;

    // Starting on the line first hands this request a memory read that an earlier one held
    if (reqs[idx].data_beats == 1) begin
      start_on_line(idx, htid);
      if (reqs[idx].kind != K_READ_NOSNP && reqs[idx].kind != K_ATOMIC)
        check_owner_dirty(idx, resp);
      reqs[idx].htid = htid;
      reqs[idx].htid_valid = 1;
      first_response(idx);
    end
    if (reqs[idx].data_beats == reqs[idx].data_needed) begin
      // Data that leaves while the request still waits for memory was made by its timeout,
      // and so was an atomic's while its snoop job is open, because the ALU starts only once
      // the job has ended
      if (reqs[idx].kind == K_ATOMIC ? waits(idx) : reqs[idx].mem_reads > 0) begin
        if (can_close(idx)) time_out(idx);
        else
          fail($sformatf(
               "%s got its data %0d cycles after its last answer, before its timeout could fire",
               describe(
                   idx
               ),
               now - reqs[idx].t_lo
               ));
      end
      // The home sends data only once the snoop job has ended, so a job still open here was
      // ended by a timeout that we place later
      if (waits(idx) && snoops_due(idx) && can_close(idx)) time_out(idx);
      // The count restarts once egress has taken the last beat, a cycle or two before the port
      reqs[idx].t_lo = now - 2;
      reqs[idx].t_hi = now;
      completed(idx);
      // Only an atomic that was waiting when the one ahead finished measures the step
      if (reqs[idx].kind == K_ATOMIC) begin
        if (atomic_last_done.exists(
                reqs[idx].line
            ) && reqs[idx].t_arrive < atomic_last_done[reqs[idx].line] &&
                now - atomic_last_done[reqs[idx].line] < atomic_step_min)
          atomic_step_min = now - atomic_last_done[reqs[idx].line];
        atomic_last_done[reqs[idx].line] = now;
      end
      data_complete(idx);
    end
    retire_if_done(idx);
  endfunction

  // Check a completed CompData against the line value
  function automatic void data_complete(int idx);
    line_t line;
    logic [511:0] expect_data;
    logic [7:0] expect_psn;
    logic [511:0] got;
    logic [7:0] got_psn;
    line = reqs[idx].line;
    touch(line);
    got = reqs[idx].rsp_data;
    got_psn = reqs[idx].rsp_psn;

    if (reqs[idx].kind == K_ATOMIC) begin
      check_atomic(idx);
      return;
    end

    if (reqs[idx].data_lost)
      for (int b = 0; b < 2; b++)
      if (reqs[idx].lost_beats[b])
        expect_eq(got[b*256+:256] == '0 && got_psn[b*4+:4] == 4'hf, $sformatf(
                  "%s lost beat %0d to the tracker timeout but got data %h poison %h",
                  describe(
                      idx
                  ),
                  b,
                  got[b*256+:64],
                  got_psn
                  ));

    if (lines[line].value_known) begin
      expect_data = lines[line].value;
      expect_psn  = lines[line].psn;
      // Poison may be added by an error but never dropped
      if ((expect_psn & ~got_psn) != '0)
        fail($sformatf("CompData on line %h dropped poison %h", line, expect_psn));
      else pass();
      for (int c = 0; c < 8; c++)
      if (!got_psn[c] && got[c*64+:64] !== expect_data[c*64+:64])
        fail($sformatf(
             "CompData on line %h chunk %0d is %h, expected %h",
             line,
             c,
             got[c*64+:64],
             expect_data[c*64+:64]
             ));
      else pass();
    end else begin
      if (read_psn.exists(line) && (read_psn[line] & ~got_psn) != '0)
        fail($sformatf("CompData on line %h dropped poison %h from memory", line, read_psn[line]));
      if (got_psn == '0) set_value(line, got, got_psn);
    end
    if (read_psn.exists(line)) read_psn.delete(line);

    if (reqs[idx].kind == K_READ) begin
      if (reqs[idx].granted inside {VH_ST_UC, VH_ST_UD}) grant_unique(idx);
      else if (reqs[idx].src < VH_CORE_N) relisted(line, reqs[idx].src);
    end else if (reqs[idx].kind inside {K_READ_UNIQUE, K_UPGRADE, K_EXCL_STORE}) begin
      grant_unique(idx);
    end

    // A unique owner may now write without telling the home
    if (reqs[idx].granted inside {VH_ST_UC, VH_ST_UD}) lines[line].value_known = 0;
  endfunction

  // Snoops leaving

  function automatic bit htid_snooping(line_t line, logic [8:0] htid);
    foreach (snoops[i])
    if (snoops[i].line == line && snoops[i].htid == htid
          && (!snoops[i].answered || snoops[i].data_due))
      return 1;
    return 0;
  endfunction

  function automatic bit snoop_calls(kind_e kind, logic [3:0] opc);
    case (opc)
      VH_SNP_UNIQUE:
      return kind inside {K_READ_UNIQUE, K_UPGRADE, K_EXCL_STORE, K_WRITE_NOSNP, K_ATOMIC};
      VH_SNP_MAKE_INVALID: return kind inside {K_UPGRADE, K_EXCL_STORE, K_MAKE_INVALID};
      VH_SNP_CLEAN_SHARED: return kind == K_CLEAN_SHARED;
      VH_SNP_ONCE: return kind == K_READ_NOSNP;
      default: return 0;
    endcase
  endfunction

  // A CleanShared takes its line back from the owner it left clean when the write of the
  // owner's data failed, or when the timeout closed the wait for its B
  function automatic bit recall_calls(int idx, logic [3:0] opc);
    if (reqs[idx].kind != K_CLEAN_SHARED || opc != VH_SNP_UNIQUE) return 0;
    return home_write_open(
        idx
    ) || (berr_at.exists(
        reqs[idx].line
    ) && berr_at[reqs[idx].line] >= reqs[idx].t_arrive);
  endfunction

  // A non-forwarding snoop names its transaction only by HTID. One not seen before belongs
  // to the oldest request on the line that is still unnamed and calls for that snoop.
  // A job that the timeout ended still sends the snoops that waited for SNP credit, after its
  // request may have completed
  function automatic bit aborted_job(line_t line, logic [8:0] htid);
    foreach (timeouts[i])
    if (timeouts[i].htid_valid && timeouts[i].htid == htid && timeouts[i].addr[47:6] == line)
      return 1;
    return 0;
  endfunction

  function automatic int snoop_owner(line_t line, logic [3:0] opc, logic [8:0] htid);
    int idx;
    idx = find_line_htid(line, htid);
    if (idx >= 0) return (snoop_calls(reqs[idx].kind, opc) || recall_calls(idx, opc)) ? idx : -1;
    foreach (reqs[i])
    if (!reqs[i].closed && reqs[i].line == line && reqs[i].kind != K_MALFORMED
          && !reqs[i].htid_valid && !reqs[i].responded && snoop_calls(
            reqs[i].kind, opc
        ))
      return i;
    return -1;
  endfunction

  function automatic void take_snp_out(logic [83:0] flit);
    snoop_t snp;
    line_t line;
    int idx;
    snp.opc = flit[VH_SNP_OPC_LSB+:VH_SNP_OPC_W];
    snp.tgt = flit[VH_SNP_TGT_LSB+:VH_NODE_W];
    snp.htid = flit[VH_SNP_HTID_LSB+:VH_HTID_W];
    snp.line = flit[VH_SNP_LINE_LSB+:VH_LINE_W];
    snp.fwd_node = flit[VH_SNP_FWDN_LSB+:VH_NODE_W];
    snp.fwd_txnid = flit[VH_SNP_FWDT_LSB+:VH_TXN_W];
    snp.answered = 0;
    snp.data_due = 0;
    snp.data_beats = 0;
    snp.data = '0;
    snp.psn = '0;
    snp.pdirty = 0;
    snp.sent_at = now;
    snp.late_owner = 0;
    line = snp.line;
    touch(line);
    // Of the cores a snoop fans out to, only the owner may send data home. The monitor drops
    // its owner on an I answer while the SF keeps it, so an unknown owner takes any of them.
    snp.sender = !(snp.opc inside {VH_SNP_UNIQUE, VH_SNP_MAKE_INVALID, VH_SNP_CLEAN_INVALID}) ||
        lines[line].owner < 0 || lines[line].owner == int'(snp.tgt);

    note($sformatf(
         "SNP out opc %0d tgt %0d htid %h line %h fwd %0d/%0d",
         snp.opc,
         snp.tgt,
         snp.htid,
         snp.line,
         snp.fwd_node,
         snp.fwd_txnid
         ));
    expect_eq(flit[VH_SNP_SRC_LSB+:VH_NODE_W] == strap_node_id, "SNP src is not this slice");
    expect_eq(snp.tgt < VH_CORE_N, $sformatf("snoop to node %0d, which is not a core", snp.tgt));
    expect_eq(snp.opc >= VH_SNP_SHARED_FWD && snp.opc <= VH_SNP_CLEAN_INVALID, $sformatf(
              "unknown snoop opcode %0d", snp.opc));
    expect_eq(snp.htid[VH_HTID_BI_BIT] == (snp.opc == VH_SNP_CLEAN_INVALID),
              "snoop HTID kind does not match its opcode");
    // A tracker or back-invalidation entry is used again only after its job has ended, and
    // its 2-bit generation wraps after four uses. A core that never answered the older use
    // may still send that SnpResp, which would then count for the new job.
    tracker_owed_check(snp.htid, "snoop");
    fence_snp_out(flit);
    idx = find_snoop(snp.tgt, snp.htid);
    if (snp.opc == VH_SNP_CLEAN_INVALID) begin
      bi_snoop(snp.htid, snp.line, snp.tgt);
      if (uc_grants.exists(line)) uc_grants.delete(line);
    end
    if (idx >= 0 && !(snp.opc == VH_SNP_CLEAN_INVALID && snoops[idx].opc == VH_SNP_CLEAN_INVALID
                      && !snoops[idx].answered))
      fail("second snoop with one HTID to one core");
    else if (owed.exists(owed_key(snp.tgt, snp.htid)))
      fail($sformatf(
           "%s HTID %h snoops core %0d for line %h while that core may still answer its snoop of cycle %0d",
           snp.htid[VH_HTID_BI_BIT] ? "back-invalidation" : "tracker",
           snp.htid,
           snp.tgt,
           line,
           owed[owed_key(
               snp.tgt, snp.htid
           )]
           ));
    else pass();
    owed[owed_key(snp.tgt, snp.htid)] = now;
    if (idx >= 0 && snp.opc == VH_SNP_CLEAN_INVALID) snoops.delete(idx);

    if (snp.opc == VH_SNP_CLEAN_INVALID) begin
      // Back-invalidation never meets a live transaction on its line. An I/O write that has
      // snooped and has its data and SnpResps in is over, though not yet applied here. One
      // that has not snooped yet got its CompDBIDResp ahead of its directory pass, and it
      // waits for the back-invalidation.
      foreach (reqs[i])
      if (!reqs[i].closed && reqs[i].kind == K_WRITE_NOSNP && reqs[i].line == line
            && reqs[i].dbid_sent && reqs[i].started && reqs[i].wr_got == 2'b11 && !htid_snooping(
              line, reqs[i].htid
          ))
        settle_write(i);
      expire_ahead(line, serial_next, "a back-invalidation");
      expect_eq(!lines[line].active, $sformatf("back-invalidation of busy line %h", line));
    end else begin
      if (snp.opc == VH_SNP_SHARED_FWD || snp.opc == VH_SNP_UNIQUE_FWD) begin
        idx = find_req(snp.fwd_node, snp.fwd_txnid);
        if (idx < 0) fail("forwarding snoop names no outstanding request");
        else begin
          expect_eq(reqs[idx].line == line, "forwarding snoop for another line than its request");
          expect_eq(snp.fwd_node != snp.tgt, "forwarding snoop to the requester itself");
          if (snp.opc == VH_SNP_SHARED_FWD)
            expect_eq(reqs[idx].kind == K_READ, "SnpSharedFwd for a request that is no read");
          else
            expect_eq(reqs[idx].kind inside {K_READ_UNIQUE, K_UPGRADE},
                      "SnpUniqueFwd for a request other than ReadUnique or Upgrade");
          reqs[idx].fwd_opc = snp.opc;
          start_on_line(idx, snp.htid);
          reqs[idx].htid = snp.htid;
          reqs[idx].htid_valid = 1;
          snoop_left(idx);
          first_response(idx);
        end
      end else begin
        idx = snoop_owner(line, snp.opc, snp.htid);
        if (idx < 0 && aborted_job(line, snp.htid)) begin
          note($sformatf("late snoop of an ended job with HTID %h to core %0d", snp.htid, snp.tgt));
        end else if (idx < 0) begin
          fail($sformatf(
               "snoop opcode %0d on line %h that no outstanding request calls for", snp.opc, line));
        end else begin
          if (recall_calls(idx, snp.opc)) begin
            if (reqs[idx].recalled) fail($sformatf("second recall by %s", describe(idx)));
            reqs[idx].recalled = 1;
            if (home_write_open(idx)) home_wait_closed(idx);
          end
          start_on_line(idx, snp.htid);
          reqs[idx].htid = snp.htid;
          reqs[idx].htid_valid = 1;
          snoop_left(idx);
        end
      end
      if (snp.tgt < VH_CORE_N)
        expect_eq(lines[line].listed[snp.tgt[4:0]], $sformatf(
                  "snoop to core %0d, which cannot hold line %h", snp.tgt, line));
    end
    snoops.push_back(snp);
  endfunction

  // Inbound snoop responses and acknowledgements

  function automatic void take_rsp_in(logic [45:0] flit);
    logic [3:0] opc;
    logic [6:0] src;
    logic [8:0] htid;
    logic [2:0] resp;
    int idx;
    int sidx;
    int late;
    int bi_late;
    int clean_shared;
    bit recall;
    line_t line;
    opc  = flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
    src  = flit[VH_RSP_SRC_LSB+:VH_NODE_W];
    htid = flit[VH_RSP_HTID_LSB+:VH_HTID_W];
    resp = flit[VH_RSP_RESP_LSB+:3];
    note($sformatf(
         "RSP in opc %0d src %0d htid %h resp %0d flags %b",
         opc,
         src,
         htid,
         resp,
         flit[VH_RSP_WBPEND_BIT:VH_RSP_FWD_BIT]
         ));
    if (fence_takes_rsp(flit)) return;

    if (opc == VH_RSP_COMP_ACK) begin
      idx = find_req_htid(src, htid);
      if (idx >= 0 && !reqs[idx].acked) begin
        reqs[idx].acked = 1;
        reqs[idx].need_ack = 1;
        answered(idx);
        completed(idx);

        // Data forwarded by a snoopee never crosses the slice's ports
        if (reqs[idx].data_beats == 0 && reqs[idx].fwd_opc != 0) begin
          line = reqs[idx].line;
          touch(line);
          if (src < VH_CORE_N) lines[line].listed[src[4:0]] = 1'b1;
          if (reqs[idx].fwd_opc == VH_SNP_UNIQUE_FWD) begin
            lines[line].owner = int'(src);
            lines[line].value_known = 0;
          end
        end
        retire_if_done(idx);
      end
      return;
    end

    if (opc != VH_RSP_SNP_RESP) return;
    if (owed.exists(owed_key(src, htid))) owed.delete(owed_key(src, htid));

    // States 5 to 7 are undefined, and the slice drops such a SnpResp unseen
    if (resp > VH_ST_SD) return;
    sidx = find_snoop(src, htid);
    if (sidx < 0 || snoops[sidx].answered) return;
    snoops[sidx].answered = 1;
    line = snoops[sidx].line;
    touch(line);

    // A back-invalidation SnpResp taken in the job or in its data run counts as one in time.
    // After the run it is a stray and the core stays listed, and around a firing or the close
    // of the run it leaves the core listed or not.
    late = 0;
    if (htid[VH_HTID_BI_BIT]) begin
      bi_late = bi_answer(htid, src, flit[VH_RSP_DHOME_BIT]);
      late = (bi_late == BI_TAKEN) ? 0 : bi_late;
      if (flit[VH_RSP_DHOME_BIT] && bi_late != BI_IN_TIME && bi_after_first(htid))
        snoops[sidx].late_owner = 1;
    end else begin
      // A tracker SnpResp that may have come after the timeout ended its job may be a stray,
      // and its core then stays listed. The job waited for this answer, even when it was the
      // last one.
      idx = find_line_htid(line, htid);
      if (idx >= 0 && !reqs[idx].closed && can_close(idx)) begin
        late = 1;
        owner_raced(idx);
      end
    end
    if (late == 2) begin
      // Beats of the owner may have reached the buffer ahead of its stray SnpResp, so the
      // line's value is left open when they are complete
      if (htid[VH_HTID_BI_BIT] && flit[VH_RSP_DHOME_BIT] && bi_owner_of(
              htid
          ) == int'(src) && snoops[sidx].data_beats < 2) begin
        snoops[sidx].data_due   = 1;
        snoops[sidx].late_owner = 1;
        return;
      end
      snoops.delete(sidx);
      return;
    end

    // The SnpUnique of a CleanShared is its recall
    clean_shared = htid[VH_HTID_BI_BIT] ? -1 : find_line_htid(line, htid);
    if (clean_shared >= 0 && reqs[clean_shared].kind != K_CLEAN_SHARED) clean_shared = -1;
    recall = clean_shared >= 0 && snoops[sidx].opc == VH_SNP_UNIQUE;
    if (clean_shared >= 0 && snoops[sidx].opc == VH_SNP_CLEAN_SHARED && resp == VH_ST_UC
        && lines[line].owner == int'(src))
      reqs[clean_shared].left_owner = int'(src);

    // A clean owner that gave up or shared the line never wrote it
    if (lines[line].owner == int'(src) && !flit[VH_RSP_DHOME_BIT] && !flit[VH_RSP_PDIRTY_BIT]
        && (resp == VH_ST_SC || (resp == VH_ST_I && !flit[VH_RSP_FWD_BIT]))
        && history.exists(
            line
        ) && history[line].size() != 0)
      lines[line].value_known = 1;

    // Directory update from the snoopee's final state. A ReadNoSnp changes no state, also
    // when its owner answers SnpOnce with I, so that owner stays listed.
    if (snoops[sidx].opc == VH_SNP_ONCE) begin
    end else if (resp == VH_ST_I) begin
      if (src < VH_CORE_N && flit[VH_RSP_WBPEND_BIT]) wb_stale[{src, line}] = 1;
      if (src < VH_CORE_N) begin
        if (flit[VH_RSP_WBPEND_BIT] && snoops[sidx].opc != VH_SNP_CLEAN_INVALID)
          lines[line].kept[src[4:0]] = 1'b1;
        else lines[line].listed[src[4:0]] = 1'b0;
        lines[line].loose[src[4:0]] = late[0];
        if (late == 1) lines[line].listed[src[4:0]] = 1'b1;
        if (flit[VH_RSP_WBPEND_BIT] && snoops[sidx].opc == VH_SNP_CLEAN_INVALID) begin
          wbpend_count[int'(src)] = wbpend_count.exists(int'(src)) ? wbpend_count[int'(src)] + 1 :
              1;
          if (late == 0) wbpend_taken(int'(src), line, htid);
        end
      end
      if (lines[line].owner == int'(src)) lines[line].owner = -1;
    end else if (recall) begin
      // A recalled owner that keeps the line stays listed as a sharer only
      if (src < VH_CORE_N) lines[line].listed[src[4:0]] = 1'b1;
      if (lines[line].owner == int'(src)) lines[line].owner = -1;
    end else if (resp == VH_ST_SD || resp == VH_ST_UC || resp == VH_ST_UD) begin
      lines[line].owner = int'(src);
    end else if (lines[line].owner == int'(src)) begin
      lines[line].owner = -1;
    end

    // The fenced pass of a fenced node's request writes no SF, so the snoopee stays listed
    if (!htid[VH_HTID_BI_BIT] && src < VH_CORE_N) begin
      idx = find_line_htid(line, htid);
      if (idx >= 0 && fenced_now(reqs[idx].src)) begin
        lines[line].listed[src[4:0]] = 1'b1;
        lines[line].kept[src[4:0]]   = 1'b1;
      end
    end

    // Forwarded data goes to the requester, which is then listed
    if (flit[VH_RSP_FWD_BIT]) begin
      idx = find_req(snoops[sidx].fwd_node, snoops[sidx].fwd_txnid);
      if (idx >= 0) begin
        reqs[idx].need_ack = 1;
        reqs[idx].fwd_done = 1;
        completed(idx);
        if (reqs[idx].src < VH_CORE_N) relisted(line, reqs[idx].src);
        // The fenced pass of a fenced requester does not write the SF, so the snoopee may
        // stay listed, and the line goes into the LLC poisoned
        if (fenced_now(reqs[idx].src) && src < VH_CORE_N) begin
          lines[line].listed[src[4:0]] = 1'b1;
          lines[line].kept[src[4:0]] = 1'b1;
          lines[line].value_known = 0;
        end else if (snoops[sidx].opc == VH_SNP_UNIQUE_FWD) begin
          lines[line].owner = int'(reqs[idx].src);
          lines[line].value_known = 0;
        end
      end
    end

    snoops[sidx].data_due = flit[VH_RSP_DHOME_BIT];
    if (!snoops[sidx].data_due || snoops[sidx].data_beats == 2) snoops.delete(sidx);
    if (recall && !flit[VH_RSP_DHOME_BIT]) recall_ended(clean_shared);

    // The last SnpResp of a tracker's snoops completes its snoop job
    if (!htid[VH_HTID_BI_BIT]) begin
      idx = find_line_htid(line, htid);
      if (idx >= 0 && !snoops_unanswered(line, htid)) answered(idx);
    end
  endfunction

  function automatic bit snoops_unanswered(line_t line, logic [8:0] htid);
    foreach (snoops[i])
    if (snoops[i].line == line && snoops[i].htid == htid && !snoops[i].answered) return 1;
    return 0;
  endfunction

  // Inbound data: writeback data, atomic operands and snoop data

  function automatic void take_dat_in(logic [333:0] flit);
    logic [2:0] opc;
    logic [6:0] src;
    logic [8:0] htid;
    bit beat;
    int idx;
    int sidx;
    line_t line;
    opc  = flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W];
    src  = flit[VH_DAT_SRC_LSB+:VH_NODE_W];
    htid = flit[VH_DAT_HTID_LSB+:VH_HTID_W];
    beat = flit[VH_DAT_BEAT_BIT];
    note($sformatf("DAT in opc %0d src %0d htid %h beat %0d", opc, src, htid, beat));
    if (fence_takes_dat(flit)) return;

    if (opc == VH_DAT_WR_DATA) begin
      idx = find_req_htid(src, htid);
      if (idx < 0 || !reqs[idx].need_wrdata || reqs[idx].wr_beats >= reqs[idx].wr_needed) return;
      if (reqs[idx].kind == K_ATOMIC && reqs[idx].responded) return;
      if (reqs[idx].wr_got[beat]) return;
      reqs[idx].wr_got[beat] = 1'b1;
      if (beat) begin
        reqs[idx].wr_data[511:256] = flit[VH_DAT_DATA_LSB+:VH_BEAT_W];
        reqs[idx].wr_be[63:32] = flit[VH_DAT_BE_LSB+:VH_BE_W];
        reqs[idx].wr_psn[7:4] = flit[VH_DAT_PSN_LSB+:VH_PSN_W];
      end else begin
        reqs[idx].wr_data[255:0] = flit[VH_DAT_DATA_LSB+:VH_BEAT_W];
        reqs[idx].wr_be[31:0] = flit[VH_DAT_BE_LSB+:VH_BE_W];
        reqs[idx].wr_psn[3:0] = flit[VH_DAT_PSN_LSB+:VH_PSN_W];
      end
      reqs[idx].wr_beats++;
      if (reqs[idx].wr_beats == reqs[idx].wr_needed) begin
        answered(idx);
        write_complete(idx, flit[VH_DAT_INVAL_BIT]);
      end
      retire_if_done(idx);
      return;
    end

    if (opc == VH_DAT_SNP_DATA) begin
      sidx = find_snoop(src, htid);
      if (sidx < 0 || !snoops[sidx].sender || snoops[sidx].data_beats >= 2) return;
      if (beat) begin
        snoops[sidx].data[511:256] = flit[VH_DAT_DATA_LSB+:VH_BEAT_W];
        snoops[sidx].psn[7:4] = flit[VH_DAT_PSN_LSB+:VH_PSN_W];
      end else begin
        snoops[sidx].data[255:0] = flit[VH_DAT_DATA_LSB+:VH_BEAT_W];
        snoops[sidx].psn[3:0] = flit[VH_DAT_PSN_LSB+:VH_PSN_W];
      end
      snoops[sidx].data_beats++;
      if (htid[VH_HTID_BI_BIT]) bi_data(htid);

      // A back-invalidation whose SnpResp never counts takes the beat that came into the LLC
      // with the other half poisoned, so that half line is a value the line may hold
      if (snoops[sidx].data_beats == 1 && htid[VH_HTID_BI_BIT]) begin
        line = snoops[sidx].line;
        history[line].push_back(snoops[sidx].data);
        if (history[line].size() > 6) void'(history[line].pop_front());
      end
      if (snoops[sidx].data_beats == 1 && !htid[VH_HTID_BI_BIT]) half_line_home(sidx, htid, beat);

      if (snoops[sidx].data_beats == 2) begin
        line = snoops[sidx].line;
        // The late owner's data may come after its entry has filled the line with poison
        if (snoops[sidx].late_owner) lines[line].value_known = 0;
        else set_value(line, snoops[sidx].data, snoops[sidx].psn);
        idx = find_line_htid(line, htid);
        if (idx >= 0 && !htid[VH_HTID_BI_BIT]) begin
          if (!reqs[idx].closed && can_close(idx)) owner_raced(idx);
          // A write of the line that left before the data is the timeout's poisoned one, so
          // the beats were strays and no write of them follows
          if (reqs[idx].owner_raced && !reqs[idx].data_home && last_aw.exists(
                  line
              ) && last_aw[line] >= reqs[idx].t_arrive)
            note($sformatf("SnpData of %s came after its line was written", describe(idx)));
          else begin
            if (!reqs[idx].data_home) reqs[idx].home_at = now;
            reqs[idx].data_home = 1;
            answered(idx);
          end
        end
        if (snoops[sidx].answered) snoops.delete(sidx);
      end
    end
  endfunction

  function automatic void wb_arrival(int src, line_t line);
    wb_cover_t item;
    int sure = wbpend_sure.exists(src) ? wbpend_sure[src] : 0;
    if (!wb_arrivals.exists(src)) wb_arrivals[src] = 0;
    item.src = src;
    item.line = line;
    item.at = now;
    item.base = sure - 1;
    item.arrivals = wb_arrivals[src];
    wb_covers.push_back(item);
    wb_arrivals[src]++;
    if (sure > 0) wbpend_sure[src] = sure - 1;
  endfunction

  // A writeback of the line that arrived after the job's first snoop waits for the job, so
  // the answer is counted before the slice takes it
  function automatic void wbpend_taken(int src, line_t line, logic [8:0] htid);
    int j = bi_job_of(htid);
    foreach (wb_covers[i])
    if (j >= 0 && wb_covers[i].src == src && wb_covers[i].line == line
          && wb_covers[i].at > bi_jobs[j].start_hi + BI_FIRST_SNOOP_MIN) begin
      wb_covers[i].base++;
      return;
    end
    wbpend_sure[src] = wbpend_sure.exists(src) ? wbpend_sure[src] + 1 : 1;
  endfunction

  // A WB_UNLISTED record needs one writeback of the core and line that may have found no
  // counted answer
  function automatic bit wb_unlisted_possible(logic [6:0] node, logic [31:0] addr_lo);
    int seen = 0;
    foreach (wb_covers[i])
    if (wb_covers[i].src == int'(node) && 32'({wb_covers[i].line, 6'd0}) == {addr_lo[31:6], 6'd0})
    begin
      seen++;
      if (wb_covers[i].base - (wb_arrivals[int'(node)] - wb_covers[i].arrivals - 1) < 0) return 1;
    end
    return seen == 0;
  endfunction

  function automatic void write_complete(int idx, bit inval);
    line_t line;
    line = reqs[idx].line;
    touch(line);

    case (reqs[idx].kind)
      K_WRITEBACK: begin
        wb_stale.delete({reqs[idx].src, line});
        // Unlisted writers with a back-invalidation race count down here
        if (wbpend_count.exists(int'(reqs[idx].src)) && wbpend_count[int'(reqs[idx].src)] > 0)
          wbpend_count[int'(reqs[idx].src)]--;
        if (!inval && reqs[idx].opc == VH_REQ_WB_DIRTY)
          set_value(line, reqs[idx].wr_data, reqs[idx].wr_psn);
        else if (!inval && !lines[line].value_known && lines[line].owner == -1)
          set_value(line, reqs[idx].wr_data, reqs[idx].wr_psn);
      end
      default: ;
    endcase
  endfunction

  // Atomic ALU on the line as it stands when the CompData leaves, which is the atomic's
  // place in line order
  function automatic void check_atomic(int idx);
    line_t line;
    int unsigned offset;
    logic [63:0] old_value;
    logic [63:0] new_value;
    logic [63:0] expect_old;
    logic [511:0] merged;
    line = reqs[idx].line;
    touch(line);

    // An operand that never arrived was closed by the tracker timeout. Nothing is written,
    // so the atomic may end without having snooped the line.
    if (!reqs[idx].wr_got[0] || reqs[idx].data_lost) begin
      expect_eq(reqs[idx].rsp_psn[3:0] == 4'hf && reqs[idx].rsp_data[255:0] == '0,
                "atomic without its operand returned other than poisoned zero data");
      return;
    end

    expect_eq((lines[line].listed & ~lines[line].kept & ~lines[line].loose) == '0, $sformatf(
              "atomic ran on line %h while cores %h may still hold it",
              line,
              lines[line].listed & ~lines[line].kept & ~lines[line].loose
              ));
    // A core whose late answer may have been a stray may still be listed
    lines[line].listed = lines[line].kept | lines[line].loose;
    lines[line].owner  = -1;
    if (!lines[line].value_known) return;

    offset = int'(reqs[idx].addr[5:3]);
    old_value = lines[line].value[offset*64+:64];
    if (reqs[idx].size == 3'd2 && reqs[idx].addr[2]) old_value = {32'd0, old_value[63:32]};
    expect_old = (reqs[idx].size == 3'd3) ? old_value : {32'd0, old_value[31:0]};

    if (lines[line].psn[offset]) begin
      expect_eq(reqs[idx].rsp_psn[0], "atomic old value lost its poison");
      return;
    end

    // Poison added by an error on the way means nothing was written
    if (reqs[idx].rsp_psn[0]) begin
      lines[line].value_known = 0;
      return;
    end
    expect_eq(
        reqs[idx].rsp_data[255:0] == {192'd0, expect_old}, $sformatf(
        "atomic on line %h returned %h, expected %h", line, reqs[idx].rsp_data[63:0], expect_old));

    new_value = atomic_result(reqs[idx].opc, reqs[idx].size, old_value, reqs[idx].wr_data[63:0],
                              reqs[idx].wr_data[127:64]);
    merged = lines[line].value;
    if (reqs[idx].size == 3'd3) merged[offset*64+:64] = new_value;
    else if (reqs[idx].addr[2]) merged[offset*64+32+:32] = new_value[31:0];
    else merged[offset*64+:32] = new_value[31:0];
    if (merged != lines[line].value) set_value(line, merged, lines[line].psn);
  endfunction

  // Memory port

  function automatic void take_aw();
    axi_wr_t wr;
    note($sformatf("AW id %0d addr %h", axi_awid, axi_awaddr));
    expect_eq(
        axi_awlen == 8'd1 && axi_awsize == 3'd5 && axi_awburst == 2'd1
              && axi_awaddr[5:0] == 6'd0 && axi_awid < VH_AXI_WR_N,
        "AXI write is not one aligned 64-byte INCR burst with a write-queue ID");
    foreach (writes[i]) begin
      if (writes[i].id == axi_awid) fail($sformatf("AXI write ID %0d reused before B", axi_awid));
      if (writes[i].line == axi_awaddr[47:6])
        fail($sformatf("AXI write to line %h while an earlier write has no B", axi_awaddr[47:6]));
    end
    last_aw[axi_awaddr[47:6]] = now;
    wr.id = axi_awid;
    wr.line = axi_awaddr[47:6];
    wr.aw_at = now;
    wr.data_done = 0;
    wr.beats = 0;
    wr.data = '0;
    wr.psn = '0;
    writes.push_back(wr);
  endfunction

  // Poisoned chunks carry no defined data: an uncorrectable chunk is rewritten poisoned with
  // its data bits as read, so only the clean chunks of a memory write are compared
  function automatic bit same_clean(logic [511:0] a, logic [511:0] b, logic [7:0] psn);
    for (int c = 0; c < 8; c++) if (!psn[c] && a[c*64+:64] !== b[c*64+:64]) return 0;
    return 1;
  endfunction

  // An I/O write that misses the LLC lands in memory, which shows its place in line order
  function automatic bit memory_write_settles(line_t line, logic [511:0] data, logic [7:0] psn);
    logic [511:0] value;
    foreach (reqs[i]) begin
      if (reqs[i].closed || reqs[i].kind != K_WRITE_NOSNP || reqs[i].line != line
          || !reqs[i].dbid_sent || reqs[i].wr_got != 2'b11)
        continue;
      touch(line);
      value = lines[line].value;
      for (int b = 0; b < 64; b++) begin
        if (reqs[i].wr_be[b]) value[b*8+:8] = reqs[i].wr_data[b*8+:8];
        else if (!lines[line].value_known) value[b*8+:8] = data[b*8+:8];
      end
      if (same_clean(value, data, psn)) begin
        settle_line(line, reqs[i].serial + 1);
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void take_w();
    bit found;
    bit known;
    found = 0;
    expect_eq(axi_wstrb == '1, "AXI WSTRB is not all ones");
    foreach (writes[i]) begin
      if (!found && !writes[i].data_done) begin
        found = 1;
        if (writes[i].beats == 0) begin
          writes[i].data[255:0] = axi_wdata;
          writes[i].psn[3:0] = axi_wuser;
        end else begin
          writes[i].data[511:256] = axi_wdata;
          writes[i].psn[7:4] = axi_wuser;
        end
        writes[i].beats++;
        expect_eq(axi_wlast == (writes[i].beats == 2), "AXI WLAST on the wrong beat");
        if (writes[i].beats == 2) begin
          writes[i].data_done = 1;
          // Memory only ever receives a value the line has held, or the line of an I/O
          // write that lands in memory now
          known = 0;
          if (history.exists(writes[i].line))
            foreach (history[writes[i].line][h])
            if (same_clean(history[writes[i].line][h], writes[i].data, writes[i].psn)) known = 1;
          if (!known) known = memory_write_settles(writes[i].line, writes[i].data, writes[i].psn);
          if (!known && history.exists(writes[i].line) && history[writes[i].line].size() != 0)
            fail($sformatf("AXI write of line %h carries a value it never held", writes[i].line));
          else pass();
        end
      end
    end
    if (!found) fail("AXI W beat before its AW");
  endfunction

  function automatic void take_b();
    bit found;
    found = 0;
    foreach (writes[i])
    if (!found && writes[i].id == axi_bid) begin
      found = 1;
      if (axi_bresp[1]) begin
        berr_at[writes[i].line] = now;
        take_berr(writes[i].line, axi_bresp, axi_bid);
      end
      foreach (reqs[j])
      if (!reqs[j].closed && reqs[j].line == writes[i].line && home_write_open(j))
        reqs[j].home_b_at = now;
      if (restore_poison.exists(writes[i].line)) begin
        if (axi_bresp[1]) poison_restored(writes[i].line);
        else restore_poison.delete(writes[i].line);
      end
      queue_answered(axi_bid, axi_bresp[1]);
      line_answered(writes[i].line);
      writes.delete(i);
      break;
    end
    if (aw_since.exists(int'(axi_bid))) begin
      if (now - aw_since[int'(axi_bid)] > write_wait) write_wait = now - aw_since[int'(axi_bid)];
      aw_since.delete(int'(axi_bid));
    end
    if (!found && !stray_axi)
      fail($sformatf("AXI B for ID %0d with no write outstanding", axi_bid));
  endfunction

  function automatic void take_ar();
    int idx;
    note($sformatf("AR id %0d addr %h", axi_arid, axi_araddr));
    expect_eq(
        axi_arlen == 8'd1 && axi_arsize == 3'd5 && axi_arburst == 2'd1
              && axi_araddr[5:0] == 6'd0 && axi_arid < VH_AXI_RD_N,
        "AXI read is not one aligned 64-byte INCR burst with a read-slot ID");
    if (read_line.exists(int'(axi_arid)))
      fail($sformatf("AXI read ID %0d reused before RLAST", axi_arid));
    foreach (writes[i])
    if (writes[i].line == axi_araddr[47:6])
      fail($sformatf("AXI read of line %h while a write to it has no B", axi_araddr[47:6]));
    read_line[int'(axi_arid)] = axi_araddr[47:6];
    read_beat[int'(axi_arid)] = 0;
    idx = mem_reader(axi_araddr[47:6], 0);
    if (idx >= 0) begin
      starts_wait(idx);
      reqs[idx].mem_reads++;
      reqs[idx].mem_read_seen = 1;
      read_owner[int'(axi_arid)] = reqs[idx].serial;
      read_since[int'(axi_arid)] = now;
    end
  endfunction

  // Poison that memory returned, kept for the next read of the line that the slice serves
  function automatic void take_r();
    line_t line;
    logic [3:0] psn;
    if (!read_line.exists(int'(axi_rid))) begin
      if (!stray_axi) fail($sformatf("AXI R for ID %0d with no read", axi_rid));
      return;
    end
    line = read_line[int'(axi_rid)];
    psn  = (axi_rresp[1]) ? 4'hf : axi_ruser;
    if (read_beat[int'(axi_rid)] == 0) read_psn[line] = {4'h0, psn};
    else if (read_psn.exists(line)) read_psn[line][7:4] = psn;
    if (read_owner.exists(int'(axi_rid)))
      foreach (reqs[i])
      if (reqs[i].serial == read_owner[int'(axi_rid)] && read_beat[int'(axi_rid)] < 2)
        reqs[i].beats_taken[read_beat[int'(axi_rid)]] = 1'b1;
    read_beat[int'(axi_rid)]++;
    if (axi_rlast) begin
      read_line.delete(int'(axi_rid));
      read_beat.delete(int'(axi_rid));
      if (read_since.exists(int'(axi_rid))) read_since.delete(int'(axi_rid));
      if (read_owner.exists(int'(axi_rid))) begin
        foreach (reqs[i])
        if (reqs[i].serial == read_owner[int'(axi_rid)] && reqs[i].mem_reads > 0) begin
          reqs[i].mem_reads--;
          answered(i);
        end
        read_owner.delete(int'(axi_rid));
      end else line_answered(line);
    end
  endfunction

  function automatic int unsigned sat_credit(int unsigned count, logic pulse, logic used);
    int next;
    next = int'(count) + int'(pulse) - int'(used);
    if (next < 0) return 0;
    return (next > VH_EGR_CRD_MAX) ? VH_EGR_CRD_MAX : next;
  endfunction

  // Per-cycle sampling

  // The model state is plain testbench data updated in order within the cycle
  /* verilator lint_off BLKSEQ */
  // A reset loses every transaction, so the model restarts empty and keeps only its counts
  function automatic void drop_state();
    reqs.delete();
    lines.delete();
    history.delete();
    snoops.delete();
    writes.delete();
    queued.delete();
    bi_jobs.delete();
    bi_cleared_at = 0;
    uncontained_cleared_at = 0;
    berrs.delete();
    order_reset();
    array_uncontained_sure = 0;
    array_uncontained_maybe = 0;
    snp_idle_at = 0;
    snp_zero_cycles = 0;
    snp_zero_at_idle = 0;
    snp_crd_prev = 0;
    owed.delete();
    read_line.delete();
    read_since.delete();
    read_beat.delete();
    read_psn.delete();
    read_owner.delete();
    aw_since.delete();
    berr_at.delete();
    restore_poison.delete();
    half_beat.delete();
    uc_grants.delete();
    last_aw.delete();
    timeouts.delete();
    long_lived.delete();
    timeout_times.delete();
    atomic_last_done.delete();
    for (int e = 0; e < 9; e++) begin
      log_info_valid[e] = 0;
      log_addr_valid[e] = 0;
    end
    tick_div = VH_RST_TICK_DIV;
    limit = VH_RST_TIMEOUT;
    bi_limit = VH_RST_BI_TIMEOUT;
    tmo_settings.delete();
    tmo_record();
    step_last = step_cycles();
    step_hold = 0;
    step_hold_until = 0;
    pending_grants.delete();
    live_grants.delete();
    grant_left.delete();
    grant_unsure.delete();
    reclaim_cycles = 32'h1000;
    reclaims_sure  = 0;
    reclaims_maybe = 0;
    reclaim_times.delete();
    reclaim_keys.delete();
    grant_frozen_at.delete();
    wbpend_count.delete();
    wb_stale.delete();
    wbpend_sure.delete();
    wb_covers.delete();
    wb_arrivals.delete();
    serial_next = 1;
    for (int c = 0; c < 4; c++) crd_in[c] = 0;
    for (int c = 0; c < 3; c++) crd_out[c] = 0;
    init_wait = 1;
    fence_clear();
  endfunction

  // No port may accept or start a transfer in reset or before array initialization ends
  function automatic void check_quiet();
    if (!rst_n && (req_in_crd || snp_in_crd || rsp_in_crd || dat_in_crd))
      fail("link credit given while rst_n is low");
    if (snp_out_valid || rsp_out_valid || dat_out_valid)
      fail("mesh flit sent during reset or array initialization");
    if (axi_awvalid || axi_wvalid || axi_arvalid || axi_bready || axi_rready)
      fail($sformatf(
           "AXI AW/W/AR valid %b%b%b or B/R ready %b%b during reset or array initialization",
           axi_awvalid,
           axi_wvalid,
           axi_arvalid,
           axi_bready,
           axi_rready
           ));
    if (!rst_n && apb_pready) fail("apb_pready high while rst_n is low");
  endfunction

  initial begin
    now = 0;
    starved = 0;
    write_wait = 0;
    worst_elapsed = 0;
    worst_bound = 0;
    worst_what = "";
    least_margin = 64'h7fff_ffff_ffff_ffff;
    order_checked = 0;
    least_margin_bound = 0;
    atomic_step_min = 64'h7fff_ffff_ffff_ffff;
    bi_cleared_at = 0;
    drop_state();
  end

  final begin
    if (worst_what != "")
      $display(
          "BOUND longest completion %0d cycles against a bound of %0d (%s), least margin %0d cycles, %0d against a bound of %0d (%s)",
          worst_elapsed,
          worst_bound,
          worst_what,
          least_margin,
          least_margin_bound - least_margin,
          least_margin_bound,
          least_margin_what
      );
    if (write_wait != 0) $display("BOUND longest memory write answer %0d cycles", write_wait);
    if (order_checked != 0)
      $display("ORDER %0d grants checked against the retry order", order_checked);
    if (atomic_step_min != 64'h7fff_ffff_ffff_ffff)
      $display("BOUND atomic chain step %0d cycles", atomic_step_min);
  end

  // Sampled on the clock alone, so the reset is seen at the first edge with rst_n low.
  // The power-up reset is checked from the second edge on. The internal reset can start low
  // with no falling edge, and the flops behind it then keep their random start values until
  // the first edge, where silicon would hold them at reset from power-up.
  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      if (now > 1) check_quiet();
      drop_state();
    end else begin
      if (crd_out[0] == 0 || crd_out[1] == 0 || crd_out[2] == 0) starved++;
      track_snp_port();
      track_rsp_port();
      if (axi_awvalid && !aw_since.exists(int'(axi_awid))) aw_since[int'(axi_awid)] = now;
      if (axi_awvalid) take_awvalid();
      if (apb_psel && apb_penable && apb_pready) take_apb();

      if (init_wait) begin
        if (req_in_crd || snp_in_crd || rsp_in_crd || dat_in_crd) init_wait = 0;
        else check_quiet();
      end

      // Inbound flits count only while the sender holds a credit
      if (req_in_valid && crd_in[0] > 0) take_request(req_in_flit);
      if (rsp_in_valid && crd_in[2] > 0) take_rsp_in(rsp_in_flit);
      if (dat_in_valid && crd_in[3] > 0) take_dat_in(dat_in_flit);
      crd_in[0] = crd_in[0] + req_in_crd - (req_in_valid && crd_in[0] > 0);
      crd_in[1] = crd_in[1] + snp_in_crd - (snp_in_valid && crd_in[1] > 0);
      crd_in[2] = crd_in[2] + rsp_in_crd - (rsp_in_valid && crd_in[2] > 0);
      crd_in[3] = crd_in[3] + dat_in_crd - (dat_in_valid && crd_in[3] > 0);
      if (crd_in[0] > VH_ING_DEPTH || crd_in[1] > VH_ING_DEPTH || crd_in[2] > VH_ING_DEPTH
          || crd_in[3] > VH_ING_DEPTH)
        fail("slice gave more inbound credits than its buffer holds");

      // Outbound flits need a credit from the mesh
      if (snp_out_valid && crd_out[0] == 0) fail("SNP flit sent without a credit");
      if (rsp_out_valid && crd_out[1] == 0) fail("RSP flit sent without a credit");
      if (dat_out_valid && crd_out[2] == 0) fail("DAT flit sent without a credit");
      crd_out[0] = sat_credit(crd_out[0], snp_out_crd, snp_out_valid);
      crd_out[1] = sat_credit(crd_out[1], rsp_out_crd, rsp_out_valid);
      crd_out[2] = sat_credit(crd_out[2], dat_out_crd, dat_out_valid);

      // Completions go before snoops because a request without CompAck frees its tracker
      // with its last message, and the next transaction on the line may snoop in that cycle
      if (rsp_out_valid) take_rsp_out(rsp_out_flit);
      if (dat_out_valid) take_dat_out(dat_out_flit);
      if (snp_out_valid) take_snp_out(snp_out_flit);

      if (axi_awvalid && axi_awready) take_aw();
      if (axi_wvalid && axi_wready) take_w();
      if (axi_bvalid && axi_bready) take_b();
      if (axi_arvalid && axi_arready) take_ar();
      if (axi_rvalid && axi_rready) take_r();
      expire_grants();
      fence_tick();
      check_timers();
      check_bounds();
      sweep();
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

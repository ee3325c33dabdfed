// Directory pipeline issue stage and the op registers of P1 to P4.
// One op enters P1 per cycle, chosen from the init engine, back-invalidation and B-error
// restore passes, tracker passes, the new-request bypass and scrub passes. An op is held
// while an op to its set is in P1 to P4. Side ops replayed at P3 are kept here and retried,
// because their requesters drop a request once it is granted. Tracker passes come from
// registered readiness only, except for two single-entry ports that keep the atomic chain
// step short. The interlock state of every tracker is registered, so that the tracker sets
// stay off the P0 choice.
`include "vh_widths.vh"

module vh_trk_p0 #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // tracker passes
    input wire [`VH_TRK_N-1:0] ent_ready,
    input wire [`VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,
    input wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,

    // final pass of an atomic in the cycle its ALU result arrives
    input wire [`VH_TRK_N-1:0] ent_amo_ready,
    input wire                 amo_done_valid,
    input wire [`VH_TRK_W-1:0] amo_done_idx,

    // successor of a tracker whose last flit leaves now
    input  wire [`VH_TRK_N-1:0] ent_wait_ready,
    input  wire [`VH_TRK_N-1:0] ent_handoff_ready,
    input  wire [`VH_TRK_N-1:0] cam_has_succ,
    input  wire                 sent_valid,
    input  wire [`VH_TRK_W-1:0] sent_idx,
    input  wire [`VH_TRK_W-1:0] handoff_succ,
    output wire                 handoff_valid,

    // new request bypass. Every allocation raises alloc_valid, with its entry and line on
    // byp_idx and byp_sla, and only a request that may bypass raises byp_valid too.
    input wire                  alloc_valid,
    input wire                  byp_valid,
    input wire [ `VH_TRK_W-1:0] byp_idx,
    input wire [ `VH_SLA_W-1:0] byp_sla,
    input wire [`VH_NODE_W-1:0] byp_src,

    // side passes
    input  wire                     sf_p0_req_valid,
    input  wire [    `VH_OPK_W-1:0] sf_p0_req_kind,
    input  wire [     `VH_BI_W-1:0] sf_p0_req_bi,
    input  wire [    `VH_SLA_W-1:0] sf_p0_req_sla,
    input  wire                     ras_p0_req_valid,
    input  wire [        SET_W-1:0] ras_p0_req_set,
    input  wire                     mem_p0_req_valid,
    input  wire [`VH_WQ_SLOT_W-1:0] mem_p0_req_slot,
    input  wire [    `VH_SLA_W-1:0] mem_p0_req_sla,
    output wire                     trk_sf_p0_gnt,
    output wire                     trk_ras_p0_gnt,
    output wire                     trk_mem_p0_gnt,
    input  wire                     sf_bi_freed,

    // decision outcome for the op in P3
    input wire p3_replay,
    input wire sf_p3_bi_hit,

    output wire                 issue_valid,
    output wire [`VH_TRK_W-1:0] issue_idx,
    output wire                 byp_take,

    output reg                  dir_p1_valid,
    output reg [ `VH_OPK_W-1:0] dir_p1_kind,
    output reg [ `VH_SLA_W-1:0] dir_p1_sla,
    output reg [`VH_NODE_W-1:0] dir_p1_src,
    output reg [ `VH_TRK_W-1:0] p1_idx,
    output reg                  p2_valid,
    output reg [ `VH_OPK_W-1:0] p2_kind,
    output reg [ `VH_TRK_W-1:0] p2_idx,
    output reg [ `VH_SLA_W-1:0] p2_sla,
    output reg                  p3_valid,
    output reg [ `VH_OPK_W-1:0] p3_kind,
    output reg [ `VH_TRK_W-1:0] p3_idx,
    output reg [ `VH_SLA_W-1:0] p3_sla,
    output reg                  p4_valid,
    output reg [ `VH_OPK_W-1:0] p4_kind,
    output reg [ `VH_SLA_W-1:0] p4_sla,
    output reg                  dir_init_done,

    // copies of the P1 set, one per consumer group
    output reg [SET_W-1:0] dir_p1_set_sf_tag_a,
    output reg [SET_W-1:0] dir_p1_set_sf_tag_b,
    output reg [SET_W-1:0] dir_p1_set_sf_state,
    output reg [SET_W-1:0] dir_p1_set_sf_fwd,
    output reg [SET_W-1:0] dir_p1_set_llt,
    output reg [SET_W-1:0] dir_p1_set_excl,
    output reg [SET_W-1:0] dir_p1_set_pin
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;
  localparam [SET_W-1:0] SET_LAST = {SET_W{1'b1}};
  localparam [2:0] SIDE_BACKOFF = 3'd7;
  localparam [5:0] SCRUB_URGENT = 6'd63;

  // Set interlock. It compares against its own copies of the P1 to P4 ops, so that the huge
  // fan-out of dir_p1_sla and dir_p1_valid to the SF and LLC tag macros stays off the P0
  // choice. The copies differ from the originals (init ops are left out and a set is loaded
  // only with a valid op) so that synthesis does not merge them back. Leaving init ops out
  // is safe because nothing else issues before dir_init_done, which rises only after the
  // last init op has left P4.
  reg [      4:1] lock_valid;
  reg [SET_W-1:0] lock_p1_set;
  reg [SET_W-1:0] lock_p2_set;
  reg [SET_W-1:0] lock_p3_set;
  reg [SET_W-1:0] lock_p4_set;

  function busy_set;
    input [SET_W-1:0] set;
    begin
      busy_set = (lock_valid[1] && (lock_p1_set == set)) ||
          (lock_valid[2] && (lock_p2_set == set)) || (lock_valid[3] && (lock_p3_set == set)) ||
          (lock_valid[4] && (lock_p4_set == set));
    end
  endfunction

  // Tracker interlock. An entry set changes only with an allocation, so the compare of every
  // entry set with the set of an op is made once, as the op enters P1, and its result
  // moves along with the op. An entry allocated now takes its hits from the new line
  // instead. Only the register ent_busy then reaches the P0 choice.
  reg [N-1:0] hit_p1;
  reg [N-1:0] hit_p2;
  reg [N-1:0] hit_p3;
  reg [N-1:0] ent_busy;
  reg [N-1:0] hit_p1_next;
  reg [N-1:0] hit_p2_next;
  reg [N-1:0] hit_p3_next;
  reg [N-1:0] hit_p4_next;
  reg [N-1:0] fresh;

  wire [SET_W-1:0] alloc_set = byp_sla[SET_W-1:0];
  wire [SET_W-1:0] sel_set;
  wire sel_lock;
  wire alloc_hit_sel = sel_set == alloc_set;
  wire alloc_hit_p1 = lock_valid[1] && (lock_p1_set == alloc_set);
  wire alloc_hit_p2 = lock_valid[2] && (lock_p2_set == alloc_set);
  wire alloc_hit_p3 = lock_valid[3] && (lock_p3_set == alloc_set);

  integer i;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      fresh[i] = alloc_valid && (byp_idx == i[5:0]);
      hit_p1_next[i] = sel_lock &&
          (fresh[i] ? alloc_hit_sel : (sel_set == ent_sla_flat[i*37+:SET_W]));
      hit_p2_next[i] = fresh[i] ? alloc_hit_p1 : hit_p1[i];
      hit_p3_next[i] = fresh[i] ? alloc_hit_p2 : hit_p2[i];
      hit_p4_next[i] = fresh[i] ? alloc_hit_p3 : hit_p3[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p1   <= {N{1'b0}};
      hit_p2   <= {N{1'b0}};
      hit_p3   <= {N{1'b0}};
      ent_busy <= {N{1'b0}};
    end else begin
      hit_p1   <= hit_p1_next;
      hit_p2   <= hit_p2_next;
      hit_p3   <= hit_p3_next;
      ent_busy <= hit_p1_next | hit_p2_next | hit_p3_next | hit_p4_next;
    end
  end

  wire [N-1:0] ent_open = ent_ready & ~ent_busy;
  wire [N-1:0] amo_open = ent_amo_ready & ~ent_busy;

  wire amo_go = amo_done_valid && amo_open[amo_done_idx];
  wire [36:0] amo_sla = ent_sla_flat[amo_done_idx*37+:37];
  wire [6:0] amo_src = ent_src_flat[amo_done_idx*7+:7];

  // A tracker whose only wait is the report of its last flit leaving hands its line on in
  // the cycle the report arrives, and its successor issues in that cycle. The port starts
  // from the report index so that the leave arbiter stays off the P0 choice.
  wire succ_go = sent_valid && ent_handoff_ready[sent_idx] && cam_has_succ[sent_idx] &&
      !ent_busy[sent_idx] && ent_wait_ready[handoff_succ];
  wire [36:0] succ_sla = ent_sla_flat[handoff_succ*37+:37];
  wire [6:0] succ_src = ent_src_flat[handoff_succ*7+:7];
  assign handoff_valid = succ_go;

  // Held side passes
  reg bia_out;
  reg bia_held;
  reg [2:0] bia_bi;
  reg [36:0] bia_sla;
  reg [2:0] bia_wait;
  reg berr_out;
  reg berr_held;
  reg berr_bi_wait;
  reg berr_bi_freed;
  reg [4:0] berr_slot;
  reg [36:0] berr_sla;
  reg [2:0] berr_wait;
  reg [5:0] scrub_age;
  reg [SET_W-1:0] init_set;
  reg init_run;

  wire bia_go = bia_held && (bia_wait == 3'd0) && !busy_set(bia_sla[SET_W-1:0]);
  wire berr_ready = berr_held && !berr_bi_wait && (berr_wait == 3'd0);
  wire berr_go = berr_ready && !busy_set(berr_sla[SET_W-1:0]);
  wire sf_go = sf_p0_req_valid && !bia_out && !busy_set(sf_p0_req_sla[SET_W-1:0]);
  wire mem_go = mem_p0_req_valid && !berr_out && !busy_set(mem_p0_req_sla[SET_W-1:0]);
  wire scrub_go = ras_p0_req_valid && !busy_set(ras_p0_req_set);
  wire byp_go = byp_valid && !busy_set(byp_sla[SET_W-1:0]);

  wire [N-1:0] pool_gnt;
  wire [5:0] pool_idx;
  wire pool_any;

  // Choice, highest first
  wire sel_init = init_run;
  wire sel_bia = !sel_init && dir_init_done && bia_go;
  wire sel_berr = !sel_init && dir_init_done && !bia_go && berr_go;
  wire side_any = bia_go || berr_go;
  wire sel_sf = dir_init_done && !side_any && sf_go;
  wire sel_mem = dir_init_done && !side_any && !sf_go && mem_go;
  wire side_req = side_any || sf_go || mem_go;
  wire scrub_urgent = scrub_go && (scrub_age == SCRUB_URGENT);
  wire sel_scrub_hi = dir_init_done && !side_req && scrub_urgent;
  wire sel_amo = dir_init_done && !side_req && !scrub_urgent && amo_go;
  wire sel_succ = dir_init_done && !side_req && !scrub_urgent && !amo_go && succ_go;
  wire sel_pool = dir_init_done && !side_req && !scrub_urgent && !amo_go && !succ_go && pool_any;
  wire tracker_any = amo_go || succ_go || pool_any;
  wire sel_byp = dir_init_done && !side_req && !scrub_urgent && !tracker_any && byp_go;
  wire sel_scrub = sel_scrub_hi ||
      (dir_init_done && !side_req && !scrub_urgent && !tracker_any && !byp_go && scrub_go);

  // Pool arbiter. The open tracker that passed P0 longest ago goes first, so a tracker held by
  // the interlock keeps its place and every other tracker passes it at most once. A pair
  // order is shallower than a round-robin search. The op fields are an AND-OR over the
  // one-hot grant.
  localparam PAIR_N = N * (N - 1) / 2;
  reg [PAIR_N-1:0] pair_low_last;
  reg [PAIR_N-1:0] pair_low_last_next;
  reg [N-1:0] passed_onehot;
  integer c;
  integer d;
  integer pair_next;

  // The grant outputs come from the choice module, apart from the large fan-out of the
  // choice below into the op fields and the pair order, which would otherwise sit in front
  // of the output paths after mapping.
  vh_trk_p0_choice u_choice (
      .ent_open(ent_open),
      .pair_low_last(pair_low_last),
      .dir_init_done(dir_init_done),
      .bia_go(bia_go),
      .berr_go(berr_go),
      .sf_go(sf_go),
      .mem_go(mem_go),
      .scrub_go(scrub_go),
      .scrub_urgent(scrub_urgent),
      .amo_go(amo_go),
      .succ_go(succ_go),
      .byp_go(byp_go),
      .amo_done_idx(amo_done_idx),
      .handoff_succ(handoff_succ),
      .pool_gnt(pool_gnt),
      .pool_idx(pool_idx),
      .issue_valid(issue_valid),
      .issue_idx(issue_idx),
      .byp_take(byp_take),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .trk_ras_p0_gnt(trk_ras_p0_gnt)
  );

  assign pool_any = |ent_open;

  reg [36:0] pool_sla;
  reg [6:0] pool_src_node;
  integer k;
  always @* begin
    pool_sla = 37'd0;
    pool_src_node = 7'd0;
    for (k = 0; k < N; k = k + 1) begin
      pool_sla = pool_sla | ({37{pool_gnt[k]}} & ent_sla_flat[k*37+:37]);
      pool_src_node = pool_src_node | ({7{pool_gnt[k]}} & ent_src_flat[k*7+:7]);
    end
  end

  // Every tracker op that enters P1 moves its tracker to the back of the order
  always @* begin
    passed_onehot = sel_pool ? pool_gnt : {N{1'b0}};
    if (sel_amo) passed_onehot[amo_done_idx] = 1'b1;
    if (sel_succ) passed_onehot[handoff_succ] = 1'b1;
    if (sel_byp) passed_onehot[byp_idx] = 1'b1;
    pair_next = 0;
    for (c = 0; c < N; c = c + 1) begin
      for (d = c + 1; d < N; d = d + 1) begin
        if (passed_onehot[c]) pair_low_last_next[pair_next] = 1'b1;
        else if (passed_onehot[d]) pair_low_last_next[pair_next] = 1'b0;
        else pair_low_last_next[pair_next] = pair_low_last[pair_next];
        pair_next = pair_next + 1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_low_last <= {PAIR_N{1'b0}};
    else pair_low_last <= pair_low_last_next;
  end


  reg        sel_valid;
  reg [ 2:0] sel_kind;
  reg [ 5:0] sel_idx;
  reg [36:0] sel_sla;
  reg [ 6:0] sel_src;
  always @* begin
    sel_valid = 1'b1;
    sel_kind  = VH_OPK_REQ;
    sel_idx   = 6'd0;
    sel_sla   = 37'd0;
    sel_src   = 7'd0;
    if (sel_init) begin
      sel_kind = VH_OPK_INIT;
      sel_sla[SET_W-1:0] = init_set;
    end else if (sel_bia) begin
      sel_kind = VH_OPK_BIA;
      sel_idx  = {3'd0, bia_bi};
      sel_sla  = bia_sla;
    end else if (sel_berr) begin
      sel_kind = VH_OPK_BERR;
      sel_idx  = {1'b0, berr_slot};
      sel_sla  = berr_sla;
    end else if (sel_sf) begin
      sel_kind = sf_p0_req_kind;
      sel_idx  = {3'd0, sf_p0_req_bi};
      sel_sla  = sf_p0_req_sla;
    end else if (sel_mem) begin
      sel_kind = VH_OPK_BERR;
      sel_idx  = {1'b0, mem_p0_req_slot};
      sel_sla  = mem_p0_req_sla;
    end else if (sel_amo) begin
      sel_idx = amo_done_idx;
      sel_sla = amo_sla;
      sel_src = amo_src;
    end else if (sel_succ) begin
      sel_idx = handoff_succ;
      sel_sla = succ_sla;
      sel_src = succ_src;
    end else if (sel_pool) begin
      sel_idx = pool_idx;
      sel_sla = pool_sla;
      sel_src = pool_src_node;
    end else if (sel_byp) begin
      sel_idx = byp_idx;
      sel_sla = byp_sla;
      sel_src = byp_src;
    end else if (sel_scrub) begin
      sel_kind = VH_OPK_SCRUB;
      sel_sla[SET_W-1:0] = ras_p0_req_set;
    end else begin
      sel_valid = 1'b0;
    end
  end

  assign sel_set  = sel_sla[SET_W-1:0];
  assign sel_lock = sel_valid && !sel_init;

  // Op registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
      lock_valid <= 4'd0;
    end else begin
      dir_p1_valid <= sel_valid;
      p2_valid <= dir_p1_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
      lock_valid <= {lock_valid[3:1], sel_lock};
    end
  end

  always @(posedge clk) begin
    if (sel_valid) lock_p1_set <= sel_sla[SET_W-1:0];
    if (lock_valid[1]) lock_p2_set <= lock_p1_set;
    if (lock_valid[2]) lock_p3_set <= lock_p2_set;
    if (lock_valid[3]) lock_p4_set <= lock_p3_set;
  end

  // The P1 set drives the read address of every SF and LLC tag macro. Each consumer group
  // has its own copy, so that no flop carries more than about a hundred macro pins. The keep
  // attribute stops synthesis from merging the copies, which all load the same value.
  (* keep *)
  always @(posedge clk) dir_p1_sla <= sel_sla;

  (* keep *)
  always @(posedge clk) dir_p1_set_sf_tag_a <= sel_sla[SET_W-1:0];

  (* keep *)
  always @(posedge clk) dir_p1_set_sf_tag_b <= sel_sla[SET_W-1:0];

  (* keep *)
  always @(posedge clk) dir_p1_set_sf_state <= sel_sla[SET_W-1:0];

  (* keep *)
  always @(posedge clk) dir_p1_set_sf_fwd <= sel_sla[SET_W-1:0];

  (* keep *)
  always @(posedge clk) dir_p1_set_llt <= sel_sla[SET_W-1:0];

  (* keep *)
  always @(posedge clk) dir_p1_set_excl <= sel_sla[SET_W-1:0];

  (* keep *)
  always @(posedge clk) dir_p1_set_pin <= sel_sla[SET_W-1:0];

  always @(posedge clk) begin
    dir_p1_kind <= sel_kind;
    dir_p1_src <= sel_src;
    p1_idx <= sel_idx;
    p2_kind <= dir_p1_kind;
    p2_idx <= p1_idx;
    p2_sla <= dir_p1_sla;
    p3_kind <= p2_kind;
    p3_idx <= p2_idx;
    p3_sla <= p2_sla;
    p4_kind <= p3_kind;
    p4_sla <= p3_sla;
  end

  // Init engine writes every set once after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_run <= 1'b1;
      init_set <= {SET_W{1'b0}};
      dir_init_done <= 1'b0;
    end else begin
      if (init_run) begin
        init_set <= init_set + 1'b1;
        if (init_set == SET_LAST) init_run <= 1'b0;
      end
      if (p4_valid && (p4_kind == VH_OPK_INIT) && (p4_sla[SET_W-1:0] == SET_LAST))
        dir_init_done <= 1'b1;
    end
  end

  // Side passes: one of each kind in flight, a replay is kept and retried after a pause.
  // A restore whose line is in the back-invalidation buffer is retried only once an entry
  // has freed. A free seen while the pass was in flight counts too, because the P3 check
  // may predate it.
  wire p3_bia = p3_valid && ((p3_kind == VH_OPK_BIA) || (p3_kind == VH_OPK_BIR));
  wire p3_berr = p3_valid && (p3_kind == VH_OPK_BERR);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bia_out <= 1'b0;
      bia_held <= 1'b0;
      bia_wait <= 3'd0;
      berr_out <= 1'b0;
      berr_held <= 1'b0;
      berr_wait <= 3'd0;
      berr_bi_wait <= 1'b0;
      berr_bi_freed <= 1'b0;
      scrub_age <= 6'd0;
    end else begin
      if (sel_sf) bia_out <= 1'b1;
      if (sel_bia) bia_held <= 1'b0;
      if (bia_wait != 3'd0) bia_wait <= bia_wait - 1'b1;
      if (p3_bia) begin
        if (p3_replay) begin
          bia_held <= 1'b1;
          bia_wait <= SIDE_BACKOFF;
        end else begin
          bia_out <= 1'b0;
        end
      end

      if (sel_mem) berr_out <= 1'b1;
      if (sel_berr) berr_held <= 1'b0;
      if (berr_wait != 3'd0) berr_wait <= berr_wait - 1'b1;
      if (sel_mem || sel_berr) berr_bi_freed <= sf_bi_freed;
      else if (sf_bi_freed) berr_bi_freed <= 1'b1;
      if (sf_bi_freed) berr_bi_wait <= 1'b0;
      if (p3_berr) begin
        if (p3_replay) begin
          berr_held <= 1'b1;
          berr_wait <= SIDE_BACKOFF;
          berr_bi_wait <= sf_p3_bi_hit && !berr_bi_freed && !sf_bi_freed;
        end else begin
          berr_out <= 1'b0;
        end
      end

      if (!ras_p0_req_valid || sel_scrub) scrub_age <= 6'd0;
      else if (scrub_age != SCRUB_URGENT) scrub_age <= scrub_age + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (p3_bia && p3_replay) begin
      bia_bi  <= p3_idx[2:0];
      bia_sla <= p3_sla;
    end
    if (p3_berr && p3_replay) begin
      berr_slot <= p3_idx[4:0];
      berr_sla  <= p3_sla;
    end
  end

endmodule

// Snoop filter checks
`default_nettype none
module vh_sf_pipe_chk #(
    parameter SET_W = 10
) (
    input wire             clk,
    input wire             rst_n,
    input wire [     15:0] dir_p2_pin_sf,
    input wire             dir_p4_valid,
    input wire [     36:0] dir_p4_sla,
    input wire [      1:0] dir_p4_sf_op,
    input wire             sf_p3_hit,
    input wire [      3:0] sf_p3_way,
    input wire             sf_p3_alloc_ok,
    input wire             sf_p3_victim_valid,
    input wire             p3_valid,
    input wire [     15:0] p3_hitv,
    input wire [     15:0] p3_state_ue,
    input wire [     15:0] p3_tag_ue,
    input wire             p4_valid,
    input wire [SET_W-1:0] p4_set,
    input wire [      3:0] p4_way,
    input wire             p4_op_live,
    input wire             p4_re,
    input wire [      3:0] p4_re_way,
    input wire [      1:0] re_new_sf_state,
    input wire [      4:0] re_new_sf_owner,
    input wire             re_new_sf_unconfirmed,
    input wire [      1:0] p4_re_state,
    input wire [      4:0] p4_re_owner,
    input wire             pipe_p4_we,
    input wire             p4_rec,
    input wire             ins_re,
    input wire             ins_alloc
);

  localparam [1:0] AOP_ALLOC = 2'd2;
  localparam [1:0] SF_S = 2'd1;
  localparam [1:0] SF_I = 2'd0;
  localparam [1:0] SF_U = 2'd2;
  localparam [1:0] SF_O = 2'd3;

  // Pins of the op now in P3 and P4
  reg [15:0] pin_p3;
  reg [15:0] pin_p4;

  always @(posedge clk) begin
    pin_p3 <= dir_p2_pin_sf;
    pin_p4 <= pin_p3;
  end

  // Row writes, made in the cycle after P4
  a_write_at_p4 :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_p4_we |-> p4_valid);

  a_p4_same_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_valid |-> (p4_valid && dir_p4_sla[SET_W-1:0] == p4_set));

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid |-> $onehot0(p3_hitv));

  // Several P3 outputs are not qualified by p3_valid, so a bubble must carry no hit or lost word
  a_p3_bubble_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !p3_valid |-> (p3_hitv == 16'd0 && p3_state_ue == 16'd0 && p3_tag_ue == 16'd0));

  // Pinned ways
  a_p3_victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_valid && !sf_p3_hit && sf_p3_alloc_ok) |-> !pin_p3[sf_p3_way]);

  a_p3_victim_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) sf_p3_victim_valid |-> sf_p3_alloc_ok);

  a_alloc_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p4_op_live && dir_p4_sf_op == AOP_ALLOC) |-> !pin_p4[p4_way]);

  a_reinstall_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) p4_re |-> !pin_p4[p4_re_way]);

  // A reinstall names no owner that the evicted line did not name, in the state it had
  a_reinstall_owner_evicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p4_re && (re_new_sf_state == SF_U || re_new_sf_state == SF_O)) |->
      (re_new_sf_state == p4_re_state && re_new_sf_owner == p4_re_owner));

  // Cores put back without an answer leave the line unconfirmed
  a_reinstall_unconfirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      p4_re |-> (re_new_sf_unconfirmed == (re_new_sf_state != SF_I)));

  // One back-invalidation insert per cycle
  a_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({p4_rec, ins_re, ins_alloc}));

endmodule

// Snoop filter handshakes
module vh_sf_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        sf_snp_job_valid,
    input wire        snp_sf_job_ready,
    input wire [ 2:0] sf_snp_job_bi,
    input wire [ 1:0] sf_snp_job_gen,
    input wire [41:0] sf_snp_job_line,
    input wire [31:0] sf_snp_job_vec,
    input wire        sf_p0_req_valid,
    input wire [ 2:0] sf_p0_req_kind,
    input wire [ 2:0] sf_p0_req_bi,
    input wire [36:0] sf_p0_req_sla,
    input wire        trk_sf_p0_gnt
);

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_snp_job_valid && !snp_sf_job_ready) |=> (sf_snp_job_valid && $stable(
      sf_snp_job_bi
  ) && $stable(
      sf_snp_job_gen
  ) && $stable(
      sf_snp_job_line
  ) && $stable(
      sf_snp_job_vec
  )));

  a_job_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_snp_job_valid |-> (sf_snp_job_vec != 32'd0));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_p0_req_valid && !trk_sf_p0_gnt) |=> (sf_p0_req_valid && $stable(
      sf_p0_req_kind
  ) && $stable(
      sf_p0_req_bi
  ) && $stable(
      sf_p0_req_sla
  )));

endmodule

// Entry occupancy and generation checks
module vh_sf_bi_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [ 7:0] ent_busy,
    input wire [ 7:0] ent_idle,
    input wire [ 7:0] ent_close_pend,
    input wire [ 7:0] ent_named,
    input wire [ 7:0] ent_dhome,
    input wire [ 7:0] ent_lost,
    input wire [ 7:0] ent_dirty,
    input wire        bi_look_reinstall,
    input wire [ 2:0] bi_look_reinstall_idx,
    input wire [ 1:0] bi_look_reinstall_state,
    input wire [ 7:0] ent_ev_pend,
    input wire [ 7:0] ent_waiting,
    input wire [15:0] ent_gen,
    input wire        bi_ins_valid,
    input wire [ 2:0] bi_ins_idx,
    input wire [ 1:0] bi_ins_gen,
    input wire        bi_re_done,
    input wire [ 2:0] bi_re_idx,
    input wire        sf_snp_job_valid,
    input wire [ 2:0] sf_snp_job_bi,
    input wire        sf_p0_req_valid,
    input wire [ 2:0] sf_p0_req_kind,
    input wire [ 2:0] sf_p0_req_bi,
    input wire        sf_dbuf_close_valid,
    input wire [ 2:0] sf_dbuf_close_bi,
    input wire        sf_dbuf_arm_valid,
    input wire [ 2:0] sf_dbuf_arm_bi,
    input wire [ 1:0] sf_dbuf_arm_gen,
    input wire        snp_sf_job_ready,
    input wire [ 1:0] sf_snp_job_gen,
    input wire [31:0] sf_snp_job_vec,
    input wire        snp_sf_done_valid,
    input wire [ 2:0] snp_sf_done_bi,
    input wire [31:0] snp_sf_done_unanswered,
    input wire [31:0] snp_sf_done_owed,
    input wire        snp_sf_late_valid,
    input wire [ 2:0] snp_sf_late_bi,
    input wire [ 1:0] snp_sf_late_gen,
    input wire [ 4:0] snp_sf_late_core,
    input wire [31:0] fence_cores
);

  localparam [2:0] OPK_BIA = 3'd1;
  localparam [2:0] OPK_BIR = 3'd5;

  // An insert takes a free entry, or the idle entry whose reinstall is done in the same cycle
  wire recycle = bi_ins_valid && ent_busy[bi_ins_idx];

  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      recycle |-> (ent_idle[bi_ins_idx] && bi_re_done && bi_re_idx == bi_ins_idx));

  // An entry keeps its line until its timeout has gone to the log
  a_insert_logged :
  assert property (@(posedge clk) disable iff (!rst_n) bi_ins_valid |-> !ent_ev_pend[bi_ins_idx]);

  // A reinstall request is never made during the entry's backoff
  reg [7:0] waiting_last;
  reg req_last;

  always @(posedge clk) begin
    waiting_last <= ent_waiting;
    req_last <= sf_p0_req_valid;
  end

  a_req_after_backoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_p0_req_valid && !req_last && sf_p0_req_kind == OPK_BIR) |->
      !waiting_last[sf_p0_req_bi]);

  a_job_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_snp_job_valid |-> ent_busy[sf_snp_job_bi]);

  // A reinstall request may outlive its entry when another op in the set does the reinstall
  a_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_p0_req_valid && sf_p0_req_kind == OPK_BIA) |-> ent_busy[sf_p0_req_bi]);

  a_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_p0_req_valid |-> (sf_p0_req_kind == OPK_BIA || sf_p0_req_kind == OPK_BIR));

  // Close pulses, one per closed buffer
  a_close_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_dbuf_close_valid |-> ent_busy[sf_dbuf_close_bi]);

  a_close_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_dbuf_close_valid |-> !ent_close_pend[sf_dbuf_close_bi]);

  // A buffer armed for the owner is closed only on data promised home, so an owner that
  // answered with dhome clear is never filled with poison
  a_close_named_promised :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_dbuf_close_valid && ent_named[sf_dbuf_close_bi]) |-> ent_dhome[sf_dbuf_close_bi]);

  // An owner is handed to a reinstall only after its data run closed with the line poisoned
  a_reinstall_owner_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bi_look_reinstall && bi_look_reinstall_state[1]) |->
      (ent_lost[bi_look_reinstall_idx] && ent_dirty[bi_look_reinstall_idx]));

  a_arm_after_insert :
  assert property (@(posedge clk) disable iff (!rst_n) sf_dbuf_arm_valid |-> ($past(
      bi_ins_valid
  ) && $past(
      bi_ins_idx
  ) == sf_dbuf_arm_bi && ent_gen[sf_dbuf_arm_bi*2+:2] == sf_dbuf_arm_gen));

  // Cores that may still answer an ended job, by entry and generation. The generation comes
  // from the job as the snoop engine took it. The fence cancels a core's debts, and a job may
  // then name the fenced core again because the snoop engine answers for it.
  wire job_take = sf_snp_job_valid && snp_sf_job_ready;
  reg [1:0] job_gen[8];
  reg [31:0] owed[32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < 32; u++) owed[u] <= 32'd0;
    end else begin
      for (int u = 0; u < 32; u++) begin
        bit [31:0] heard;
        bit [31:0] added;
        heard = (snp_sf_late_valid && {snp_sf_late_bi, snp_sf_late_gen} == u[4:0]) ?
            32'd1 << snp_sf_late_core : 32'd0;
        added = (snp_sf_done_valid && {snp_sf_done_bi, job_gen[snp_sf_done_bi]} == u[4:0]) ?
            snp_sf_done_owed : 32'd0;
        owed[u] <= (owed[u] | added) & ~heard & ~fence_cores;
      end
    end
  end

  always @(posedge clk) if (job_take) job_gen[sf_snp_job_bi] <= sf_snp_job_gen;

  // A core owes only what it was sent and never answered
  a_owed_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_sf_done_valid |-> (snp_sf_done_owed & ~snp_sf_done_unanswered) == 32'd0);

  // A job never snoops a core that may still answer an earlier job of the same entry and
  // generation, so no late SnpResp can be taken as an answer to it
  a_job_skips_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take |-> (owed[{sf_snp_job_bi, sf_snp_job_gen}] & sf_snp_job_vec) == 32'd0);

  genvar gi;
  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_ent
      a_take_by_insert :
      assert property (@(posedge clk) disable iff (!rst_n) (!$past(
          ent_busy[gi]
      ) && ent_busy[gi]) |-> ($past(
          bi_ins_valid
      ) && $past(
          bi_ins_idx
      ) == gi));

      reg was_busy;
      reg was_inserted;

      always @(posedge clk) begin
        was_busy <= ent_busy[gi];
        was_inserted <= bi_ins_valid && (bi_ins_idx == gi);
      end

      // A freed entry steps its generation, and an insert sets the one chosen for it
      wire step = was_busy && !ent_busy[gi] && !was_inserted;

      a_gen_on_insert :
      assert property (@(posedge clk) disable iff (!rst_n) was_inserted |-> (ent_gen[gi*2+:2] ==
          $past(
          bi_ins_gen
      )));

      a_gen_on_free :
      assert property (@(posedge clk) disable iff (!rst_n) step |-> (ent_gen[gi*2+:2] == $past(
          ent_gen[gi*2+:2]
      ) + 2'd1));

      a_gen_stable :
      assert property (@(posedge clk) disable iff (!rst_n) (!step && !was_inserted) |->
          (ent_gen[gi*2+:2] == $past(
          ent_gen[gi*2+:2]
      )));
    end
  endgenerate

endmodule

bind vh_sf_pipe vh_sf_pipe_chk #(
    .SET_W(SET_W)
) u_vh_sf_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dir_p2_pin_sf(dir_p2_pin_sf),
    .dir_p4_valid(dir_p4_valid),
    .dir_p4_sla(dir_p4_sla),
    .dir_p4_sf_op(dir_p4_sf_op),
    .sf_p3_hit(sf_p3_hit),
    .sf_p3_way(sf_p3_way),
    .sf_p3_alloc_ok(sf_p3_alloc_ok),
    .sf_p3_victim_valid(sf_p3_victim_valid),
    .p3_valid(p3_valid),
    .p3_hitv(p3_hitv),
    .p3_state_ue(p3_state_ue),
    .p3_tag_ue(p3_tag_ue),
    .p4_valid(p4_valid),
    .p4_set(p4_set),
    .p4_way(p4_way),
    .p4_op_live(p4_op_live),
    .p4_re(p4_re),
    .p4_re_way(p4_re_way),
    .re_new_sf_state(re_new_state[SD_ST_LSB+:2]),
    .re_new_sf_owner(re_new_state[SD_OWN_LSB+:5]),
    .re_new_sf_unconfirmed(re_new_state[SD_UNC_BIT]),
    .p4_re_state(p4_re_state),
    .p4_re_owner(p4_re_owner),
    .pipe_p4_we(pipe_p4_we),
    .p4_rec(p4_rec),
    .ins_re(ins_re),
    .ins_alloc(ins_alloc)
);

bind vh_sf vh_sf_chk u_vh_sf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sf_snp_job_valid(sf_snp_job_valid),
    .snp_sf_job_ready(snp_sf_job_ready),
    .sf_snp_job_bi(sf_snp_job_bi),
    .sf_snp_job_gen(sf_snp_job_gen),
    .sf_snp_job_line(sf_snp_job_line),
    .sf_snp_job_vec(sf_snp_job_vec),
    .sf_p0_req_valid(sf_p0_req_valid),
    .sf_p0_req_kind(sf_p0_req_kind),
    .sf_p0_req_bi(sf_p0_req_bi),
    .sf_p0_req_sla(sf_p0_req_sla),
    .trk_sf_p0_gnt(trk_sf_p0_gnt)
);

bind vh_sf_bi vh_sf_bi_chk u_vh_sf_bi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ent_busy(ent_busy),
    .ent_idle(ent_idle),
    .ent_close_pend(ent_close_pend),
    .ent_named(ent_named),
    .ent_dhome(ent_dhome),
    .ent_lost(ent_lost),
    .ent_dirty(ent_dirty),
    .bi_look_reinstall(bi_look_reinstall),
    .bi_look_reinstall_idx(bi_look_reinstall_idx),
    .bi_look_reinstall_state(bi_look_reinstall_state),
    .ent_ev_pend(ent_ev_pend),
    .ent_waiting(ent_waiting),
    .ent_gen({
      ent_gen[7], ent_gen[6], ent_gen[5], ent_gen[4], ent_gen[3], ent_gen[2], ent_gen[1], ent_gen[0]
    }),
    .bi_ins_valid(bi_ins_valid),
    .bi_ins_idx(bi_ins_idx),
    .bi_ins_gen(bi_ins_gen),
    .bi_re_done(bi_re_done),
    .bi_re_idx(bi_re_idx),
    .sf_snp_job_valid(sf_snp_job_valid),
    .sf_snp_job_bi(sf_snp_job_bi),
    .sf_p0_req_valid(sf_p0_req_valid),
    .sf_p0_req_kind(sf_p0_req_kind),
    .sf_p0_req_bi(sf_p0_req_bi),
    .sf_dbuf_close_valid(sf_dbuf_close_valid),
    .sf_dbuf_close_bi(sf_dbuf_close_bi),
    .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
    .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
    .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
    .snp_sf_job_ready(snp_sf_job_ready),
    .sf_snp_job_gen(sf_snp_job_gen),
    .sf_snp_job_vec(sf_snp_job_vec),
    .snp_sf_done_valid(snp_sf_done_valid),
    .snp_sf_done_bi(snp_sf_done_bi),
    .snp_sf_done_unanswered(snp_sf_done_unanswered),
    .snp_sf_done_owed(snp_sf_done_owed),
    .snp_sf_late_valid(snp_sf_late_valid),
    .snp_sf_late_bi(snp_sf_late_bi),
    .snp_sf_late_gen(snp_sf_late_gen),
    .snp_sf_late_core(snp_sf_late_core),
    .fence_cores(fence_cores)
);

// Back-invalidation HTIDs against the cores that still owe them, from the flits at the slice's
// ports. The rule is kept by the SF's choice of entry and generation, so it holds only with the
// SF and the snoop engine together.
module vh_sf_bi_owed_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        snp_egr_valid,
    input wire [83:0] snp_egr_flit,
    input wire        egr_snp_ready,
    input wire        ing_rsp_valid,
    input wire [45:0] ing_rsp_flit
);

  localparam [3:0] SNP_CLEAN_INVALID = 4'h7;
  localparam [3:0] RSP_SNP_RESP = 4'h1;

  wire [3:0] snp_opc = snp_egr_flit[3:0];
  wire [6:0] snp_tgt = snp_egr_flit[17:11];
  wire [8:0] snp_htid = snp_egr_flit[26:18];
  wire [3:0] rsp_opc = ing_rsp_flit[3:0];
  wire [6:0] rsp_src = ing_rsp_flit[10:4];
  wire [8:0] rsp_htid = ing_rsp_flit[34:26];

  wire bi_sent = snp_egr_valid && egr_snp_ready && snp_opc == SNP_CLEAN_INVALID;
  wire bi_heard = ing_rsp_valid && rsp_opc == RSP_SNP_RESP && rsp_htid[8] && rsp_src < 7'd32;

  // Cores sent a SnpCleanInvalid and not yet heard, by entry and generation
  logic [31:0] owes[32];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < 32; u++) owes[u] <= '0;
    end else begin
      for (int u = 0; u < 32; u++) begin
        logic [31:0] next;
        next = owes[u];
        if (bi_heard && {rsp_htid[2:0], rsp_htid[7:6]} == u[4:0]) next[rsp_src[4:0]] = 1'b0;
        if (bi_sent && {snp_htid[2:0], snp_htid[7:6]} == u[4:0]) next[snp_tgt[4:0]] = 1'b1;
        owes[u] <= next;
      end
    end
  end

  a_bi_snoop_unowed :
  assert property (@(posedge clk) disable iff (!rst_n) bi_sent |-> !owes[{
    snp_htid[2:0], snp_htid[7:6]
  }][snp_tgt[4:0]]);

endmodule

bind vh_home vh_sf_bi_owed_chk u_bi_owed_chk (
    .clk(clk),
    .rst_n(rst_n),
    .snp_egr_valid(snp_egr_valid),
    .snp_egr_flit(snp_egr_flit),
    .egr_snp_ready(egr_snp_ready),
    .ing_rsp_valid(ing_rsp_valid),
    .ing_rsp_flit(ing_rsp_flit)
);

`default_nettype wire

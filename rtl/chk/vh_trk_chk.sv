// Tracker checks: line ownership, chains, set interlock, pins, handshakes and lifetime
`default_nettype none
module vh_trk_chk #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire       arb_trk_alloc_valid,
    input wire [5:0] arb_trk_alloc_idx,
    input wire       trk_arb_free_valid,
    input wire [5:0] trk_arb_free_idx,

    input wire [     63:0] ent_live,
    input wire [     63:0] ent_owned,
    input wire [64*37-1:0] ent_sla_flat,
    input wire [     63:0] cam_wait,
    input wire [     36:0] alloc_sla,
    input wire             alloc_wait,
    input wire             wake_valid,
    input wire [      5:0] wake_idx,
    input wire             leave_valid,
    input wire [      5:0] leave_idx,

    input wire        dir_p1_valid,
    input wire [ 2:0] dir_p1_kind,
    input wire [36:0] dir_p1_sla,
    input wire [ 5:0] p1_idx,
    input wire        p2_valid,
    input wire [36:0] p2_sla,
    input wire        p3_valid,
    input wire [36:0] p3_sla,
    input wire        p4_valid,
    input wire [36:0] p4_sla,

    input wire        dec_p3_write,
    input wire [ 1:0] dec_p3_sf_op,
    input wire [ 1:0] dec_p3_sf_state,
    input wire [ 1:0] dec_p3_llt_op,
    input wire [ 3:0] sf_p3_way,
    input wire        sf_p3_bi_hit,
    input wire [ 3:0] llt_p3_way,
    input wire [15:0] dir_p2_pin_sf,
    input wire [15:0] dir_p2_pin_llt,

    input wire [2:0] p3_kind,
    input wire [5:0] p3_idx,
    input wire [4:0] ent_p3_opcode,
    input wire [1:0] ent_p3_step,
    input wire       ent_p3_data_home,
    input wire       ent_p3_passed_dirty,
    input wire       ent_p3_mark_forward,
    input wire       ent_p3_mark_read_unique,
    input wire       dec_p3_header_valid,
    input wire [2:0] dec_p3_header_state,
    input wire       dec_p3_snoop_valid,
    input wire [3:0] dec_p3_snoop_opcode,
    input wire       dec_p3_excl_set,
    input wire       dec_p3_excl_clear,
    input wire       dec_p3_write_queue_valid,
    input wire       dec_p3_write_queue_notify,
    input wire       mem_trk_wr_done_valid,
    input wire [5:0] mem_trk_wr_done_trk,
    input wire       mem_trk_wr_done_err,
    input wire       trk_timeout_valid,
    input wire [5:0] trk_timeout_idx,
    input wire       p0_restore_held,
    input wire       p0_restore_bi_wait,
    input wire       p0_restore_issue,

    input wire        dir_p4_valid,
    input wire        dir_p4_snp_valid,
    input wire [ 8:0] dir_p4_snp_htid,
    input wire [63:0] snp_trk_owed,
    input wire        dir_p4_lld_rd_valid,
    input wire        dir_p4_lld_wr_valid,
    input wire        dir_p4_wq_valid,
    input wire        dir_p4_mem_rd_valid,
    input wire [ 1:0] dir_p4_sf_op,
    input wire [ 1:0] dir_p4_llt_op,
    input wire        dir_p4_restore_drop_valid,

    input wire       trk_cmp_rsp_valid,
    input wire       cmp_trk_rsp_ready,
    input wire [3:0] trk_cmp_rsp_opc,
    input wire [8:0] trk_cmp_rsp_htid,
    input wire [5:0] trk_cmp_rsp_trk,
    input wire       trk_cmp_dat_valid,
    input wire       cmp_trk_dat_ready,
    input wire [5:0] trk_cmp_dat_trk,
    input wire       dir_init_done,

    input wire [63:0] cam_held,
    input wire [63:0] left_unsent
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;
  localparam [1:0] AOP_ALLOC = 2'd2;

  // One owner per line and chain order. Ownership is checked when an entry becomes owner,
  // at allocation without an older match or when its predecessor hands the line on.
  reg [31:0] cycle;
  reg [31:0] stamp[0:N-1];
  reg two_owners;
  reg bad_chain;
  wire new_owner = (arb_trk_alloc_valid && !alloc_wait) || wake_valid;
  wire [5:0] owner_idx = wake_valid ? wake_idx : arb_trk_alloc_idx;
  wire [36:0] owner_sla = wake_valid ? ent_sla_flat[wake_idx*37+:37] : alloc_sla;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 32'd0;
      for (i = 0; i < N; i = i + 1) stamp[i] <= 32'd0;
    end else begin
      cycle <= cycle + 1;
      if (arb_trk_alloc_valid) stamp[arb_trk_alloc_idx] <= cycle;
    end
  end

  always @* begin
    two_owners = 1'b0;
    bad_chain  = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (new_owner && ent_owned[i] && !cam_wait[i] && (i[5:0] != owner_idx) &&
          !(leave_valid && (leave_idx == i[5:0])) && (ent_sla_flat[i*37+:37] == owner_sla))
        two_owners = 1'b1;
      if (wake_valid && ent_owned[i] && cam_wait[i] && (i[5:0] != wake_idx) &&
          (ent_sla_flat[i*37+:37] == owner_sla) && (stamp[i] < stamp[wake_idx]))
        bad_chain = 1'b1;
    end
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !two_owners);

  a_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_chain);

  a_wake_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid |-> (ent_owned[wake_idx] && cam_wait[wake_idx]));

  // Only the owner of a line hands it on
  a_leave_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_valid |-> (ent_owned[leave_idx] && !cam_wait[leave_idx]));

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_trk_alloc_valid |-> !ent_live[arb_trk_alloc_idx]);

  a_alloc_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) arb_trk_alloc_valid |-> dir_init_done);

  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_arb_free_valid |-> !ent_live[trk_arb_free_idx]);

  // Set interlock: the ops in P1 to P4 touch four different sets
  wire [SET_W-1:0] s1 = dir_p1_sla[SET_W-1:0];
  wire [SET_W-1:0] s2 = p2_sla[SET_W-1:0];
  wire [SET_W-1:0] s3 = p3_sla[SET_W-1:0];
  wire [SET_W-1:0] s4 = p4_sla[SET_W-1:0];
  wire same_set = (dir_p1_valid && p2_valid && (s1 == s2)) ||
      (dir_p1_valid && p3_valid && (s1 == s3)) || (dir_p1_valid && p4_valid && (s1 == s4)) ||
      (p2_valid && p3_valid && (s2 == s3)) || (p2_valid && p4_valid && (s2 == s4)) ||
      (p3_valid && p4_valid && (s3 == s4));

  a_set_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) !same_set);

  // A pinned way is never the victim of an allocation
  reg [15:0] pin_sf_p3;
  reg [15:0] pin_llt_p3;
  always @(posedge clk) begin
    pin_sf_p3  <= dir_p2_pin_sf;
    pin_llt_p3 <= dir_p2_pin_llt;
  end

  a_sf_pin_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && (dec_p3_sf_op == AOP_ALLOC)) |-> !pin_sf_p3[sf_p3_way]);

  a_llt_pin_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && (dec_p3_llt_op == AOP_ALLOC)) |-> !pin_llt_p3[llt_p3_way]);

  // P4 commands only with a written op
  a_p4_cmd_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dir_p4_snp_valid || dir_p4_lld_rd_valid || dir_p4_lld_wr_valid || dir_p4_wq_valid ||
       dir_p4_mem_rd_valid || (dir_p4_sf_op != 2'd0) || (dir_p4_llt_op != 2'd0))
      |-> dir_p4_valid);

  // Exclusive monitors against unique grants
  wire p3_req = p3_kind == VH_OPK_REQ;
  wire p3_read = p3_req && ((ent_p3_opcode == VH_REQ_RD_SHARED) || (ent_p3_opcode == VH_REQ_EXCL_LOAD) ||
      (ent_p3_opcode == VH_REQ_PREFETCH));

  a_unique_read_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && p3_read && dec_p3_header_valid && (dec_p3_header_state == VH_ST_UC)) |-> dec_p3_excl_clear);

  a_excl_load_keeps_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && p3_req && (ent_p3_opcode == VH_REQ_EXCL_LOAD) && dec_p3_excl_clear) |-> dec_p3_excl_set);

  // Marks from the lookup belong only to requests that can be forwarded or handled as ReadUnique
  wire p3_unique = (ent_p3_opcode == VH_REQ_RD_UNIQUE) || (ent_p3_opcode == VH_REQ_UPGRADE) ||
      (ent_p3_opcode == VH_REQ_EXCL_STORE);

  a_ru_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_valid && p3_req && ent_p3_mark_read_unique) |-> p3_unique);

  a_fwd_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_valid && p3_req && ent_p3_mark_forward) |-> (p3_read || p3_unique));

  a_excl_store_not_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && p3_req && (ent_p3_opcode == VH_REQ_EXCL_STORE) && dec_p3_snoop_valid)
      |-> (dec_p3_snoop_opcode != VH_SNP_UNIQUE_FWD));

  // After a B error on the write of its owner's data, or a timeout while it waits for the B,
  // a CleanShared makes one more pass before its Comp, and the restore pass of the failed
  // write waits until the tracker has freed. Either one missing leaves the owner's clean copy
  // as the only good one.
  reg [N-1:0] notify_wrote;
  reg [N-1:0] clean_waiting;
  reg [N-1:0] clean_failed;
  reg [N-1:0] write_failed;
  wire notify_write = dec_p3_write && (p3_kind == VH_OPK_REQ) && dec_p3_write_queue_valid &&
      dec_p3_write_queue_notify;
  wire clean_commit_write = notify_write && (ent_p3_opcode == VH_REQ_CLEAN_SHARED) &&
      (ent_p3_step == 2'd1);
  wire comp_taken = trk_cmp_rsp_valid && cmp_trk_rsp_ready && (trk_cmp_rsp_opc == VH_RSP_COMP) &&
      !trk_cmp_rsp_htid[8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notify_wrote  <= {N{1'b0}};
      clean_waiting <= {N{1'b0}};
      clean_failed  <= {N{1'b0}};
      write_failed  <= {N{1'b0}};
    end else begin
      if (notify_write) notify_wrote[p3_idx] <= 1'b1;
      if (clean_commit_write) clean_waiting[p3_idx] <= 1'b1;
      if (dec_p3_write && (p3_kind == VH_OPK_REQ)) clean_failed[p3_idx] <= 1'b0;
      if (trk_timeout_valid && clean_waiting[trk_timeout_idx]) begin
        clean_waiting[trk_timeout_idx] <= 1'b0;
        clean_failed[trk_timeout_idx]  <= 1'b1;
      end
      if (mem_trk_wr_done_valid) clean_waiting[mem_trk_wr_done_trk] <= 1'b0;
      if (mem_trk_wr_done_valid && mem_trk_wr_done_err) begin
        if (notify_wrote[mem_trk_wr_done_trk]) write_failed[mem_trk_wr_done_trk] <= 1'b1;
        if (clean_waiting[mem_trk_wr_done_trk]) clean_failed[mem_trk_wr_done_trk] <= 1'b1;
      end
      if (arb_trk_alloc_valid) begin
        notify_wrote[arb_trk_alloc_idx]  <= 1'b0;
        clean_waiting[arb_trk_alloc_idx] <= 1'b0;
        clean_failed[arb_trk_alloc_idx]  <= 1'b0;
        write_failed[arb_trk_alloc_idx]  <= 1'b0;
      end
    end
  end

  reg restore_early;
  always @* begin
    restore_early = 1'b0;
    for (i = 0; i < N; i = i + 1)
    if (write_failed[i] && ent_live[i] && (ent_sla_flat[i*37+:37] == p3_sla)) restore_early = 1'b1;
  end

  a_clean_berr_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_taken |-> !clean_failed[trk_cmp_rsp_trk]);

  a_restore_after_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_valid && (p3_kind == VH_OPK_BERR)) |-> !restore_early);

  // Dirty data that an owner sends home for a CleanShared is written to memory, also when part
  // of it was closed as missing, because the owner keeps the line only clean
  a_clean_dirty_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && (p3_kind == VH_OPK_REQ) && (ent_p3_opcode == VH_REQ_CLEAN_SHARED) &&
       (ent_p3_step == 2'd1) && ent_p3_data_home && ent_p3_passed_dirty)
      |-> (dec_p3_write_queue_valid && dec_p3_write_queue_notify));

  // The recall pass of a CleanShared (its only pass at step 3) never leaves an owner, so a core
  // that kept the line through the SnpUnique is a sharer and the restore puts the line back
  a_recall_no_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_p3_write && (p3_kind == VH_OPK_REQ) && (ent_p3_opcode == VH_REQ_CLEAN_SHARED) &&
       (ent_p3_step == 2'd3) && ((dec_p3_sf_op == VH_AOP_UPD) || (dec_p3_sf_op == AOP_ALLOC)))
      |-> (dec_p3_sf_state == VH_SF_S));

  // Completion handshakes hold until taken
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_cmp_rsp_valid && !cmp_trk_rsp_ready) |=>
      (trk_cmp_rsp_valid && $stable(
      trk_cmp_rsp_opc
  ) && $stable(
      trk_cmp_rsp_htid
  )));

  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_cmp_dat_valid && !cmp_trk_dat_ready) |=>
      (trk_cmp_dat_valid && $stable(
      trk_cmp_dat_trk
  )));

  // No request of a line passes P3 while a replayed B-error restore pass of that line waits
  reg         restore_wait;
  reg  [36:0] restore_sla;
  wire        p3_restore = p3_valid && (p3_kind == VH_OPK_BERR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) restore_wait <= 1'b0;
    else if (p3_restore) restore_wait <= !dec_p3_write;
  end

  always @(posedge clk) begin
    if (p3_restore) restore_sla <= p3_sla;
  end

  a_restore_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(restore_wait && p3_valid && (p3_kind == VH_OPK_REQ) && dec_p3_write &&
        (p3_sla == restore_sla)));

  // A restore writes or yields only once its line has left the back-invalidation buffer
  a_restore_after_bi :
  assert property (@(posedge clk) disable iff (!rst_n) (p3_restore && sf_p3_bi_hit) |-> !dec_p3_write);

  // A restore held for the back-invalidation buffer stays in P0 until an entry frees
  a_restore_bi_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) p0_restore_bi_wait |-> p0_restore_held);

  a_restore_bi_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) p0_restore_bi_wait |-> !p0_restore_issue);

  // One restore pass at a time. From its first entry into P1 until it passes P3 without a
  // replay only its own retry may enter, so the one held-restore register of the tracker
  // always names the pass that waits.
  reg         restore_live;
  reg  [ 5:0] restore_idx;
  reg  [36:0] restore_live_sla;
  wire        p1_restore = dir_p1_valid && (dir_p1_kind == VH_OPK_BERR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) restore_live <= 1'b0;
    else if (p1_restore) restore_live <= 1'b1;
    else if (p3_restore && dec_p3_write) restore_live <= 1'b0;
  end

  always @(posedge clk) begin
    if (p1_restore && !restore_live) begin
      restore_idx <= p1_idx;
      restore_live_sla <= dir_p1_sla;
    end
  end

  a_restore_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p1_restore && restore_live) |->
      (restore_wait && (p1_idx == restore_idx) && (dir_p1_sla == restore_live_sla)));

  a_restore_single_p3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p3_restore && restore_live) |-> ((p3_idx == restore_idx) && (p3_sla == restore_live_sla)));

  // A restore pass dropped for a newer owner of its line issues nothing
  a_restore_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_restore_drop_valid |-> dir_p4_valid && !dir_p4_snp_valid && !dir_p4_lld_rd_valid &&
          !dir_p4_lld_wr_valid && !dir_p4_wq_valid && !dir_p4_mem_rd_valid &&
          (dir_p4_sf_op == 2'd0) && (dir_p4_llt_op == 2'd0));

  // No snoop with the HTID of a tracker whose timed-out job may still get late SnpResps
  a_snoop_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_snp_valid |-> !snp_trk_owed[dir_p4_snp_htid[5:0]]);

  // An atomic that handed its line on before its CompData left holds exactly one live
  // successor, which sends no CompData until that CompData has left
  a_held_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      cam_held
  ) == $countones(
      left_unsent
  ) && (cam_held & ~ent_live) == 64'd0 && (left_unsent & ~ent_live) == 64'd0);

  a_held_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_cmp_dat_valid && cam_held[trk_cmp_dat_trk]));

  c_chain_early :
  cover property (@(posedge clk) disable iff (!rst_n) |left_unsent);

endmodule

bind vh_trk vh_trk_chk #(
    .SET_W(SET_W)
) u_vh_trk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_trk_alloc_valid(arb_trk_alloc_valid),
    .arb_trk_alloc_idx(arb_trk_alloc_idx),
    .trk_arb_free_valid(trk_arb_free_valid),
    .trk_arb_free_idx(trk_arb_free_idx),
    .ent_live(ent_live),
    .ent_owned(ent_owned),
    .ent_sla_flat(ent_sla_flat),
    .cam_wait(cam_wait),
    .alloc_sla(alloc_sla),
    .alloc_wait(alloc_wait),
    .wake_valid(wake_valid),
    .wake_idx(wake_idx),
    .leave_valid(leave_valid),
    .leave_idx(leave_idx),
    .dir_p1_valid(dir_p1_valid),
    .dir_p1_kind(dir_p1_kind),
    .dir_p1_sla(dir_p1_sla),
    .p1_idx(p1_idx),
    .p2_valid(p2_valid),
    .p2_sla(p2_sla),
    .p3_valid(p3_valid),
    .p3_sla(p3_sla),
    .p4_valid(p4_valid),
    .p4_sla(p4_sla),
    .dec_p3_write(u_stage.dec_p3_write),
    .dec_p3_sf_op(u_stage.dec_p3_sf_op),
    .dec_p3_sf_state(u_stage.dec_p3_sf_state),
    .dec_p3_llt_op(u_stage.dec_p3_llt_op),
    .sf_p3_way(sf_p3_way),
    .sf_p3_bi_hit(sf_p3_bi_hit),
    .llt_p3_way(llt_p3_way),
    .dir_p2_pin_sf(dir_p2_pin_sf),
    .dir_p2_pin_llt(dir_p2_pin_llt),
    .p3_kind(p3_kind),
    .p3_idx(p3_idx),
    .ent_p3_opcode(u_stage.ent_p3_opcode),
    .ent_p3_step(u_stage.ent_p3_step),
    .ent_p3_data_home(u_stage.ent_p3_data_home),
    .ent_p3_passed_dirty(u_stage.ent_p3_passed_dirty),
    .ent_p3_mark_forward(u_stage.ent_p3_mark_forward),
    .ent_p3_mark_read_unique(u_stage.ent_p3_mark_read_unique),
    .dec_p3_header_valid(dec_p3_header_valid),
    .dec_p3_header_state(dec_p3_header_state),
    .dec_p3_snoop_valid(u_stage.dec_p3_snoop_valid),
    .dec_p3_snoop_opcode(u_stage.dec_p3_snoop_opcode),
    .dec_p3_excl_set(u_stage.dec_p3_excl_set),
    .dec_p3_excl_clear(u_stage.dec_p3_excl_clear),
    .dec_p3_write_queue_valid(u_stage.dec_p3_write_queue_valid),
    .dec_p3_write_queue_notify(u_stage.dec_p3_write_queue_notify),
    .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
    .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
    .mem_trk_wr_done_err(mem_trk_wr_done_err),
    .trk_timeout_valid(ev_tmo),
    .trk_timeout_idx(ev_tmo_idx),
    .p0_restore_held(u_p0.berr_held),
    .p0_restore_bi_wait(u_p0.berr_bi_wait),
    .p0_restore_issue(u_p0.sel_berr),
    .dir_p4_valid(dir_p4_valid),
    .dir_p4_snp_valid(dir_p4_snp_valid),
    .dir_p4_snp_htid(dir_p4_snp_htid),
    .snp_trk_owed(snp_trk_owed),
    .dir_p4_lld_rd_valid(dir_p4_lld_rd_valid),
    .dir_p4_lld_wr_valid(dir_p4_lld_wr_valid),
    .dir_p4_wq_valid(dir_p4_wq_valid),
    .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
    .dir_p4_sf_op(dir_p4_sf_op),
    .dir_p4_llt_op(dir_p4_llt_op),
    .dir_p4_restore_drop_valid(dir_p4_restore_drop_valid),
    .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
    .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
    .trk_cmp_rsp_opc(trk_cmp_rsp_opc),
    .trk_cmp_rsp_htid(trk_cmp_rsp_htid),
    .trk_cmp_rsp_trk(trk_cmp_rsp_trk),
    .trk_cmp_dat_valid(trk_cmp_dat_valid),
    .cmp_trk_dat_ready(cmp_trk_dat_ready),
    .trk_cmp_dat_trk(trk_cmp_dat_trk),
    .dir_init_done(dir_init_done),
    .cam_held(cam_held),
    .left_unsent(left_unsent)
);

// Tracker lifetime against the completion bound. Each tracker gets one step per live tracker
// ahead of it on its line and one of its own, from its allocation. A step carries the fence
// term only while some node owes the slice, and then with the largest FENCE_LIMIT seen while
// owing, because every fence clock took its limit from the register at its start.
module vh_trk_life_chk #(
    // Longest time the memory around the slice takes to answer a write, AWVALID to B
    parameter MEM_WRITE_WAIT = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [15:0] cfg_tick_div,
    input wire [3:0] cfg_timeout,
    input wire [3:0] cfg_bi_timeout,
    input wire [11:0] cfg_fence_limit,
    input wire [31:0] snp_fence_owed,
    input wire [31:0] sf_fence_owed,
    input wire [39:0] dbuf_fence_owed,

    input wire snp_out_valid,
    input wire snp_out_crd,
    input wire rsp_out_valid,
    input wire rsp_out_crd,
    input wire dat_out_valid,
    input wire dat_out_crd,

    input wire             arb_trk_alloc_valid,
    input wire [      5:0] arb_trk_alloc_idx,
    input wire [     63:0] ent_live,
    input wire [64*37-1:0] ent_sla_flat,
    input wire [     36:0] alloc_sla
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;

  // A P0 wait counts two passes of each other tracker, one per back-invalidation entry and
  // twelve aged scrub passes, all of the same set and 5 cycles each with the set interlock.
  // The LLC data read term includes the reads held for the line buffers' write slot.
  localparam [31:0] P0_WAIT = 5 * (2 * 63 + 8 + 12) + 4;
  localparam [31:0] STEP_FIXED = 2 * 32 + 4 * (P0_WAIT + 4 + 31) + 395 + (63 * 2 + 2 + 2) +
      5 * 16 + 72 * 33 + MEM_WRITE_WAIT;

  // Fence term
  wire owing = (snp_fence_owed != 32'd0) || (sf_fence_owed != 32'd0) || (dbuf_fence_owed != 40'd0);
  reg [11:0] owing_limit;
  wire [11:0] fence_limit = (owing_limit > cfg_fence_limit) ? owing_limit : cfg_fence_limit;
  wire [31:0] fence_term = owing ? 2 * (256 * {20'd0, fence_limit} + 48) : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owing_limit <= 12'd0;
    else owing_limit <= owing ? fence_limit : 12'd0;
  end

  // Step
  wire [31:0] tick = (cfg_tick_div == 16'd0) ? 32'd1 : {16'd0, cfg_tick_div};
  wire [31:0] limit = (cfg_timeout == 4'd0) ? 32'd1 : {28'd0, cfg_timeout};
  wire [31:0] bi_limit = (cfg_bi_timeout == 4'd0) ? 32'd1 : {28'd0, cfg_bi_timeout};
  wire [31:0] step = 5 * limit * tick + 4 * bi_limit * tick + fence_term + STEP_FIXED;

  // Cycles without an outbound credit are the mesh's, not the slice's
  reg [7:0] snp_credit;
  reg [7:0] rsp_credit;
  reg [7:0] dat_credit;
  wire starved = (snp_credit == 8'd0) || (rsp_credit == 8'd0) || (dat_credit == 8'd0);

  function automatic [7:0] credit_next(input [7:0] count, input returned, input used);
    reg [8:0] sum;
    begin
      sum = {1'b0, count} + {8'd0, returned};
      if (used && (sum != 9'd0)) sum = sum - 9'd1;
      credit_next = (sum > VH_EGR_CRD_MAX) ? VH_EGR_CRD_MAX[7:0] : sum[7:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_credit <= 8'd0;
      rsp_credit <= 8'd0;
      dat_credit <= 8'd0;
    end else begin
      snp_credit <= credit_next(snp_credit, snp_out_crd, snp_out_valid);
      rsp_credit <= credit_next(rsp_credit, rsp_out_crd, rsp_out_valid);
      dat_credit <= credit_next(dat_credit, dat_out_crd, dat_out_valid);
    end
  end

  // Lifetime
  reg [6:0] ahead;
  reg [31:0] step_max[0:N-1];
  reg [6:0] ahead_of[0:N-1];
  reg [31:0] life[0:N-1];
  reg too_old;
  integer i;

  always @* begin
    ahead = 7'd0;
    for (i = 0; i < N; i = i + 1)
    if (ent_live[i] && (ent_sla_flat[i*37+:37] == alloc_sla)) ahead = ahead + 7'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        life[i] <= 32'd0;
        step_max[i] <= 32'd0;
        ahead_of[i] <= 7'd0;
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        life[i] <= !ent_live[i] ? 32'd0 : starved ? life[i] : life[i] + 1;
        if (step > step_max[i]) step_max[i] <= step;
      end
      if (arb_trk_alloc_valid) begin
        step_max[arb_trk_alloc_idx] <= step;
        ahead_of[arb_trk_alloc_idx] <= ahead;
      end
    end
  end

  always @* begin
    too_old = 1'b0;
    for (i = 0; i < N; i = i + 1)
    if (life[i] > ({25'd0, ahead_of[i]} + 32'd1) * step_max[i]) too_old = 1'b1;
  end

  a_entry_frees :
  assert property (@(posedge clk) disable iff (!rst_n) !too_old);

endmodule

bind vh_home vh_trk_life_chk u_trk_life_chk (
    .clk(clk),
    .rst_n(u_trk.rst_n),
    .cfg_tick_div(cfg_tick_div),
    .cfg_timeout(cfg_timeout),
    .cfg_bi_timeout(cfg_bi_timeout),
    .cfg_fence_limit(cfg_fence_limit),
    .snp_fence_owed(snp_fence_owed),
    .sf_fence_owed(sf_fence_owed),
    .dbuf_fence_owed(dbuf_fence_owed),
    .snp_out_valid(snp_out_valid),
    .snp_out_crd(snp_out_crd),
    .rsp_out_valid(rsp_out_valid),
    .rsp_out_crd(rsp_out_crd),
    .dat_out_valid(dat_out_valid),
    .dat_out_crd(dat_out_crd),
    .arb_trk_alloc_valid(u_trk.arb_trk_alloc_valid),
    .arb_trk_alloc_idx(u_trk.arb_trk_alloc_idx),
    .ent_live(u_trk.ent_live),
    .ent_sla_flat(u_trk.ent_sla_flat),
    .alloc_sla(u_trk.alloc_sla)
);

`default_nettype wire

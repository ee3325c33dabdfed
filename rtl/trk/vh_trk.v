// Transaction tracker and directory pipeline control.
// Trackers hold accepted requests, serialize them per line through the CAM and wait chains,
// and issue their passes into the directory pipeline. The decision stage turns the op in P3
// into the P4 commands to the SF, LLC, snoop engine, data array, memory interface and
// monitors, and into the tracker's next waits.
`include "vh_widths.vh"

module vh_trk #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [`VH_SLICE_W-1:0] strap_slice_idx,
    input wire [   `VH_RQ_N-1:0] fence_nodes,

    // address of a fenced-owner record
    input  wire [ `VH_TRK_W-1:0] snp_owner_ev_trk,
    output wire [`VH_LINE_W-1:0] trk_owner_ev_line,

    // allocation
    input  wire                 arb_trk_alloc_valid,
    input  wire [`VH_TRK_W-1:0] arb_trk_alloc_idx,
    input  wire [`VH_REQ_W-1:0] arb_trk_alloc_flit,
    output wire                 trk_arb_free_valid,
    output wire [`VH_TRK_W-1:0] trk_arb_free_idx,
    output wire                 trk_mem_free_valid,
    output wire [`VH_TRK_W-1:0] trk_mem_free_idx,

    // CompAck
    input wire                 ing_rsp_valid,
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,

    // lookups in P3
    input wire                      sf_p3_hit,
    input wire [     `VH_WAY_W-1:0] sf_p3_way,
    input wire [`VH_SF_STATE_W-1:0] sf_p3_state,
    input wire [    `VH_CORE_W-1:0] sf_p3_owner,
    input wire [    `VH_CORE_N-1:0] sf_p3_sharers,
    input wire                      sf_p3_unconfirmed,
    input wire                      sf_p3_alloc_ok,
    input wire                      sf_p3_victim_valid,
    input wire                      sf_p3_bi_hit,
    input wire                      sf_p3_bi_full,
    input wire                      sf_p3_replay,
    input wire                      llt_p3_hit,
    input wire [     `VH_WAY_W-1:0] llt_p3_way,
    input wire                      llt_p3_dirty,
    input wire                      llt_p3_alloc_ok,
    input wire                      llt_p3_victim_valid,
    input wire                      llt_p3_victim_dirty,
    input wire [     `VH_SLA_W-1:0] llt_p3_victim_sla,
    input wire                      llt_p3_replay,
    input wire                      excl_p3_ok,
    input wire                      mem_p3_wq_full,
    input wire                      mem_p3_wq_match,
    input wire                      lld_p3_busy,

    // answers
    input wire                  snp_trk_done_valid,
    input wire [ `VH_TRK_W-1:0] snp_trk_done_trk,
    input wire [`VH_CORE_N-1:0] snp_trk_done_keep_vec,
    input wire                  snp_trk_done_owner_valid,
    input wire [`VH_CORE_W-1:0] snp_trk_done_owner,
    input wire                  snp_trk_done_owner_dirty,
    input wire                  snp_trk_done_fwd,
    input wire                  snp_trk_done_dhome,
    input wire                  snp_trk_done_pdirty,
    input wire                  snp_trk_done_lost,
    input wire [ `VH_TRK_N-1:0] snp_trk_unsent,
    input wire                  ing_dat_hint_valid,
    input wire [ `VH_TRK_W-1:0] ing_dat_hint_trk,
    input wire [`VH_CORE_N-1:0] snp_trk_done_unanswered,
    input wire [ `VH_TRK_N-1:0] snp_trk_owed,
    input wire [ `VH_TRK_N-1:0] dbuf_trk_owed,
    input wire                  dbuf_trk_done_valid,
    input wire [ `VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire                  dbuf_trk_done_inval,
    input wire                  dbuf_trk_done_pdirty,
    input wire                  dbuf_trk_done_poison,
    input wire                  lld_trk_rd_done_valid,
    input wire [ `VH_TRK_W-1:0] lld_trk_rd_done_trk,
    input wire                  lld_trk_rd_done_refetch,
    input wire                  lld_wr_done_valid,
    input wire [ `VH_BUF_W-1:0] lld_wr_done_buf,
    input wire                  mem_trk_rd_done_valid,
    input wire [ `VH_TRK_W-1:0] mem_trk_rd_done_trk,
    input wire                  mem_trk_rd_done_poison,
    input wire                  mem_trk_rd_taken_valid,
    input wire [ `VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    input wire                  mem_trk_wr_done_valid,
    input wire [ `VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire                  mem_trk_wr_done_err,
    input wire                  mem_trk_rd_dirty_valid,
    input wire [ `VH_TRK_W-1:0] mem_trk_rd_dirty_trk,
    input wire                  amo_trk_done_valid,
    input wire [ `VH_TRK_W-1:0] amo_trk_done_trk,
    input wire                  amo_trk_done_poison,
    input wire                  amo_trk_done_wrote,
    input wire                  cmp_trk_sent_valid,
    input wire [ `VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire                  cmp_trk_rsp_sent_valid,
    input wire [ `VH_TRK_W-1:0] cmp_trk_rsp_sent_trk,
    input wire                  cmp_trk_rsp_ready,
    input wire                  cmp_trk_dat_ready,

    // side passes
    input  wire                     sf_p0_req_valid,
    input  wire [    `VH_OPK_W-1:0] sf_p0_req_kind,
    input  wire [     `VH_BI_W-1:0] sf_p0_req_bi,
    input  wire [    `VH_SLA_W-1:0] sf_p0_req_sla,
    input  wire                     sf_bi_freed,
    input  wire                     ras_p0_req_valid,
    input  wire [        SET_W-1:0] ras_p0_req_set,
    input  wire                     mem_p0_req_valid,
    input  wire [`VH_WQ_SLOT_W-1:0] mem_p0_req_slot,
    input  wire [    `VH_SLA_W-1:0] mem_p0_req_sla,
    output wire                     trk_sf_p0_gnt,
    output wire                     trk_ras_p0_gnt,
    output wire                     trk_mem_p0_gnt,

    input wire [`VH_CORE_N-1:0] snp_wbpend_nz,
    input wire [`VH_TICK_DIV_W-1:0] cfg_tick_div,
    input wire [`VH_TIMEOUT_W-1:0] cfg_timeout,

    output wire dir_init_done,
    output wire trk_tick,
    output wire trk_dbuf_tmo_valid,
    output wire [`VH_TRK_W-1:0] trk_dbuf_tmo_trk,

    // P1 and P2
    output wire                  dir_p1_valid,
    output wire [ `VH_OPK_W-1:0] dir_p1_kind,
    output wire [ `VH_SLA_W-1:0] dir_p1_sla,
    output wire [`VH_NODE_W-1:0] dir_p1_src,
    output wire [     SET_W-1:0] dir_p1_set_sf_tag_a,
    output wire [     SET_W-1:0] dir_p1_set_sf_tag_b,
    output wire [     SET_W-1:0] dir_p1_set_sf_state,
    output wire [     SET_W-1:0] dir_p1_set_sf_fwd,
    output wire [     SET_W-1:0] dir_p1_set_llt,
    output wire [     SET_W-1:0] dir_p1_set_excl,
    output wire [ `VH_WAY_N-1:0] dir_p2_pin_sf,
    output wire [ `VH_WAY_N-1:0] dir_p2_pin_llt,

    // P4 commands
    output wire                      dir_p4_valid,
    output wire [     `VH_OPK_W-1:0] dir_p4_kind,
    output wire [     `VH_SLA_W-1:0] dir_p4_sla,
    output wire [      `VH_BI_W-1:0] dir_p4_bi,
    output wire [     `VH_AOP_W-1:0] dir_p4_sf_op,
    output wire [`VH_SF_STATE_W-1:0] dir_p4_sf_state,
    output wire [    `VH_CORE_W-1:0] dir_p4_sf_owner,
    output wire [    `VH_CORE_N-1:0] dir_p4_sf_sharers,
    output wire                      dir_p4_sf_unconfirmed,
    output wire [     `VH_AOP_W-1:0] dir_p4_llt_op,
    output wire                      dir_p4_llt_dirty,
    output wire                      dir_p4_snp_valid,
    output wire [    `VH_HTID_W-1:0] dir_p4_snp_htid,
    output wire [ `VH_SNP_OPC_W-1:0] dir_p4_snp_opc,
    output wire [    `VH_LINE_W-1:0] dir_p4_snp_line,
    output wire [    `VH_CORE_N-1:0] dir_p4_snp_vec,
    output wire [    `VH_NODE_W-1:0] dir_p4_snp_fwd_node,
    output wire [     `VH_TXN_W-1:0] dir_p4_snp_fwd_txnid,
    output wire                      dir_p4_snp_owner_valid,
    output wire [    `VH_CORE_W-1:0] dir_p4_snp_owner,
    output wire                      dir_p4_lld_rd_valid,
    output wire [         SET_W-1:0] dir_p4_lld_rd_set,
    output wire [     `VH_WAY_W-1:0] dir_p4_lld_rd_way,
    output wire [     `VH_TRK_W-1:0] dir_p4_lld_rd_trk,
    output wire [     `VH_DST_W-1:0] dir_p4_lld_rd_dst,
    output wire                      dir_p4_lld_rd_dirty,
    output wire                      dir_p4_lld_wr_valid,
    output wire [         SET_W-1:0] dir_p4_lld_wr_set,
    output wire [     `VH_WAY_W-1:0] dir_p4_lld_wr_way,
    output wire [     `VH_BUF_W-1:0] dir_p4_lld_wr_buf,
    output wire                      dir_p4_lld_wr_wq,
    output wire                      dir_p4_poison_valid,
    output wire [     `VH_TRK_W-1:0] dir_p4_poison_trk,
    output wire                      dir_p4_wq_valid,
    output wire [    `VH_LINE_W-1:0] dir_p4_wq_line,
    output wire                      dir_p4_wq_src_llc,
    output wire [         SET_W-1:0] dir_p4_wq_set,
    output wire [     `VH_WAY_W-1:0] dir_p4_wq_way,
    output wire [     `VH_BUF_W-1:0] dir_p4_wq_buf,
    output wire                      dir_p4_wq_notify,
    output wire [     `VH_TRK_W-1:0] dir_p4_wq_trk,
    output wire                      dir_p4_mem_rd_valid,
    output wire [    `VH_LINE_W-1:0] dir_p4_mem_rd_line,
    output wire [     `VH_TRK_W-1:0] dir_p4_mem_rd_trk,
    output wire [     `VH_DST_W-1:0] dir_p4_mem_rd_dst,
    output wire                      dir_p4_restore_drop_valid,
    output wire [ `VH_WQ_SLOT_W-1:0] dir_p4_restore_drop_slot,
    output wire                      dir_p4_excl_set_valid,
    output wire [      `VH_RQ_W-1:0] dir_p4_excl_set_rq,
    output wire                      dir_p4_excl_clr_valid,
    output wire                      dir_p4_wbpend_dec_valid,
    output wire [    `VH_CORE_W-1:0] dir_p4_wbpend_dec_node,

    // completions and data path requests
    output wire                      trk_cmp_rsp_valid,
    output wire [ `VH_RSP_OPC_W-1:0] trk_cmp_rsp_opc,
    output wire [    `VH_NODE_W-1:0] trk_cmp_rsp_tgt,
    output wire [     `VH_TXN_W-1:0] trk_cmp_rsp_txnid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_rsp_trk,
    output wire [    `VH_HTID_W-1:0] trk_cmp_rsp_htid,
    output wire [    `VH_RESP_W-1:0] trk_cmp_rsp_resp,
    output wire [     `VH_ERR_W-1:0] trk_cmp_rsp_err,
    output wire                      trk_cmp_hdr_valid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_hdr_trk,
    output wire [    `VH_NODE_W-1:0] trk_cmp_hdr_tgt,
    output wire [     `VH_TXN_W-1:0] trk_cmp_hdr_txnid,
    output wire [    `VH_HTID_W-1:0] trk_cmp_hdr_htid,
    output wire [    `VH_RESP_W-1:0] trk_cmp_hdr_resp,
    output wire [     `VH_ERR_W-1:0] trk_cmp_hdr_err,
    output wire                      trk_cmp_dat_valid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_dat_trk,
    output wire                      trk_cmp_dat_src,
    output wire                      trk_cmp_dat_poison,
    output wire                      trk_dbuf_arm_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_arm_trk,
    output wire [     `VH_GEN_W-1:0] trk_dbuf_arm_gen,
    output wire [`VH_ARM_KIND_W-1:0] trk_dbuf_arm_kind,
    output wire [    `VH_NODE_W-1:0] trk_dbuf_arm_node,
    output wire                      trk_dbuf_clr_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_clr_trk,
    output wire                      trk_dbuf_close_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_close_trk,
    output wire                      trk_amo_valid,
    output wire [     `VH_TRK_W-1:0] trk_amo_trk,
    output wire [ `VH_REQ_OPC_W-1:0] trk_amo_opc,
    output wire [`VH_REQ_SIZE_W-1:0] trk_amo_size,
    output wire [  `VH_OFFSET_W-1:0] trk_amo_offset,
    output wire                      trk_mem_detach_valid,
    output wire [     `VH_TRK_W-1:0] trk_mem_detach_trk,
    output wire                      trk_snp_abort_valid,
    output wire [     `VH_TRK_W-1:0] trk_snp_abort_trk,

    // events and counters
    output wire                     trk_ev_valid,
    output wire [     `VH_EV_W-1:0] trk_ev_class,
    output wire [     `VH_PA_W-1:0] trk_ev_addr,
    output wire [   `VH_NODE_W-1:0] trk_ev_node,
    output wire [`VH_EV_INFO_W-1:0] trk_ev_info,
    output wire [     `VH_EV_N-1:0] trk_ev_cnt,
    output wire                     trk_perf_llc_hit,
    output wire                     trk_perf_llc_miss,
    output wire [      `VH_TRK_W:0] trk_perf_busy
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Request fields
  wire [`VH_REQ_OPC_W-1:0] alloc_opc = arb_trk_alloc_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W];
  wire [`VH_NODE_W-1:0] alloc_src = arb_trk_alloc_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
  wire [`VH_TXN_W-1:0] alloc_txnid = arb_trk_alloc_flit[VH_REQ_TXN_LSB+:VH_TXN_W];
  wire [`VH_REQ_SIZE_W-1:0] alloc_size = arb_trk_alloc_flit[VH_REQ_SIZE_LSB+:VH_REQ_SIZE_W];
  wire [`VH_PA_W-1:0] alloc_addr = arb_trk_alloc_flit[VH_REQ_ADDR_LSB+:VH_PA_W];
  wire [`VH_SLA_W-1:0] alloc_sla = alloc_addr[`VH_PA_W-1:VH_SLA_LSB];

  // I/O writes and atomics wait for their data first, so only the others bypass
  wire alloc_atomic = (alloc_opc >= VH_REQ_ATOM_ADD) && (alloc_opc <= VH_REQ_ATOM_UMAX);
  wire alloc_late = (alloc_opc == VH_REQ_WR_NOSNP_FULL) || (alloc_opc == VH_REQ_WR_NOSNP_PTL) ||
      alloc_atomic;

  wire [`VH_TRK_N-1:0] ent_ready;
  wire [`VH_TRK_N-1:0] ent_amo_ready;
  wire [`VH_TRK_N-1:0] ent_wait_ready;
  wire [`VH_TRK_N-1:0] ent_handoff_ready;
  wire [`VH_TRK_N-1:0] cam_has_succ;
  wire [`VH_TRK_N-1:0] cam_succ_atomic;
  wire [`VH_TRK_N-1:0] ent_wait_sent;
  wire [`VH_TRK_W-1:0] handoff_succ;
  wire handoff_valid;
  wire [`VH_TRK_N-1:0] ent_live;
  wire [`VH_TRK_N-1:0] ent_owned;
  wire [`VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat;
  wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat;
  wire [`VH_TRK_N-1:0] cam_wait;
  wire alloc_match;
  wire alloc_wait;
  wire wake_valid;
  wire [`VH_TRK_W-1:0] wake_idx;
  wire leave_valid;
  wire [`VH_TRK_W-1:0] leave_idx;
  wire issue_valid;
  wire [`VH_TRK_W-1:0] issue_idx;
  wire byp_take;

  vh_trk_cam u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .cam_sla_flat(ent_sla_flat),
      .cam_live(ent_owned),
      .alloc_valid(arb_trk_alloc_valid),
      .alloc_idx(arb_trk_alloc_idx),
      .alloc_sla(alloc_sla),
      .alloc_atomic(alloc_atomic),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .alloc_match(alloc_match),
      .alloc_wait(alloc_wait),
      .cam_wait(cam_wait),
      .cam_has_succ(cam_has_succ),
      .cam_succ_atomic(cam_succ_atomic),
      .cam_handoff_succ(handoff_succ),
      .cam_handoff_idx(cmp_trk_sent_trk),
      .wake_valid(wake_valid),
      .wake_idx(wake_idx)
  );

  // Atomic chain hand-over ahead of the CompData. A tracker that leaves while its CompData
  // is still to go marks its successor held, and the report of that CompData leaving
  // releases it. The CAM keeps the successor index of a released tracker until it is
  // allocated again, so the report can find it.
  reg [`VH_TRK_N-1:0] left_unsent;
  reg [`VH_TRK_N-1:0] cam_held;
  wire leave_unsent = leave_valid && cam_has_succ[leave_idx] && ent_wait_sent[leave_idx] &&
      !(cmp_trk_sent_valid && (cmp_trk_sent_trk == leave_idx));
  wire sent_release = cmp_trk_sent_valid && left_unsent[cmp_trk_sent_trk];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_unsent <= {`VH_TRK_N{1'b0}};
      cam_held <= {`VH_TRK_N{1'b0}};
    end else begin
      if (sent_release) begin
        left_unsent[cmp_trk_sent_trk] <= 1'b0;
        cam_held[handoff_succ] <= 1'b0;
      end
      if (leave_unsent) begin
        left_unsent[leave_idx] <= 1'b1;
        cam_held[wake_idx] <= 1'b1;
      end
    end
  end

  // Pipeline op registers
  wire [`VH_TRK_W-1:0] p1_idx;
  wire                 p2_valid;
  wire [`VH_OPK_W-1:0] p2_kind;
  wire [`VH_TRK_W-1:0] p2_idx;
  wire [`VH_SLA_W-1:0] p2_sla;
  wire                 p3_valid;
  wire [`VH_OPK_W-1:0] p3_kind;
  wire [`VH_TRK_W-1:0] p3_idx;
  wire [`VH_SLA_W-1:0] p3_sla;
  wire                 p4_valid;
  wire [`VH_OPK_W-1:0] p4_kind;
  wire [`VH_SLA_W-1:0] p4_sla;
  wire                 dec_p3_replay;

  // P1 set copy for the pin masks
  wire [    SET_W-1:0] dir_p1_set_pin;

  vh_trk_p0 #(
      .SET_W(SET_W)
  ) u_p0 (
      .clk(clk),
      .rst_n(rst_n),
      .ent_ready(ent_ready),
      .ent_sla_flat(ent_sla_flat),
      .ent_src_flat(ent_src_flat),
      .ent_amo_ready(ent_amo_ready),
      .amo_done_valid(amo_trk_done_valid),
      .amo_done_idx(amo_trk_done_trk),
      .ent_wait_ready(ent_wait_ready),
      .ent_handoff_ready(ent_handoff_ready),
      .cam_has_succ(cam_has_succ),
      .sent_valid(cmp_trk_sent_valid),
      .sent_idx(cmp_trk_sent_trk),
      .handoff_succ(handoff_succ),
      .handoff_valid(handoff_valid),
      .alloc_valid(arb_trk_alloc_valid),
      .byp_valid(arb_trk_alloc_valid && !alloc_match && !alloc_late),
      .byp_idx(arb_trk_alloc_idx),
      .byp_sla(alloc_sla),
      .byp_src(alloc_src),
      .sf_p0_req_valid(sf_p0_req_valid),
      .sf_p0_req_kind(sf_p0_req_kind),
      .sf_p0_req_bi(sf_p0_req_bi),
      .sf_p0_req_sla(sf_p0_req_sla),
      .ras_p0_req_valid(ras_p0_req_valid),
      .ras_p0_req_set(ras_p0_req_set),
      .mem_p0_req_valid(mem_p0_req_valid),
      .mem_p0_req_slot(mem_p0_req_slot),
      .mem_p0_req_sla(mem_p0_req_sla),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .trk_ras_p0_gnt(trk_ras_p0_gnt),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .sf_bi_freed(sf_bi_freed),
      .p3_replay(dec_p3_replay),
      .sf_p3_bi_hit(sf_p3_bi_hit),
      .issue_valid(issue_valid),
      .issue_idx(issue_idx),
      .byp_take(byp_take),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla(dir_p1_sla),
      .dir_p1_src(dir_p1_src),
      .p1_idx(p1_idx),
      .dir_p1_set_sf_tag_a(dir_p1_set_sf_tag_a),
      .dir_p1_set_sf_tag_b(dir_p1_set_sf_tag_b),
      .dir_p1_set_sf_state(dir_p1_set_sf_state),
      .dir_p1_set_sf_fwd(dir_p1_set_sf_fwd),
      .dir_p1_set_llt(dir_p1_set_llt),
      .dir_p1_set_excl(dir_p1_set_excl),
      .dir_p1_set_pin(dir_p1_set_pin),
      .p2_valid(p2_valid),
      .p2_kind(p2_kind),
      .p2_idx(p2_idx),
      .p2_sla(p2_sla),
      .p3_valid(p3_valid),
      .p3_kind(p3_kind),
      .p3_idx(p3_idx),
      .p3_sla(p3_sla),
      .p4_valid(p4_valid),
      .p4_kind(p4_kind),
      .p4_sla(p4_sla),
      .dir_init_done(dir_init_done)
  );

  // Tracker view for the op in P2
  wire [`VH_REQ_OPC_W-1:0] ent_p2_opcode;
  wire [   `VH_NODE_W-1:0] ent_p2_source;
  wire [    `VH_TXN_W-1:0] ent_p2_txnid;
  wire [     `VH_PA_W-1:0] ent_p2_address;
  wire [    `VH_GEN_W-1:0] ent_p2_generation;
  wire [   `VH_STEP_W-1:0] ent_p2_step;
  wire                     ent_p2_mark_forward;
  wire                     ent_p2_mark_read_unique;
  wire [   `VH_CORE_W-1:0] ent_p2_snoop_target;
  wire [   `VH_CORE_N-1:0] ent_p2_keep_sharers;
  wire                     ent_p2_owner_valid;
  wire [   `VH_CORE_W-1:0] ent_p2_owner;
  wire                     ent_p2_owner_dirty;
  wire                     ent_p2_forwarded;
  wire                     ent_p2_data_home;
  wire                     ent_p2_passed_dirty;
  wire                     ent_p2_data_invalid;
  wire                     ent_p2_data_missing;
  wire                     ent_p2_snoop_lost;
  wire                     ent_p2_read_buffer;
  wire                     ent_p2_atomic_wrote;
  wire [   `VH_RESP_W-1:0] ent_p2_header_state;
  wire [    `VH_ERR_W-1:0] ent_p2_header_error;
  wire                     ent_p2_fenced;

  // A B-error restore pass that was replayed waits outside the pipeline. Requests of its line
  // replay behind it, or a read could be granted the line from memory just before the LLC
  // takes it dirty. One register is enough, because P0 takes no other restore pass until
  // this one has passed P3 without a replay.
  wire                     trk_p3_restore_wait;

  vh_trk_restore u_restore (
      .clk(clk),
      .rst_n(rst_n),
      .p2_valid(p2_valid),
      .p2_kind(p2_kind),
      .p2_sla(p2_sla),
      .p3_valid(p3_valid),
      .p3_kind(p3_kind),
      .p3_sla(p3_sla),
      .dec_p3_replay(dec_p3_replay),
      .trk_p3_restore_wait(trk_p3_restore_wait)
  );

  // Decision
  wire                     dec_p3_park;
  wire                     dec_p3_header_valid;
  wire [   `VH_RESP_W-1:0] dec_p3_header_state;
  wire [    `VH_ERR_W-1:0] dec_p3_header_error;
  wire                     dec_p3_arm_snoop;
  wire                     dec_p3_arm_write;
  wire [   `VH_NODE_W-1:0] dec_p3_arm_node;
  wire [   `VH_STEP_W-1:0] dec_p3_step;
  wire                     dec_p3_pass;
  wire                     dec_p3_wait_snoop;
  wire                     dec_p3_wait_read;
  wire                     dec_p3_read_memory;
  wire                     dec_p3_read_buffer;
  wire                     dec_p3_wait_write;
  wire                     dec_p3_write_memory;
  wire                     dec_p3_wait_ack;
  wire                     dec_p3_fenced;
  wire                     dec_p3_wait_sent;
  wire                     dec_p3_atomic;
  wire                     dec_p3_comp_data;
  wire                     dec_p3_comp_data_source;
  wire                     dec_p3_comp_data_poison;
  wire                     dec_p3_response;
  wire                     dec_p3_response_end;
  wire [`VH_RSP_OPC_W-1:0] dec_p3_response_opcode;
  wire [   `VH_RESP_W-1:0] dec_p3_response_state;
  wire [    `VH_ERR_W-1:0] dec_p3_response_error;
  wire                     dec_p3_mark_forward;
  wire                     dec_p3_mark_read_unique;
  wire [   `VH_CORE_W-1:0] dec_p3_snoop_target;
  wire [ `VH_PIN_OP_W-1:0] dec_p3_pin_sf;
  wire [ `VH_PIN_OP_W-1:0] dec_p3_pin_llt;

  // Tracker entries
  wire                     p3_req = p3_valid && (p3_kind == VH_OPK_REQ);
  wire                     ev_ack_stray;
  wire [   `VH_NODE_W-1:0] ev_ack_node;
  wire [   `VH_HTID_W-1:0] ev_ack_htid;
  wire                     ev_tmo;
  wire [    `VH_TRK_W-1:0] ev_tmo_idx;
  wire [     `VH_PA_W-1:0] ev_tmo_addr;
  wire [   `VH_NODE_W-1:0] ev_tmo_node;

  vh_trk_seq #(
      .SET_W(SET_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(arb_trk_alloc_valid),
      .alloc_idx(arb_trk_alloc_idx),
      .alloc_opc(alloc_opc),
      .alloc_src(alloc_src),
      .alloc_txnid(alloc_txnid),
      .alloc_size(alloc_size),
      .alloc_addr(alloc_addr),
      .alloc_byp(byp_take),
      .cam_wait(cam_wait),
      .cam_succ_atomic(cam_succ_atomic),
      .cam_held(cam_held),
      .ent_wait_sent(ent_wait_sent),
      .issue_valid(issue_valid),
      .issue_idx(issue_idx),
      .ent_ready(ent_ready),
      .ent_amo_ready(ent_amo_ready),
      .ent_wait_ready(ent_wait_ready),
      .ent_handoff_ready(ent_handoff_ready),
      .handoff_valid(handoff_valid),
      .handoff_idx(cmp_trk_sent_trk),
      .ent_live(ent_live),
      .ent_owned(ent_owned),
      .ent_sla_flat(ent_sla_flat),
      .ent_src_flat(ent_src_flat),
      .view_idx(p2_idx),
      .ent_p2_opcode(ent_p2_opcode),
      .ent_p2_source(ent_p2_source),
      .ent_p2_txnid(ent_p2_txnid),
      .ent_p2_address(ent_p2_address),
      .ent_p2_generation(ent_p2_generation),
      .ent_p2_step(ent_p2_step),
      .ent_p2_mark_forward(ent_p2_mark_forward),
      .ent_p2_mark_read_unique(ent_p2_mark_read_unique),
      .ent_p2_snoop_target(ent_p2_snoop_target),
      .ent_p2_keep_sharers(ent_p2_keep_sharers),
      .ent_p2_owner_valid(ent_p2_owner_valid),
      .ent_p2_owner(ent_p2_owner),
      .ent_p2_owner_dirty(ent_p2_owner_dirty),
      .ent_p2_forwarded(ent_p2_forwarded),
      .ent_p2_data_home(ent_p2_data_home),
      .ent_p2_passed_dirty(ent_p2_passed_dirty),
      .ent_p2_data_invalid(ent_p2_data_invalid),
      .ent_p2_data_missing(ent_p2_data_missing),
      .ent_p2_snoop_lost(ent_p2_snoop_lost),
      .ent_p2_read_buffer(ent_p2_read_buffer),
      .ent_p2_atomic_wrote(ent_p2_atomic_wrote),
      .ent_p2_header_state(ent_p2_header_state),
      .ent_p2_header_error(ent_p2_header_error),
      .upd_valid(p3_req),
      .upd_idx(p3_idx),
      .upd_replay(dec_p3_replay),
      .upd_park(dec_p3_park),
      .dec_p3_step(dec_p3_step),
      .dec_p3_pass(dec_p3_pass),
      .dec_p3_wait_snoop(dec_p3_wait_snoop),
      .dec_p3_wait_read(dec_p3_wait_read),
      .dec_p3_read_memory(dec_p3_read_memory),
      .dec_p3_read_buffer(dec_p3_read_buffer),
      .dec_p3_wait_write(dec_p3_wait_write),
      .dec_p3_write_memory(dec_p3_write_memory),
      .dec_p3_wait_ack(dec_p3_wait_ack),
      .dec_p3_fenced(dec_p3_fenced),
      .dec_p3_wait_sent(dec_p3_wait_sent),
      .dec_p3_atomic(dec_p3_atomic),
      .dec_p3_comp_data(dec_p3_comp_data),
      .dec_p3_comp_data_source(dec_p3_comp_data_source),
      .dec_p3_comp_data_poison(dec_p3_comp_data_poison),
      .dec_p3_response(dec_p3_response),
      .dec_p3_response_end(dec_p3_response_end),
      .dec_p3_response_opcode(dec_p3_response_opcode),
      .dec_p3_response_state(dec_p3_response_state),
      .dec_p3_response_error(dec_p3_response_error),
      .dec_p3_mark_forward(dec_p3_mark_forward),
      .dec_p3_mark_read_unique(dec_p3_mark_read_unique),
      .dec_p3_snoop_target(dec_p3_snoop_target),
      .dec_p3_pin_sf(dec_p3_pin_sf),
      .dec_p3_pin_llt(dec_p3_pin_llt),
      .sf_p3_way(sf_p3_way),
      .llt_p3_way(llt_p3_way),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .dec_p3_arm_node(dec_p3_arm_node),
      .dec_p3_header_valid(dec_p3_header_valid),
      .dec_p3_header_state(dec_p3_header_state),
      .dec_p3_header_error(dec_p3_header_error),
      .p1_valid(dir_p1_valid),
      .p1_set(dir_p1_set_pin),
      .dir_p2_pin_sf(dir_p2_pin_sf),
      .dir_p2_pin_llt(dir_p2_pin_llt),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_keep_vec(snp_trk_done_keep_vec),
      .snp_trk_done_owner_valid(snp_trk_done_owner_valid),
      .snp_trk_done_owner(snp_trk_done_owner),
      .snp_trk_done_owner_dirty(snp_trk_done_owner_dirty),
      .snp_trk_done_fwd(snp_trk_done_fwd),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .snp_trk_done_pdirty(snp_trk_done_pdirty),
      .snp_trk_done_lost(snp_trk_done_lost),
      .snp_trk_unsent(snp_trk_unsent),
      .ing_dat_hint_valid(ing_dat_hint_valid),
      .ing_dat_hint_trk(ing_dat_hint_trk),
      .snp_trk_owed(snp_trk_owed),
      .dbuf_trk_owed(dbuf_trk_owed),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .dbuf_trk_done_inval(dbuf_trk_done_inval),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_trk_rd_done_refetch(lld_trk_rd_done_refetch),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
      .mem_trk_rd_taken_valid(mem_trk_rd_taken_valid),
      .mem_trk_rd_taken_trk(mem_trk_rd_taken_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_trk_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_trk_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .amo_trk_done_wrote(amo_trk_done_wrote),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_trk_rsp_sent_valid(cmp_trk_rsp_sent_valid),
      .cmp_trk_rsp_sent_trk(cmp_trk_rsp_sent_trk),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .cfg_tick_div(cfg_tick_div),
      .cfg_timeout(cfg_timeout),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx),
      .trk_mem_free_valid(trk_mem_free_valid),
      .trk_mem_free_idx(trk_mem_free_idx),
      .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
      .trk_cmp_rsp_opc(trk_cmp_rsp_opc),
      .trk_cmp_rsp_tgt(trk_cmp_rsp_tgt),
      .trk_cmp_rsp_txnid(trk_cmp_rsp_txnid),
      .trk_cmp_rsp_trk(trk_cmp_rsp_trk),
      .trk_cmp_rsp_htid(trk_cmp_rsp_htid),
      .trk_cmp_rsp_resp(trk_cmp_rsp_resp),
      .trk_cmp_rsp_err(trk_cmp_rsp_err),
      .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
      .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
      .trk_cmp_hdr_tgt(trk_cmp_hdr_tgt),
      .trk_cmp_hdr_txnid(trk_cmp_hdr_txnid),
      .trk_cmp_hdr_htid(trk_cmp_hdr_htid),
      .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
      .trk_cmp_hdr_err(trk_cmp_hdr_err),
      .trk_cmp_dat_valid(trk_cmp_dat_valid),
      .trk_cmp_dat_trk(trk_cmp_dat_trk),
      .trk_cmp_dat_src(trk_cmp_dat_src),
      .trk_cmp_dat_poison(trk_cmp_dat_poison),
      .trk_dbuf_arm_valid(trk_dbuf_arm_valid),
      .trk_dbuf_arm_trk(trk_dbuf_arm_trk),
      .trk_dbuf_arm_gen(trk_dbuf_arm_gen),
      .trk_dbuf_arm_kind(trk_dbuf_arm_kind),
      .trk_dbuf_arm_node(trk_dbuf_arm_node),
      .trk_dbuf_clr_valid(trk_dbuf_clr_valid),
      .trk_dbuf_clr_trk(trk_dbuf_clr_trk),
      .trk_dbuf_close_valid(trk_dbuf_close_valid),
      .trk_dbuf_close_trk(trk_dbuf_close_trk),
      .trk_amo_valid(trk_amo_valid),
      .trk_amo_trk(trk_amo_trk),
      .trk_amo_opc(trk_amo_opc),
      .trk_amo_size(trk_amo_size),
      .trk_amo_offset(trk_amo_offset),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .trk_snp_abort_valid(trk_snp_abort_valid),
      .trk_snp_abort_trk(trk_snp_abort_trk),
      .trk_tick(trk_tick),
      .trk_dbuf_tmo_valid(trk_dbuf_tmo_valid),
      .trk_dbuf_tmo_trk(trk_dbuf_tmo_trk),
      .ev_ack_stray(ev_ack_stray),
      .ev_ack_node(ev_ack_node),
      .ev_ack_htid(ev_ack_htid),
      .ev_tmo(ev_tmo),
      .ev_tmo_idx(ev_tmo_idx),
      .ev_tmo_addr(ev_tmo_addr),
      .ev_tmo_node(ev_tmo_node),
      .trk_perf_busy(trk_perf_busy),
      .snp_owner_ev_trk(snp_owner_ev_trk),
      .trk_owner_ev_line(trk_owner_ev_line)
  );

  // Fence bit of the requester
  assign ent_p2_fenced = (ent_p2_source < `VH_RQ_N) && fence_nodes[ent_p2_source[`VH_RQ_W-1:0]];

  // Decision in P3 and the P4 commands
  vh_dir_stage #(
      .SET_W(SET_W)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(strap_slice_idx),
      .p3_valid(p3_valid),
      .p3_kind(p3_kind),
      .p3_idx(p3_idx),
      .p3_sla(p3_sla),
      .ent_p2_opcode(ent_p2_opcode),
      .ent_p2_source(ent_p2_source),
      .ent_p2_txnid(ent_p2_txnid),
      .ent_p2_address(ent_p2_address),
      .ent_p2_generation(ent_p2_generation),
      .ent_p2_step(ent_p2_step),
      .ent_p2_mark_forward(ent_p2_mark_forward),
      .ent_p2_mark_read_unique(ent_p2_mark_read_unique),
      .ent_p2_snoop_target(ent_p2_snoop_target),
      .ent_p2_keep_sharers(ent_p2_keep_sharers),
      .ent_p2_owner_valid(ent_p2_owner_valid),
      .ent_p2_owner(ent_p2_owner),
      .ent_p2_owner_dirty(ent_p2_owner_dirty),
      .ent_p2_forwarded(ent_p2_forwarded),
      .ent_p2_data_home(ent_p2_data_home),
      .ent_p2_passed_dirty(ent_p2_passed_dirty),
      .ent_p2_data_invalid(ent_p2_data_invalid),
      .ent_p2_data_missing(ent_p2_data_missing),
      .ent_p2_snoop_lost(ent_p2_snoop_lost),
      .ent_p2_read_buffer(ent_p2_read_buffer),
      .ent_p2_atomic_wrote(ent_p2_atomic_wrote),
      .ent_p2_header_state(ent_p2_header_state),
      .ent_p2_header_error(ent_p2_header_error),
      .ent_p2_fenced(ent_p2_fenced),
      .sf_p3_hit(sf_p3_hit),
      .sf_p3_way(sf_p3_way),
      .sf_p3_state(sf_p3_state),
      .sf_p3_owner(sf_p3_owner),
      .sf_p3_sharers(sf_p3_sharers),
      .sf_p3_unconfirmed(sf_p3_unconfirmed),
      .sf_p3_alloc_ok(sf_p3_alloc_ok),
      .sf_p3_victim_valid(sf_p3_victim_valid),
      .sf_p3_bi_hit(sf_p3_bi_hit),
      .sf_p3_bi_full(sf_p3_bi_full),
      .sf_p3_replay(sf_p3_replay),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_way(llt_p3_way),
      .llt_p3_dirty(llt_p3_dirty),
      .llt_p3_alloc_ok(llt_p3_alloc_ok),
      .llt_p3_victim_valid(llt_p3_victim_valid),
      .llt_p3_victim_dirty(llt_p3_victim_dirty),
      .llt_p3_victim_sla(llt_p3_victim_sla),
      .llt_p3_replay(llt_p3_replay),
      .excl_p3_ok(excl_p3_ok),
      .mem_p3_wq_full(mem_p3_wq_full),
      .mem_p3_wq_match(mem_p3_wq_match),
      .lld_p3_busy(lld_p3_busy),
      .trk_p3_restore_wait(trk_p3_restore_wait),
      .snp_wbpend_nz(snp_wbpend_nz),
      .ev_tmo(ev_tmo),
      .ev_tmo_idx(ev_tmo_idx),
      .ev_tmo_addr(ev_tmo_addr),
      .ev_tmo_node(ev_tmo_node),
      .ev_ack_stray(ev_ack_stray),
      .ev_ack_node(ev_ack_node),
      .ev_ack_htid(ev_ack_htid),
      .dec_p3_replay(dec_p3_replay),
      .dec_p3_park(dec_p3_park),
      .dec_p3_header_valid(dec_p3_header_valid),
      .dec_p3_header_state(dec_p3_header_state),
      .dec_p3_header_error(dec_p3_header_error),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .dec_p3_arm_node(dec_p3_arm_node),
      .dec_p3_step(dec_p3_step),
      .dec_p3_pass(dec_p3_pass),
      .dec_p3_wait_snoop(dec_p3_wait_snoop),
      .dec_p3_wait_read(dec_p3_wait_read),
      .dec_p3_read_memory(dec_p3_read_memory),
      .dec_p3_read_buffer(dec_p3_read_buffer),
      .dec_p3_wait_write(dec_p3_wait_write),
      .dec_p3_write_memory(dec_p3_write_memory),
      .dec_p3_wait_ack(dec_p3_wait_ack),
      .dec_p3_wait_sent(dec_p3_wait_sent),
      .dec_p3_atomic(dec_p3_atomic),
      .dec_p3_comp_data(dec_p3_comp_data),
      .dec_p3_comp_data_source(dec_p3_comp_data_source),
      .dec_p3_comp_data_poison(dec_p3_comp_data_poison),
      .dec_p3_response(dec_p3_response),
      .dec_p3_response_end(dec_p3_response_end),
      .dec_p3_response_opcode(dec_p3_response_opcode),
      .dec_p3_response_state(dec_p3_response_state),
      .dec_p3_response_error(dec_p3_response_error),
      .dec_p3_mark_forward(dec_p3_mark_forward),
      .dec_p3_mark_read_unique(dec_p3_mark_read_unique),
      .dec_p3_snoop_target(dec_p3_snoop_target),
      .dec_p3_pin_sf(dec_p3_pin_sf),
      .dec_p3_pin_llt(dec_p3_pin_llt),
      .dec_p3_fenced(dec_p3_fenced),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_kind(dir_p4_kind),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_bi(dir_p4_bi),
      .dir_p4_sf_op(dir_p4_sf_op),
      .dir_p4_sf_state(dir_p4_sf_state),
      .dir_p4_sf_owner(dir_p4_sf_owner),
      .dir_p4_sf_sharers(dir_p4_sf_sharers),
      .dir_p4_sf_unconfirmed(dir_p4_sf_unconfirmed),
      .dir_p4_llt_op(dir_p4_llt_op),
      .dir_p4_llt_dirty(dir_p4_llt_dirty),
      .dir_p4_snp_valid(dir_p4_snp_valid),
      .dir_p4_snp_htid(dir_p4_snp_htid),
      .dir_p4_snp_opc(dir_p4_snp_opc),
      .dir_p4_snp_line(dir_p4_snp_line),
      .dir_p4_snp_vec(dir_p4_snp_vec),
      .dir_p4_snp_fwd_node(dir_p4_snp_fwd_node),
      .dir_p4_snp_fwd_txnid(dir_p4_snp_fwd_txnid),
      .dir_p4_snp_owner_valid(dir_p4_snp_owner_valid),
      .dir_p4_snp_owner(dir_p4_snp_owner),
      .dir_p4_lld_rd_valid(dir_p4_lld_rd_valid),
      .dir_p4_lld_rd_set(dir_p4_lld_rd_set),
      .dir_p4_lld_rd_way(dir_p4_lld_rd_way),
      .dir_p4_lld_rd_trk(dir_p4_lld_rd_trk),
      .dir_p4_lld_rd_dst(dir_p4_lld_rd_dst),
      .dir_p4_lld_rd_dirty(dir_p4_lld_rd_dirty),
      .dir_p4_lld_wr_valid(dir_p4_lld_wr_valid),
      .dir_p4_lld_wr_set(dir_p4_lld_wr_set),
      .dir_p4_lld_wr_way(dir_p4_lld_wr_way),
      .dir_p4_lld_wr_buf(dir_p4_lld_wr_buf),
      .dir_p4_lld_wr_wq(dir_p4_lld_wr_wq),
      .dir_p4_poison_valid(dir_p4_poison_valid),
      .dir_p4_poison_trk(dir_p4_poison_trk),
      .dir_p4_wq_valid(dir_p4_wq_valid),
      .dir_p4_wq_line(dir_p4_wq_line),
      .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
      .dir_p4_wq_set(dir_p4_wq_set),
      .dir_p4_wq_way(dir_p4_wq_way),
      .dir_p4_wq_buf(dir_p4_wq_buf),
      .dir_p4_wq_notify(dir_p4_wq_notify),
      .dir_p4_wq_trk(dir_p4_wq_trk),
      .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
      .dir_p4_mem_rd_line(dir_p4_mem_rd_line),
      .dir_p4_mem_rd_trk(dir_p4_mem_rd_trk),
      .dir_p4_mem_rd_dst(dir_p4_mem_rd_dst),
      .dir_p4_restore_drop_valid(dir_p4_restore_drop_valid),
      .dir_p4_restore_drop_slot(dir_p4_restore_drop_slot),
      .dir_p4_excl_set_valid(dir_p4_excl_set_valid),
      .dir_p4_excl_set_rq(dir_p4_excl_set_rq),
      .dir_p4_excl_clr_valid(dir_p4_excl_clr_valid),
      .dir_p4_wbpend_dec_valid(dir_p4_wbpend_dec_valid),
      .dir_p4_wbpend_dec_node(dir_p4_wbpend_dec_node),
      .trk_ev_valid(trk_ev_valid),
      .trk_ev_class(trk_ev_class),
      .trk_ev_addr(trk_ev_addr),
      .trk_ev_node(trk_ev_node),
      .trk_ev_info(trk_ev_info),
      .trk_ev_cnt(trk_ev_cnt),
      .trk_perf_llc_hit(trk_perf_llc_hit),
      .trk_perf_llc_miss(trk_perf_llc_miss)
  );

  wire unused_ok = &{
    1'b0,
    ent_live,
    alloc_wait,
    wake_valid,
    arb_trk_alloc_flit[29:27],
    arb_trk_alloc_flit[18:12],
    snp_trk_done_unanswered,
    dbuf_trk_done_pdirty,
    dbuf_trk_done_poison,
    mem_trk_rd_done_poison,
    amo_trk_done_poison,
    p1_idx,
    p2_valid,
    p2_kind,
    p2_sla,
    p4_valid,
    p4_kind,
    p4_sla,
    1'b0
  };

endmodule

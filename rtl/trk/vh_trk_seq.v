// Tracker entries. vh_trk_progress follows the step of each entry and what it still waits
// for, the three field stores keep the request and the results for later passes, and
// vh_trk_pend holds what the entry still has to send. An entry frees once it needs no pass,
// waits for nothing and has nothing left to send.
`include "vh_widths.vh"

module vh_trk_seq #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // allocation
    input  wire                      alloc_valid,
    input  wire [     `VH_TRK_W-1:0] alloc_idx,
    input  wire [ `VH_REQ_OPC_W-1:0] alloc_opc,
    input  wire [    `VH_NODE_W-1:0] alloc_src,
    input  wire [     `VH_TXN_W-1:0] alloc_txnid,
    input  wire [`VH_REQ_SIZE_W-1:0] alloc_size,
    input  wire [      `VH_PA_W-1:0] alloc_addr,
    input  wire                      alloc_byp,
    input  wire [     `VH_TRK_N-1:0] cam_wait,
    input  wire [     `VH_TRK_N-1:0] cam_succ_atomic,
    input  wire [     `VH_TRK_N-1:0] cam_held,
    output wire [     `VH_TRK_N-1:0] ent_wait_sent,

    // issue from the pool
    input wire                 issue_valid,
    input wire [`VH_TRK_W-1:0] issue_idx,

    output wire [           `VH_TRK_N-1:0] ent_ready,
    output wire [           `VH_TRK_N-1:0] ent_amo_ready,
    output wire [           `VH_TRK_N-1:0] ent_wait_ready,
    output wire [           `VH_TRK_N-1:0] ent_handoff_ready,
    input  wire                            handoff_valid,
    input  wire [           `VH_TRK_W-1:0] handoff_idx,
    output wire [           `VH_TRK_N-1:0] ent_live,
    output wire [           `VH_TRK_N-1:0] ent_owned,
    output wire [ `VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,
    output wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,

    // view of one entry for the op in P2
    input  wire [    `VH_TRK_W-1:0] view_idx,
    output wire [`VH_REQ_OPC_W-1:0] ent_p2_opcode,
    output wire [   `VH_NODE_W-1:0] ent_p2_source,
    output wire [    `VH_TXN_W-1:0] ent_p2_txnid,
    output wire [     `VH_PA_W-1:0] ent_p2_address,
    output wire [    `VH_GEN_W-1:0] ent_p2_generation,
    output wire [   `VH_STEP_W-1:0] ent_p2_step,
    output wire                     ent_p2_mark_forward,
    output wire                     ent_p2_mark_read_unique,
    output wire [   `VH_CORE_W-1:0] ent_p2_snoop_target,
    output wire [   `VH_CORE_N-1:0] ent_p2_keep_sharers,
    output wire                     ent_p2_owner_valid,
    output wire [   `VH_CORE_W-1:0] ent_p2_owner,
    output wire                     ent_p2_owner_dirty,
    output wire                     ent_p2_forwarded,
    output wire                     ent_p2_data_home,
    output wire                     ent_p2_passed_dirty,
    output wire                     ent_p2_data_invalid,
    output wire                     ent_p2_data_missing,
    output wire                     ent_p2_snoop_lost,
    output wire                     ent_p2_read_buffer,
    output wire                     ent_p2_atomic_wrote,
    output wire [   `VH_RESP_W-1:0] ent_p2_header_state,
    output wire [    `VH_ERR_W-1:0] ent_p2_header_error,

    // decision for the request op in P3
    input wire                     upd_valid,
    input wire [    `VH_TRK_W-1:0] upd_idx,
    input wire                     upd_replay,
    input wire                     upd_park,
    input wire [   `VH_STEP_W-1:0] dec_p3_step,
    input wire                     dec_p3_pass,
    input wire                     dec_p3_wait_snoop,
    input wire                     dec_p3_wait_read,
    input wire                     dec_p3_read_memory,
    input wire                     dec_p3_read_buffer,
    input wire                     dec_p3_wait_write,
    input wire                     dec_p3_write_memory,
    input wire                     dec_p3_wait_ack,
    input wire                     dec_p3_fenced,
    input wire                     dec_p3_wait_sent,
    input wire                     dec_p3_atomic,
    input wire                     dec_p3_comp_data,
    input wire                     dec_p3_comp_data_source,
    input wire                     dec_p3_comp_data_poison,
    input wire                     dec_p3_response,
    input wire                     dec_p3_response_end,
    input wire [`VH_RSP_OPC_W-1:0] dec_p3_response_opcode,
    input wire [   `VH_RESP_W-1:0] dec_p3_response_state,
    input wire [    `VH_ERR_W-1:0] dec_p3_response_error,
    input wire                     dec_p3_mark_forward,
    input wire                     dec_p3_mark_read_unique,
    input wire [   `VH_CORE_W-1:0] dec_p3_snoop_target,
    input wire [ `VH_PIN_OP_W-1:0] dec_p3_pin_sf,
    input wire [ `VH_PIN_OP_W-1:0] dec_p3_pin_llt,
    input wire [    `VH_WAY_W-1:0] sf_p3_way,
    input wire [    `VH_WAY_W-1:0] llt_p3_way,
    input wire                     dec_p3_arm_snoop,
    input wire                     dec_p3_arm_write,
    input wire [   `VH_NODE_W-1:0] dec_p3_arm_node,
    input wire                     dec_p3_header_valid,
    input wire [   `VH_RESP_W-1:0] dec_p3_header_state,
    input wire [    `VH_ERR_W-1:0] dec_p3_header_error,

    // pinned ways for the op in P1, registered into P2
    input  wire                 p1_valid,
    input  wire [    SET_W-1:0] p1_set,
    output wire [`VH_WAY_N-1:0] dir_p2_pin_sf,
    output wire [`VH_WAY_N-1:0] dir_p2_pin_llt,

    // answers
    input wire                      ing_rsp_valid,
    input wire [     `VH_RSP_W-1:0] ing_rsp_flit,
    input wire                      snp_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] snp_trk_done_trk,
    input wire [    `VH_CORE_N-1:0] snp_trk_done_keep_vec,
    input wire                      snp_trk_done_owner_valid,
    input wire [    `VH_CORE_W-1:0] snp_trk_done_owner,
    input wire                      snp_trk_done_owner_dirty,
    input wire                      snp_trk_done_fwd,
    input wire                      snp_trk_done_dhome,
    input wire                      snp_trk_done_pdirty,
    input wire                      snp_trk_done_lost,
    input wire [     `VH_TRK_N-1:0] snp_trk_unsent,
    input wire                      ing_dat_hint_valid,
    input wire [     `VH_TRK_W-1:0] ing_dat_hint_trk,
    input wire [     `VH_TRK_N-1:0] snp_trk_owed,
    input wire [     `VH_TRK_N-1:0] dbuf_trk_owed,
    input wire                      dbuf_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire                      dbuf_trk_done_inval,
    input wire                      lld_trk_rd_done_valid,
    input wire [     `VH_TRK_W-1:0] lld_trk_rd_done_trk,
    input wire                      lld_trk_rd_done_refetch,
    input wire                      lld_wr_done_valid,
    input wire [     `VH_BUF_W-1:0] lld_wr_done_buf,
    input wire                      mem_trk_rd_done_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_done_trk,
    input wire                      mem_trk_rd_taken_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    input wire                      mem_trk_wr_done_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire                      mem_trk_wr_done_err,
    input wire                      mem_trk_rd_dirty_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_dirty_trk,
    input wire                      amo_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] amo_trk_done_trk,
    input wire                      amo_trk_done_wrote,
    input wire                      cmp_trk_sent_valid,
    input wire [     `VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire                      cmp_trk_rsp_sent_valid,
    input wire [     `VH_TRK_W-1:0] cmp_trk_rsp_sent_trk,
    input wire                      cmp_trk_rsp_ready,
    input wire                      cmp_trk_dat_ready,
    input wire [`VH_TICK_DIV_W-1:0] cfg_tick_div,
    input wire [ `VH_TIMEOUT_W-1:0] cfg_timeout,

    // free
    output wire                 leave_valid,
    output wire [`VH_TRK_W-1:0] leave_idx,
    output wire                 trk_arb_free_valid,
    output wire [`VH_TRK_W-1:0] trk_arb_free_idx,
    output wire                 trk_mem_free_valid,
    output wire [`VH_TRK_W-1:0] trk_mem_free_idx,

    // sent by the tracker itself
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
    output wire                      trk_tick,
    output wire                      trk_dbuf_tmo_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_tmo_trk,

    // events
    output wire                  ev_ack_stray,
    output wire [`VH_NODE_W-1:0] ev_ack_node,
    output wire [`VH_HTID_W-1:0] ev_ack_htid,
    output wire                  ev_tmo,
    output wire [ `VH_TRK_W-1:0] ev_tmo_idx,
    output wire [  `VH_PA_W-1:0] ev_tmo_addr,
    output wire [`VH_NODE_W-1:0] ev_tmo_node,
    output wire [   `VH_TRK_W:0] trk_perf_busy,

    // address of a fenced-owner record
    input  wire [ `VH_TRK_W-1:0] snp_owner_ev_trk,
    output wire [`VH_LINE_W-1:0] trk_owner_ev_line
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;

  // Progress
  wire [N-1:0] e_valid;
  wire [N-1:0] e_need_pass;
  wire [N-1:0] e_in_pipe;
  wire [N-1:0] e_read_missing;

  // Waits
  wire [N-1:0] e_wait_snp;
  wire [N-1:0] e_dat_wait;
  wire [N-1:0] e_closing;
  wire [N-1:0] e_wait_rd;
  wire [N-1:0] e_rd_mem;
  wire [N-1:0] e_rd_buf;
  wire [N-1:0] e_wait_wr;
  wire [N-1:0] e_wr_mem;
  wire [N-1:0] e_wait_amo;

  // Pending sends
  wire [N-1:0] e_amo_pend;
  wire [N-1:0] e_cdat_pend;
  wire [N-1:0] e_rsp_pend;
  wire [N-1:0] e_rsp_end;
  wire [N-1:0] e_arm_req;
  wire [N-1:0] e_hdr_rewrite;

  // Timeout
  wire [N-1:0] e_tmo_pend;

  // Request class at allocation
  wire alloc_wns = (alloc_opc == VH_REQ_WR_NOSNP_FULL) || (alloc_opc == VH_REQ_WR_NOSNP_PTL);
  wire alloc_amo = (alloc_opc >= VH_REQ_ATOM_ADD) && (alloc_opc <= VH_REQ_ATOM_UMAX);

  // Entry terms
  wire [N-1:0] blocked;
  wire [N-1:0] amo_now;
  wire [N-1:0] amo_cand;
  wire [N-1:0] free_cand;
  wire [N-1:0] leave_cand;
  wire [N-1:0] answered;

  assign ent_live = e_valid;

  // One pick per cycle for each kind of send
  wire            free_any;
  wire [     5:0] free_pick;
  wire            rsp_load;
  wire [     5:0] rsp_pick;
  wire            amo_any;
  wire [     5:0] amo_pick;
  wire            amo_skip;
  wire            tmo_any;
  wire [     5:0] tmo_pick;

  wire [64*2-1:0] ent_gen_flat;

  // Request fields and kept results
  wire [64*8-1:0] ent_txnid_flat;
  wire [64*5-1:0] ent_opc_flat;
  wire [64*3-1:0] ent_size_flat;
  wire [64*6-1:0] ent_offset_flat;

  vh_trk_address u_address (
      .clk(clk),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_addr(alloc_addr),
      .ent_sla_flat(ent_sla_flat),
      .ent_offset_flat(ent_offset_flat),
      .timeout_pick(tmo_pick),
      .timeout_address(ev_tmo_addr),
      .view_idx(view_idx),
      .ent_p2_address(ent_p2_address),
      .owner_event_pick(snp_owner_ev_trk),
      .owner_event_line(trk_owner_ev_line)
  );

  vh_trk_request u_request (
      .clk(clk),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_opc(alloc_opc),
      .alloc_src(alloc_src),
      .alloc_txnid(alloc_txnid),
      .alloc_size(alloc_size),
      .ent_src_flat(ent_src_flat),
      .ent_txnid_flat(ent_txnid_flat),
      .ent_opc_flat(ent_opc_flat),
      .ent_size_flat(ent_size_flat),
      .timeout_pick(tmo_pick),
      .timeout_node(ev_tmo_node),
      .view_idx(view_idx),
      .ent_p2_opcode(ent_p2_opcode),
      .ent_p2_source(ent_p2_source),
      .ent_p2_txnid(ent_p2_txnid)
  );

  vh_trk_result u_result (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .ent_live(e_valid),
      .upd_valid(upd_valid),
      .upd_idx(upd_idx),
      .upd_replay(upd_replay),
      .dec_p3_mark_forward(dec_p3_mark_forward),
      .dec_p3_mark_read_unique(dec_p3_mark_read_unique),
      .dec_p3_snoop_target(dec_p3_snoop_target),
      .ent_wait_snoop(e_wait_snp),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_keep_vec(snp_trk_done_keep_vec),
      .snp_trk_done_owner_valid(snp_trk_done_owner_valid),
      .snp_trk_done_owner(snp_trk_done_owner),
      .snp_trk_done_owner_dirty(snp_trk_done_owner_dirty),
      .snp_trk_done_fwd(snp_trk_done_fwd),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .snp_trk_done_lost(snp_trk_done_lost),
      .snp_trk_done_pdirty(snp_trk_done_pdirty),
      .timeout_valid(tmo_any),
      .timeout_pick(tmo_pick),
      .view_idx(view_idx),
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
      .ent_p2_snoop_lost(ent_p2_snoop_lost)
  );

  wire release_valid;
  wire [`VH_TRK_W-1:0] release_idx;

  vh_trk_pend u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_data(alloc_wns || alloc_amo),
      .alloc_atomic(alloc_amo),
      .ent_live(e_valid),
      .ent_held(cam_held),
      .send_free_req(free_cand),
      .send_leave_req(leave_cand),
      .send_amo_req(amo_cand),
      .send_timeout_req(e_tmo_pend & ~answered),
      .handoff_valid(handoff_valid),
      .handoff_idx(handoff_idx),
      .ent_src_flat(ent_src_flat),
      .ent_txnid_flat(ent_txnid_flat),
      .ent_gen_flat(ent_gen_flat),
      .ent_opc_flat(ent_opc_flat),
      .ent_size_flat(ent_size_flat),
      .ent_offset_flat(ent_offset_flat),
      .ent_amo_now(amo_now),
      .ent_read_missing(e_read_missing),
      .ent_wait_snp(e_wait_snp),
      .ent_dat_wait(e_dat_wait),
      .ent_closing(e_closing),
      .ent_wait_rd(e_wait_rd),
      .ent_rd_mem(e_rd_mem),
      .ent_rd_buf(e_rd_buf),
      .ent_wait_wr(e_wait_wr),
      .ent_wr_mem(e_wr_mem),
      .ent_wait_amo(e_wait_amo),
      .ent_blocked(blocked | e_need_pass | e_in_pipe),
      .upd_valid(upd_valid),
      .upd_idx(upd_idx),
      .upd_replay(upd_replay),
      .dec_p3_atomic(dec_p3_atomic),
      .dec_p3_comp_data(dec_p3_comp_data),
      .dec_p3_comp_data_source(dec_p3_comp_data_source),
      .dec_p3_comp_data_poison(dec_p3_comp_data_poison),
      .dec_p3_response(dec_p3_response),
      .dec_p3_response_end(dec_p3_response_end),
      .dec_p3_response_opcode(dec_p3_response_opcode),
      .dec_p3_response_state(dec_p3_response_state),
      .dec_p3_response_error(dec_p3_response_error),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .dec_p3_arm_node(dec_p3_arm_node),
      .dec_p3_header_valid(dec_p3_header_valid),
      .dec_p3_header_state(dec_p3_header_state),
      .dec_p3_header_error(dec_p3_header_error),
      .dec_p3_fenced(dec_p3_fenced),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .snp_trk_done_lost(snp_trk_done_lost),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_trk_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_trk_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .ent_amo_pend(e_amo_pend),
      .ent_cdat_pend(e_cdat_pend),
      .ent_rsp_pend(e_rsp_pend),
      .ent_rsp_end(e_rsp_end),
      .ent_arm_req(e_arm_req),
      .ent_hdr_rewrite(e_hdr_rewrite),
      .free_valid(free_any),
      .free_idx(free_pick),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .rsp_load(rsp_load),
      .rsp_pick(rsp_pick),
      .amo_valid(amo_any),
      .amo_pick(amo_pick),
      .amo_skip(amo_skip),
      .timeout_valid(tmo_any),
      .timeout_pick(tmo_pick),
      .view_idx(view_idx),
      .ent_p2_header_state(ent_p2_header_state),
      .ent_p2_header_error(ent_p2_header_error),
      .trk_arb_free_valid(release_valid),
      .trk_arb_free_idx(release_idx),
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
      .trk_perf_busy(trk_perf_busy)
  );

  assign ev_tmo = tmo_any;
  assign ev_tmo_idx = tmo_pick;

  // The write queue takes the free before the hold. A tracker held for a silent core has
  // finished with its line, and the restore pass of a failed write must not wait for it.
  assign trk_mem_free_valid = release_valid;
  assign trk_mem_free_idx = release_idx;

  // Return to the arbiter
  vh_trk_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(release_valid),
      .release_idx(release_idx),
      .trk_owed(snp_trk_owed | dbuf_trk_owed),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx)
  );

  // Entry progress and waits
  vh_trk_progress u_progress (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_byp(alloc_byp),
      .cam_wait(cam_wait),
      .cam_succ_atomic(cam_succ_atomic),
      .issue_valid(issue_valid),
      .issue_idx(issue_idx),
      .upd_valid(upd_valid),
      .upd_idx(upd_idx),
      .upd_replay(upd_replay),
      .upd_park(upd_park),
      .dec_p3_step(dec_p3_step),
      .dec_p3_pass(dec_p3_pass),
      .alloc_data(alloc_wns || alloc_amo),
      .ent_src_flat(ent_src_flat),
      .dec_p3_wait_snoop(dec_p3_wait_snoop),
      .dec_p3_wait_read(dec_p3_wait_read),
      .dec_p3_read_memory(dec_p3_read_memory),
      .dec_p3_read_buffer(dec_p3_read_buffer),
      .dec_p3_wait_write(dec_p3_wait_write),
      .dec_p3_write_memory(dec_p3_write_memory),
      .dec_p3_wait_ack(dec_p3_wait_ack),
      .dec_p3_fenced(dec_p3_fenced),
      .dec_p3_wait_sent(dec_p3_wait_sent),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .ent_amo_pend(e_amo_pend),
      .ent_cdat_pend(e_cdat_pend),
      .ent_rsp_pend(e_rsp_pend),
      .ent_rsp_end(e_rsp_end),
      .ent_arm_req(e_arm_req),
      .ent_hdr_rewrite(e_hdr_rewrite),
      .ent_opc_flat(ent_opc_flat),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .snp_trk_done_lost(snp_trk_done_lost),
      .snp_trk_unsent(snp_trk_unsent),
      .ing_dat_hint_valid(ing_dat_hint_valid),
      .ing_dat_hint_trk(ing_dat_hint_trk),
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
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .amo_trk_done_wrote(amo_trk_done_wrote),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_trk_rsp_sent_valid(cmp_trk_rsp_sent_valid),
      .cmp_trk_rsp_sent_trk(cmp_trk_rsp_sent_trk),
      .cfg_tick_div(cfg_tick_div),
      .cfg_timeout(cfg_timeout),
      .rsp_load(rsp_load),
      .rsp_pick(rsp_pick),
      .free_valid(free_any),
      .free_idx(free_pick),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .amo_valid(amo_any),
      .amo_pick(amo_pick),
      .amo_skip(amo_skip),
      .timeout_valid(tmo_any),
      .timeout_pick(tmo_pick),
      .ent_wait_snp(e_wait_snp),
      .ent_dat_wait(e_dat_wait),
      .ent_closing(e_closing),
      .ent_wait_rd(e_wait_rd),
      .ent_rd_mem(e_rd_mem),
      .ent_rd_buf(e_rd_buf),
      .ent_wait_wr(e_wait_wr),
      .ent_wr_mem(e_wr_mem),
      .ent_wait_amo(e_wait_amo),
      .ent_wait_sent(ent_wait_sent),
      .ent_answered(answered),
      .ent_timeout_pending(e_tmo_pend),
      .trk_tick(trk_tick),
      .trk_dbuf_tmo_valid(trk_dbuf_tmo_valid),
      .trk_dbuf_tmo_trk(trk_dbuf_tmo_trk),
      .ev_ack_stray(ev_ack_stray),
      .ev_ack_node(ev_ack_node),
      .ev_ack_htid(ev_ack_htid),
      .ent_ready(ent_ready),
      .ent_amo_ready(ent_amo_ready),
      .ent_wait_ready(ent_wait_ready),
      .ent_handoff_ready(ent_handoff_ready),
      .ent_live(e_valid),
      .ent_owned(ent_owned),
      .ent_need_pass(e_need_pass),
      .ent_in_pipe(e_in_pipe),
      .ent_blocked(blocked),
      .ent_amo_now(amo_now),
      .send_amo_req(amo_cand),
      .send_free_req(free_cand),
      .send_leave_req(leave_cand),
      .ent_read_missing(e_read_missing),
      .ent_gen_flat(ent_gen_flat),
      .view_idx(view_idx),
      .ent_p2_generation(ent_p2_generation),
      .ent_p2_step(ent_p2_step),
      .ent_p2_data_invalid(ent_p2_data_invalid),
      .ent_p2_data_missing(ent_p2_data_missing),
      .ent_p2_atomic_wrote(ent_p2_atomic_wrote)
  );

  vh_trk_pin #(
      .SET_W(SET_W)
  ) u_pin (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .free_valid(free_any),
      .free_idx(free_pick),
      .update_valid(upd_valid && !upd_replay),
      .update_idx(upd_idx),
      .update_pin_sf(dec_p3_pin_sf),
      .update_pin_llt(dec_p3_pin_llt),
      .sf_p3_way(sf_p3_way),
      .llt_p3_way(llt_p3_way),
      .ent_live(e_valid),
      .ent_sla_flat(ent_sla_flat),
      .p1_valid(p1_valid),
      .p1_set(p1_set),
      .dir_p2_pin_sf(dir_p2_pin_sf),
      .dir_p2_pin_llt(dir_p2_pin_llt)
  );

  // View for the op in P2
  assign ent_p2_read_buffer = e_rd_buf[view_idx];

endmodule

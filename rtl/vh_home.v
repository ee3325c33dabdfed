// Vergennes-HN home node slice. Requests enter through the mesh ingress, are accepted
// by the arbiter into a tracker, and make one or two passes down the directory pipeline,
// which reads the snoop filter and LLC tags of one set together and launches snoops,
// data-array reads and memory reads. Data moves on its own path (LLC data array, line
// buffers, AXI) and leaves through the completion generator and mesh egress.
`include "vh_widths.vh"

module vh_home #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Straps
    input wire [ `VH_NODE_W-1:0] strap_node_id,
    input wire [`VH_SLICE_W-1:0] strap_slice_idx,

    // Mesh in
    input  wire                 req_in_valid,
    input  wire [`VH_REQ_W-1:0] req_in_flit,
    output wire                 req_in_crd,
    input  wire                 snp_in_valid,
    input  wire [`VH_SNP_W-1:0] snp_in_flit,
    output wire                 snp_in_crd,
    input  wire                 rsp_in_valid,
    input  wire [`VH_RSP_W-1:0] rsp_in_flit,
    output wire                 rsp_in_crd,
    input  wire                 dat_in_valid,
    input  wire [`VH_DAT_W-1:0] dat_in_flit,
    output wire                 dat_in_crd,

    // Mesh out
    output wire                 snp_out_valid,
    output wire [`VH_SNP_W-1:0] snp_out_flit,
    input  wire                 snp_out_crd,
    output wire                 rsp_out_valid,
    output wire [`VH_RSP_W-1:0] rsp_out_flit,
    input  wire                 rsp_out_crd,
    output wire                 dat_out_valid,
    output wire [`VH_DAT_W-1:0] dat_out_flit,
    input  wire                 dat_out_crd,

    // AXI4 master
    output wire [   `VH_AXI_ID_W-1:0] axi_awid,
    output wire [       `VH_PA_W-1:0] axi_awaddr,
    output wire [  `VH_AXI_LEN_W-1:0] axi_awlen,
    output wire [ `VH_AXI_SIZE_W-1:0] axi_awsize,
    output wire [`VH_AXI_BURST_W-1:0] axi_awburst,
    output wire                       axi_awvalid,
    input  wire                       axi_awready,
    output wire [     `VH_BEAT_W-1:0] axi_wdata,
    output wire [       `VH_BE_W-1:0] axi_wstrb,
    output wire                       axi_wlast,
    output wire [ `VH_AXI_USER_W-1:0] axi_wuser,
    output wire                       axi_wvalid,
    input  wire                       axi_wready,
    input  wire [   `VH_AXI_ID_W-1:0] axi_bid,
    input  wire [ `VH_AXI_RESP_W-1:0] axi_bresp,
    input  wire                       axi_bvalid,
    output wire                       axi_bready,
    output wire [   `VH_AXI_ID_W-1:0] axi_arid,
    output wire [       `VH_PA_W-1:0] axi_araddr,
    output wire [  `VH_AXI_LEN_W-1:0] axi_arlen,
    output wire [ `VH_AXI_SIZE_W-1:0] axi_arsize,
    output wire [`VH_AXI_BURST_W-1:0] axi_arburst,
    output wire                       axi_arvalid,
    input  wire                       axi_arready,
    input  wire [   `VH_AXI_ID_W-1:0] axi_rid,
    input  wire [     `VH_BEAT_W-1:0] axi_rdata,
    input  wire [ `VH_AXI_RESP_W-1:0] axi_rresp,
    input  wire                       axi_rlast,
    input  wire [ `VH_AXI_USER_W-1:0] axi_ruser,
    input  wire                       axi_rvalid,
    output wire                       axi_rready,

    // APB4 slave
    input  wire                    apb_psel,
    input  wire                    apb_penable,
    input  wire                    apb_pwrite,
    input  wire [  `VH_APB_AW-1:0] apb_paddr,
    input  wire [  `VH_APB_DW-1:0] apb_pwdata,
    input  wire [`VH_APB_DW/8-1:0] apb_pstrb,
    input  wire [             2:0] apb_pprot,
    output wire [  `VH_APB_DW-1:0] apb_prdata,
    output wire                    apb_pready,
    output wire                    apb_pslverr,

    output wire irq
);

  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_regmap.vh"

  wire home_rst_n;

  vh_rst_sync u_rst_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(home_rst_n)
  );

  // Configuration
  wire [          VH_TICK_DIV_W-1:0] cfg_tick_div;
  wire [           VH_TIMEOUT_W-1:0] cfg_timeout;
  wire [         VH_PF_THRESH_W-1:0] cfg_pf_thresh;
  wire [VH_QOS_N*VH_QOS_SHARE_W-1:0] cfg_qos_share;
  wire [     VH_GRANT_RECLAIM_W-1:0] cfg_grant_reclaim;
  wire [         VH_QOS_AGING_W-1:0] cfg_qos_aging;
  wire                               cfg_scrub_en;
  wire [                       15:0] cfg_scrub_interval;
  wire [           VH_TIMEOUT_W-1:0] cfg_bi_timeout;
  wire [       VH_FENCE_LIMIT_W-1:0] cfg_fence_limit;

  // Ingress
  wire                               ing_req_valid;
  wire [               VH_REQ_W-1:0] ing_req_flit;
  wire                               ing_arb_hold_add_valid;
  wire [                VH_RQ_W-1:0] ing_arb_hold_add_requester;
  wire [               VH_QOS_W-1:0] ing_arb_hold_add_qos;
  wire                               ing_arb_hold_drop_valid;
  wire [                VH_RQ_W-1:0] ing_arb_hold_drop_requester;
  wire [               VH_QOS_W-1:0] ing_arb_hold_drop_qos;
  wire                               ing_err_valid;
  wire [                        4:0] ing_err_opc;
  wire [              VH_NODE_W-1:0] ing_err_src;
  wire [               VH_TXN_W-1:0] ing_err_txnid;
  wire                               ing_rsp_valid;
  wire [               VH_RSP_W-1:0] ing_rsp_flit;
  wire                               ing_dat_valid;
  wire [               VH_DAT_W-1:0] ing_dat_flit;
  wire                               ing_dat_hint_valid;
  wire [               VH_TRK_W-1:0] ing_dat_hint_trk;

  // Arbiter
  wire                               arb_ing_req_ready;
  wire                               arb_trk_alloc_valid;
  wire [               VH_TRK_W-1:0] arb_trk_alloc_idx;
  wire [               VH_REQ_W-1:0] arb_trk_alloc_flit;
  wire                               arb_cmp_rsp_valid;
  wire [                        3:0] arb_cmp_rsp_opc;
  wire [              VH_NODE_W-1:0] arb_cmp_rsp_tgt;
  wire [               VH_TXN_W-1:0] arb_cmp_rsp_txnid;
  wire [               VH_QOS_W-1:0] arb_cmp_rsp_qos;
  wire                               arb_perf_accept;
  wire                               arb_perf_retry;
  wire                               arb_perf_decline;

  // Egress
  wire                               egr_snp_ready;
  wire                               egr_cmp_rsp_ready;
  wire                               egr_cmp_dat_ready;
  wire                               egr_perf_dat;

  // Tracker and directory control
  wire                               dir_init_done;
  wire                               trk_tick;
  wire                               trk_arb_free_valid;
  wire [               VH_TRK_W-1:0] trk_arb_free_idx;
  wire                               trk_mem_free_valid;
  wire [               VH_TRK_W-1:0] trk_mem_free_idx;
  wire                               dir_p1_valid;
  wire [               VH_OPK_W-1:0] dir_p1_kind;
  wire [               VH_SLA_W-1:0] dir_p1_sla;
  wire [              VH_NODE_W-1:0] dir_p1_src;
  wire [                  SET_W-1:0] dir_p1_set_sf_tag_a;
  wire [                  SET_W-1:0] dir_p1_set_sf_tag_b;
  wire [                  SET_W-1:0] dir_p1_set_sf_state;
  wire [                  SET_W-1:0] dir_p1_set_sf_fwd;
  wire [                  SET_W-1:0] dir_p1_set_llt;
  wire [                  SET_W-1:0] dir_p1_set_excl;
  wire [               VH_WAY_N-1:0] dir_p2_pin_sf;
  wire [               VH_WAY_N-1:0] dir_p2_pin_llt;
  wire                               dir_p4_valid;
  wire [               VH_OPK_W-1:0] dir_p4_kind;
  wire [               VH_SLA_W-1:0] dir_p4_sla;
  wire [                VH_BI_W-1:0] dir_p4_bi;
  wire [               VH_AOP_W-1:0] dir_p4_sf_op;
  wire [          VH_SF_STATE_W-1:0] dir_p4_sf_state;
  wire [              VH_CORE_W-1:0] dir_p4_sf_owner;
  wire [              VH_CORE_N-1:0] dir_p4_sf_sharers;
  wire                               dir_p4_sf_unconfirmed;
  wire [               VH_AOP_W-1:0] dir_p4_llt_op;
  wire                               dir_p4_llt_dirty;
  wire                               dir_p4_snp_valid;
  wire [              VH_HTID_W-1:0] dir_p4_snp_htid;
  wire [           VH_SNP_OPC_W-1:0] dir_p4_snp_opc;
  wire [              VH_LINE_W-1:0] dir_p4_snp_line;
  wire [              VH_CORE_N-1:0] dir_p4_snp_vec;
  wire [              VH_NODE_W-1:0] dir_p4_snp_fwd_node;
  wire [               VH_TXN_W-1:0] dir_p4_snp_fwd_txnid;
  wire                               dir_p4_snp_owner_valid;
  wire [              VH_CORE_W-1:0] dir_p4_snp_owner;
  wire                               dir_p4_lld_rd_valid;
  wire [                  SET_W-1:0] dir_p4_lld_rd_set;
  wire [               VH_WAY_W-1:0] dir_p4_lld_rd_way;
  wire [               VH_TRK_W-1:0] dir_p4_lld_rd_trk;
  wire [               VH_DST_W-1:0] dir_p4_lld_rd_dst;
  wire                               dir_p4_lld_rd_dirty;
  wire                               dir_p4_lld_wr_valid;
  wire [                  SET_W-1:0] dir_p4_lld_wr_set;
  wire [               VH_WAY_W-1:0] dir_p4_lld_wr_way;
  wire [               VH_BUF_W-1:0] dir_p4_lld_wr_buf;
  wire                               dir_p4_lld_wr_wq;
  wire                               dir_p4_poison_valid;
  wire [               VH_TRK_W-1:0] dir_p4_poison_trk;
  wire                               dir_p4_wq_valid;
  wire [              VH_LINE_W-1:0] dir_p4_wq_line;
  wire                               dir_p4_wq_src_llc;
  wire [                  SET_W-1:0] dir_p4_wq_set;
  wire [               VH_WAY_W-1:0] dir_p4_wq_way;
  wire [               VH_BUF_W-1:0] dir_p4_wq_buf;
  wire                               dir_p4_wq_notify;
  wire [               VH_TRK_W-1:0] dir_p4_wq_trk;
  wire                               dir_p4_mem_rd_valid;
  wire [              VH_LINE_W-1:0] dir_p4_mem_rd_line;
  wire [               VH_TRK_W-1:0] dir_p4_mem_rd_trk;
  wire [               VH_DST_W-1:0] dir_p4_mem_rd_dst;
  wire                               dir_p4_restore_drop_valid;
  wire [           VH_WQ_SLOT_W-1:0] dir_p4_restore_drop_slot;
  wire                               dir_p4_excl_set_valid;
  wire [                VH_RQ_W-1:0] dir_p4_excl_set_rq;
  wire                               dir_p4_excl_clr_valid;
  wire                               dir_p4_wbpend_dec_valid;
  wire [              VH_CORE_W-1:0] dir_p4_wbpend_dec_node;
  wire                               trk_cmp_rsp_valid;
  wire [                        3:0] trk_cmp_rsp_opc;
  wire [              VH_NODE_W-1:0] trk_cmp_rsp_tgt;
  wire [               VH_TXN_W-1:0] trk_cmp_rsp_txnid;
  wire [               VH_TRK_W-1:0] trk_cmp_rsp_trk;
  wire [              VH_HTID_W-1:0] trk_cmp_rsp_htid;
  wire [              VH_RESP_W-1:0] trk_cmp_rsp_resp;
  wire [               VH_ERR_W-1:0] trk_cmp_rsp_err;
  wire                               trk_cmp_hdr_valid;
  wire [               VH_TRK_W-1:0] trk_cmp_hdr_trk;
  wire [              VH_NODE_W-1:0] trk_cmp_hdr_tgt;
  wire [               VH_TXN_W-1:0] trk_cmp_hdr_txnid;
  wire [              VH_HTID_W-1:0] trk_cmp_hdr_htid;
  wire [              VH_RESP_W-1:0] trk_cmp_hdr_resp;
  wire [               VH_ERR_W-1:0] trk_cmp_hdr_err;
  wire                               trk_cmp_dat_valid;
  wire [               VH_TRK_W-1:0] trk_cmp_dat_trk;
  wire                               trk_cmp_dat_src;
  wire                               trk_cmp_dat_poison;
  wire                               trk_dbuf_arm_valid;
  wire [               VH_TRK_W-1:0] trk_dbuf_arm_trk;
  wire [               VH_GEN_W-1:0] trk_dbuf_arm_gen;
  wire [                        1:0] trk_dbuf_arm_kind;
  wire [              VH_NODE_W-1:0] trk_dbuf_arm_node;
  wire                               trk_dbuf_clr_valid;
  wire [               VH_TRK_W-1:0] trk_dbuf_clr_trk;
  wire                               trk_dbuf_close_valid;
  wire [               VH_TRK_W-1:0] trk_dbuf_close_trk;
  wire                               trk_dbuf_tmo_valid;
  wire [               VH_TRK_W-1:0] trk_dbuf_tmo_trk;
  wire                               trk_amo_valid;
  wire [               VH_TRK_W-1:0] trk_amo_trk;
  wire [           VH_REQ_OPC_W-1:0] trk_amo_opc;
  wire [          VH_REQ_SIZE_W-1:0] trk_amo_size;
  wire [                        5:0] trk_amo_offset;
  wire                               trk_mem_detach_valid;
  wire [               VH_TRK_W-1:0] trk_mem_detach_trk;
  wire                               trk_snp_abort_valid;
  wire [               VH_TRK_W-1:0] trk_snp_abort_trk;
  wire                               trk_sf_p0_gnt;
  wire                               trk_ras_p0_gnt;
  wire                               trk_mem_p0_gnt;
  wire                               trk_perf_llc_hit;
  wire                               trk_perf_llc_miss;
  wire [                 VH_TRK_W:0] trk_perf_busy;

  // Snoop filter
  wire                               sf_p3_hit;
  wire [               VH_WAY_W-1:0] sf_p3_way;
  wire [          VH_SF_STATE_W-1:0] sf_p3_state;
  wire [              VH_CORE_W-1:0] sf_p3_owner;
  wire [              VH_CORE_N-1:0] sf_p3_sharers;
  wire                               sf_p3_unconfirmed;
  wire                               sf_p3_alloc_ok;
  wire                               sf_p3_victim_valid;
  wire                               sf_p3_bi_hit;
  wire                               sf_p3_bi_full;
  wire                               sf_p3_replay;
  wire                               sf_snp_job_valid;
  wire [                VH_BI_W-1:0] sf_snp_job_bi;
  wire [               VH_GEN_W-1:0] sf_snp_job_gen;
  wire [              VH_LINE_W-1:0] sf_snp_job_line;
  wire [              VH_CORE_N-1:0] sf_snp_job_vec;
  wire                               sf_snp_job_owner_valid;
  wire [              VH_CORE_W-1:0] sf_snp_job_owner;
  wire                               sf_snp_abort_valid;
  wire [                VH_BI_W-1:0] sf_snp_abort_bi;
  wire                               sf_dbuf_arm_valid;
  wire [                VH_BI_W-1:0] sf_dbuf_arm_bi;
  wire [               VH_GEN_W-1:0] sf_dbuf_arm_gen;
  wire [              VH_NODE_W-1:0] sf_dbuf_arm_node;
  wire                               sf_dbuf_close_valid;
  wire [                VH_BI_W-1:0] sf_dbuf_close_bi;
  wire                               sf_p0_req_valid;
  wire [               VH_OPK_W-1:0] sf_p0_req_kind;
  wire [                VH_BI_W-1:0] sf_p0_req_bi;
  wire [               VH_SLA_W-1:0] sf_p0_req_sla;
  wire                               sf_bi_freed;
  wire                               sf_perf_evict;
  wire [                 36-SET_W:0] sf_p4_re_tag;
  wire                               llt_p4_re_dirty;

  // LLC tags
  wire                               llt_p3_hit;
  wire [               VH_WAY_W-1:0] llt_p3_way;
  wire                               llt_p3_dirty;
  wire                               llt_p3_alloc_ok;
  wire                               llt_p3_victim_valid;
  wire                               llt_p3_victim_dirty;
  wire [               VH_SLA_W-1:0] llt_p3_victim_sla;
  wire                               llt_p3_replay;

  // Snoop engine

  // Fenced nodes. Held at zero until the fence register is built.
  wire                               snp_egr_valid;
  wire [               VH_SNP_W-1:0] snp_egr_flit;
  wire                               snp_sf_job_ready;
  wire                               snp_trk_done_valid;
  wire [               VH_TRK_W-1:0] snp_trk_done_trk;
  wire [              VH_CORE_N-1:0] snp_trk_done_keep_vec;
  wire                               snp_trk_done_owner_valid;
  wire [              VH_CORE_W-1:0] snp_trk_done_owner;
  wire                               snp_trk_done_owner_dirty;
  wire                               snp_trk_done_fwd;
  wire                               snp_trk_done_dhome;
  wire                               snp_trk_done_pdirty;
  wire                               snp_trk_done_lost;
  wire [              VH_CORE_N-1:0] snp_trk_done_unanswered;
  wire [               VH_TRK_N-1:0] snp_trk_owed;
  wire [               VH_TRK_N-1:0] snp_trk_unsent;
  wire                               snp_sf_done_valid;
  wire [                VH_BI_W-1:0] snp_sf_done_bi;
  wire                               snp_sf_done_dhome;
  wire                               snp_sf_done_pdirty;
  wire [              VH_CORE_N-1:0] snp_sf_done_unanswered;
  wire [              VH_CORE_N-1:0] snp_sf_done_owed;
  wire                               snp_sf_late_valid;
  wire [                VH_BI_W-1:0] snp_sf_late_bi;
  wire [               VH_GEN_W-1:0] snp_sf_late_gen;
  wire [              VH_CORE_W-1:0] snp_sf_late_core;
  wire                               snp_sf_late_dhome;
  wire                               snp_sf_late_owed;
  wire [                VH_BI_N-1:0] sf_snp_owed_open;
  wire [       VH_BI_N*VH_GEN_W-1:0] sf_snp_owed_gen;
  wire [      VH_BI_N*VH_CORE_W-1:0] sf_snp_owed_core;
  wire [              VH_CORE_N-1:0] snp_wbpend_nz;

  // Failed-node fence
  wire [                VH_RQ_N-1:0] fence_nodes;
  wire                               fence_new_valid;
  wire [              VH_NODE_W-1:0] fence_new_node;
  wire [              VH_CORE_N-1:0] snp_fence_owed;
  wire [              VH_CORE_N-1:0] sf_fence_owed;
  wire [                VH_RQ_N-1:0] dbuf_fence_owed;
  wire [               VH_TRK_N-1:0] dbuf_trk_owed;
  wire [            VH_BI_USE_N-1:0] dbuf_sf_owed_use;
  wire [  VH_BI_USE_N*VH_CORE_W-1:0] dbuf_sf_owed_core;
  wire                               fence_ev_valid;
  wire [                VH_EV_W-1:0] fence_ev_class;
  wire [                VH_PA_W-1:0] fence_ev_addr;
  wire [              VH_NODE_W-1:0] fence_ev_node;
  wire [           VH_EV_INFO_W-1:0] fence_ev_info;
  wire [                VH_EV_N-1:0] fence_ev_cnt;
  wire                               snp_perf_sent;
  wire [               VH_TRK_W-1:0] snp_owner_ev_trk;
  wire [                VH_BI_W-1:0] snp_owner_ev_bi;
  wire [              VH_LINE_W-1:0] trk_owner_ev_line;
  wire [              VH_LINE_W-1:0] sf_owner_ev_line;

  // Exclusive monitors
  wire                               excl_p3_ok;

  // LLC data
  wire                               lld_p3_busy;
  wire                               lld_rtn_valid;
  wire [               VH_DST_W-1:0] lld_rtn_dst;
  wire [               VH_BUF_W-1:0] lld_rtn_idx;
  wire                               lld_rtn_beat;
  wire                               lld_rtn_last;
  wire [              VH_BEAT_W-1:0] lld_rtn_data;
  wire [               VH_PSN_W-1:0] lld_rtn_poison;
  wire                               lld_cmp_book_valid;
  wire                               lld_trk_rd_done_valid;
  wire [               VH_TRK_W-1:0] lld_trk_rd_done_trk;
  wire                               lld_trk_rd_done_refetch;
  wire                               lld_wr_done_valid;
  wire [               VH_BUF_W-1:0] lld_wr_done_buf;
  wire                               lld_dbuf_rd_valid;
  wire [               VH_BUF_W-1:0] lld_dbuf_rd_buf;
  wire                               lld_dbuf_rd_beat;

  // Memory interface
  wire                               mem_p3_wq_full;
  wire                               mem_p3_wq_match;
  wire [           VH_WQ_SLOT_W-1:0] mem_wq_slot_next;
  wire                               mem_rtn_valid;
  wire [               VH_DST_W-1:0] mem_rtn_dst;
  wire [               VH_TRK_W-1:0] mem_rtn_trk;
  wire                               mem_rtn_beat;
  wire                               mem_rtn_last;
  wire [              VH_BEAT_W-1:0] mem_rtn_data;
  wire [               VH_PSN_W-1:0] mem_rtn_poison;
  wire                               mem_rtn_served;
  wire [            VH_AXI_ID_W-1:0] mem_rtn_rid;
  wire [          VH_AXI_RESP_W-1:0] mem_rtn_rresp;
  wire [              VH_LINE_W-1:0] mem_rtn_line;
  wire                               mem_trk_rd_done_valid;
  wire [               VH_TRK_W-1:0] mem_trk_rd_done_trk;
  wire                               mem_trk_rd_done_poison;
  wire                               mem_trk_rd_taken_valid;
  wire [               VH_TRK_W-1:0] mem_trk_rd_taken_trk;
  wire [                        1:0] mem_cmp_rtn_valid;
  wire [             2*VH_TRK_W-1:0] mem_cmp_rtn_trk;
  wire                               mem_trk_wr_done_valid;
  wire [               VH_TRK_W-1:0] mem_trk_wr_done_trk;
  wire                               mem_trk_wr_done_err;
  wire                               mem_trk_rd_dirty_valid;
  wire [               VH_TRK_W-1:0] mem_trk_rd_dirty_trk;
  wire                               mem_dbuf_rd_valid;
  wire [               VH_BUF_W-1:0] mem_dbuf_rd_buf;
  wire                               mem_dbuf_rd_beat;
  wire                               mem_p0_req_valid;
  wire [           VH_WQ_SLOT_W-1:0] mem_p0_req_slot;
  wire [               VH_SLA_W-1:0] mem_p0_req_sla;
  wire                               mem_perf_rd;
  wire                               mem_perf_wr;

  // Line buffers, completions, ALU
  wire                               dbuf_trk_done_valid;
  wire [               VH_TRK_W-1:0] dbuf_trk_done_trk;
  wire                               dbuf_trk_done_inval;
  wire                               dbuf_trk_done_pdirty;
  wire                               dbuf_trk_done_poison;
  wire                               dbuf_sf_done_valid;
  wire [                VH_BI_W-1:0] dbuf_sf_done_bi;
  wire                               dbuf_sf_done_pdirty;
  wire                               dbuf_sf_done_closed;
  wire                               dbuf_mem_rtn_ready;
  wire                               dbuf_lld_hold;
  wire                               dbuf_lld_rd_ready;
  wire                               dbuf_mem_rd_ready;
  wire [              VH_BEAT_W-1:0] dbuf_rd_data;
  wire [                VH_BE_W-1:0] dbuf_rd_be;
  wire [               VH_PSN_W-1:0] dbuf_rd_poison;
  wire                               dbuf_lld_rd_rvalid;
  wire                               dbuf_mem_rd_rvalid;
  wire                               amo_trk_done_valid;
  wire [               VH_TRK_W-1:0] amo_trk_done_trk;
  wire                               amo_trk_done_poison;
  wire                               amo_trk_done_wrote;
  wire                               cmp_egr_rsp_valid;
  wire [               VH_RSP_W-1:0] cmp_egr_rsp_flit;
  wire                               cmp_egr_dat_valid;
  wire [               VH_DAT_W-1:0] cmp_egr_dat_flit;
  wire                               cmp_ing_err_ready;
  wire                               cmp_arb_rsp_ready;
  wire                               cmp_trk_rsp_ready;
  wire                               cmp_trk_dat_ready;
  wire                               cmp_lld_book_ready;
  wire                               cmp_mem_rtn_ready;
  wire                               cmp_trk_sent_valid;
  wire [               VH_TRK_W-1:0] cmp_trk_sent_trk;
  wire                               cmp_trk_rsp_sent_valid;
  wire [               VH_TRK_W-1:0] cmp_trk_rsp_sent_trk;

  // RAS
  wire                               ras_p0_req_valid;
  wire [                  SET_W-1:0] ras_p0_req_set;

  // LLC data scrub
  wire [               VH_WAY_N-1:0] ras_llt_scrub_drop;
  wire                               llt_lld_scrub_valid;
  wire [                  SET_W-1:0] llt_lld_scrub_set;
  wire [               VH_WAY_N-1:0] llt_lld_scrub_ways;
  wire [               VH_WAY_N-1:0] llt_lld_scrub_dirty;
  wire                               lld_ras_scrub_done;
  wire [               VH_WAY_N-1:0] lld_ras_scrub_drop;

  // RAS register window
  wire                               reg_ras_valid;
  wire                               reg_ras_write;
  wire [              VH_APB_AW-1:0] reg_ras_addr;
  wire [              VH_APB_DW-1:0] reg_ras_wdata;
  wire [            VH_APB_DW/8-1:0] reg_ras_wstrb;
  wire [              VH_APB_DW-1:0] ras_reg_rdata;
  wire                               ras_reg_err;

  // Error events, one port per source unit
  wire                               ing_ev_valid;
  wire [                VH_EV_W-1:0] ing_ev_class;
  wire [                VH_PA_W-1:0] ing_ev_addr;
  wire [              VH_NODE_W-1:0] ing_ev_node;
  wire [           VH_EV_INFO_W-1:0] ing_ev_info;
  wire [                VH_EV_N-1:0] ing_ev_cnt;
  wire                               arb_ev_valid;
  wire [                VH_EV_W-1:0] arb_ev_class;
  wire [                VH_PA_W-1:0] arb_ev_addr;
  wire [              VH_NODE_W-1:0] arb_ev_node;
  wire [           VH_EV_INFO_W-1:0] arb_ev_info;
  wire [                VH_EV_N-1:0] arb_ev_cnt;
  wire                               trk_ev_valid;
  wire [                VH_EV_W-1:0] trk_ev_class;
  wire [                VH_PA_W-1:0] trk_ev_addr;
  wire [              VH_NODE_W-1:0] trk_ev_node;
  wire [           VH_EV_INFO_W-1:0] trk_ev_info;
  wire [                VH_EV_N-1:0] trk_ev_cnt;
  wire                               sf_ev_valid;
  wire [                VH_EV_W-1:0] sf_ev_class;
  wire [                VH_PA_W-1:0] sf_ev_addr;
  wire [              VH_NODE_W-1:0] sf_ev_node;
  wire [           VH_EV_INFO_W-1:0] sf_ev_info;
  wire [                VH_EV_N-1:0] sf_ev_cnt;
  wire                               llt_ev_valid;
  wire [                VH_EV_W-1:0] llt_ev_class;
  wire [                VH_PA_W-1:0] llt_ev_addr;
  wire [              VH_NODE_W-1:0] llt_ev_node;
  wire [           VH_EV_INFO_W-1:0] llt_ev_info;
  wire [                VH_EV_N-1:0] llt_ev_cnt;
  wire                               snp_ev_valid;
  wire [                VH_EV_W-1:0] snp_ev_class;
  wire [                VH_PA_W-1:0] snp_ev_addr;
  wire [              VH_NODE_W-1:0] snp_ev_node;
  wire [           VH_EV_INFO_W-1:0] snp_ev_info;
  wire [                VH_EV_N-1:0] snp_ev_cnt;
  wire                               lld_ev_valid;
  wire [                VH_EV_W-1:0] lld_ev_class;
  wire [                VH_PA_W-1:0] lld_ev_addr;
  wire [              VH_NODE_W-1:0] lld_ev_node;
  wire [           VH_EV_INFO_W-1:0] lld_ev_info;
  wire [                VH_EV_N-1:0] lld_ev_cnt;
  wire                               mem_ev_valid;
  wire [                VH_EV_W-1:0] mem_ev_class;
  wire [                VH_PA_W-1:0] mem_ev_addr;
  wire [              VH_NODE_W-1:0] mem_ev_node;
  wire [           VH_EV_INFO_W-1:0] mem_ev_info;
  wire [                VH_EV_N-1:0] mem_ev_cnt;
  wire                               dbuf_ev_valid;
  wire [                VH_EV_W-1:0] dbuf_ev_class;
  wire [                VH_PA_W-1:0] dbuf_ev_addr;
  wire [              VH_NODE_W-1:0] dbuf_ev_node;
  wire [           VH_EV_INFO_W-1:0] dbuf_ev_info;
  wire [                VH_EV_N-1:0] dbuf_ev_cnt;

  // Port handshakes are held low in reset, so no port accepts a transfer before the logic
  // behind it is out of reset. We gate them with one enable flop per port group, not with the
  // reset net, to keep the reset tree off the data paths. An enable rises a cycle after the
  // release, when every unit output still has its reset value.
  reg                                home_mesh_in_en;
  reg                                home_mesh_out_en;
  reg                                home_axi_en;
  reg                                home_apb_en;

  always @(posedge clk or negedge home_rst_n) begin
    if (!home_rst_n) begin
      home_mesh_in_en  <= 1'b0;
      home_mesh_out_en <= 1'b0;
      home_axi_en      <= 1'b0;
      home_apb_en      <= 1'b0;
    end else begin
      home_mesh_in_en  <= 1'b1;
      home_mesh_out_en <= 1'b1;
      home_axi_en      <= 1'b1;
      home_apb_en      <= 1'b1;
    end
  end

  // Unit sides of the gated handshakes
  wire ing_req_in_crd;
  wire ing_snp_in_crd;
  wire ing_rsp_in_crd;
  wire ing_dat_in_crd;
  wire egr_snp_out_valid;
  wire egr_rsp_out_valid;
  wire egr_dat_out_valid;
  wire mem_axi_awvalid;
  wire mem_axi_wvalid;
  wire mem_axi_bready;
  wire mem_axi_arvalid;
  wire mem_axi_rready;
  wire regs_apb_pready;
  assign req_in_crd = ing_req_in_crd & home_mesh_in_en;
  assign snp_in_crd = ing_snp_in_crd & home_mesh_in_en;
  assign rsp_in_crd = ing_rsp_in_crd & home_mesh_in_en;
  assign dat_in_crd = ing_dat_in_crd & home_mesh_in_en;
  assign snp_out_valid = egr_snp_out_valid & home_mesh_out_en;
  assign rsp_out_valid = egr_rsp_out_valid & home_mesh_out_en;
  assign dat_out_valid = egr_dat_out_valid & home_mesh_out_en;
  assign axi_awvalid = mem_axi_awvalid & home_axi_en;
  assign axi_wvalid = mem_axi_wvalid & home_axi_en;
  assign axi_bready = mem_axi_bready & home_axi_en;
  assign axi_arvalid = mem_axi_arvalid & home_axi_en;
  assign axi_rready = mem_axi_rready & home_axi_en;
  assign apb_pready = regs_apb_pready & home_apb_en;

  // Units
  // Unit-internal links
  wire [VH_CHUNK_W-1:0] amo_cmp_rd_data;
  wire amo_cmp_rd_poison;
  wire amo_cmp_rd_rvalid;
  wire amo_dbuf_rd_beat;
  wire [VH_TRK_W-1:0] amo_dbuf_rd_trk;
  wire amo_dbuf_rd_valid;
  wire amo_dbuf_wr_beat;
  wire [VH_BEAT_W-1:0] amo_dbuf_wr_data;
  wire [VH_PSN_W-1:0] amo_dbuf_wr_poison;
  wire [VH_TRK_W-1:0] amo_dbuf_wr_trk;
  wire amo_dbuf_wr_valid;
  wire [VH_TRK_W-1:0] cmp_amo_rd_trk;
  wire cmp_amo_rd_valid;
  wire cmp_dbuf_rd_beat;
  wire [VH_TRK_W-1:0] cmp_dbuf_rd_trk;
  wire cmp_dbuf_rd_valid;
  wire [2*VH_CHUNK_W-1:0] dbuf_amo_opnd_data;
  wire [2-1:0] dbuf_amo_opnd_poison;
  wire dbuf_amo_rd_ready;
  wire dbuf_amo_rd_rvalid;
  wire dbuf_amo_wr_ready;
  wire dbuf_cmp_rd_ready;
  wire dbuf_cmp_rd_rvalid;
  wire lld_cmp_unbook_valid;
  wire lld_mem_rd_beat;
  wire [VH_WQ_SLOT_W-1:0] lld_mem_rd_slot;
  wire lld_mem_rd_valid;
  wire [VH_BEAT_W-1:0] mem_lld_rd_data;
  wire [VH_PSN_W-1:0] mem_lld_rd_poison;
  wire mem_lld_rd_ready;
  wire mem_lld_rd_rvalid;

  vh_ing u_ing (
      .clk(clk),
      .rst_n(home_rst_n),
      .strap_node_id(strap_node_id),
      .strap_slice_idx(strap_slice_idx),
      .req_in_valid(req_in_valid),
      .req_in_flit(req_in_flit),
      .req_in_crd(ing_req_in_crd),
      .snp_in_valid(snp_in_valid),
      .snp_in_flit(snp_in_flit),
      .snp_in_crd(ing_snp_in_crd),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit(rsp_in_flit),
      .rsp_in_crd(ing_rsp_in_crd),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit(dat_in_flit),
      .dat_in_crd(ing_dat_in_crd),
      .dir_init_done(dir_init_done),
      .fence_nodes(fence_nodes),
      .arb_ing_req_ready(arb_ing_req_ready),
      .cmp_ing_err_ready(cmp_ing_err_ready),
      .ing_req_valid(ing_req_valid),
      .ing_req_flit(ing_req_flit),
      .ing_arb_hold_add_valid(ing_arb_hold_add_valid),
      .ing_arb_hold_add_requester(ing_arb_hold_add_requester),
      .ing_arb_hold_add_qos(ing_arb_hold_add_qos),
      .ing_arb_hold_drop_valid(ing_arb_hold_drop_valid),
      .ing_arb_hold_drop_requester(ing_arb_hold_drop_requester),
      .ing_arb_hold_drop_qos(ing_arb_hold_drop_qos),
      .ing_err_valid(ing_err_valid),
      .ing_err_opc(ing_err_opc),
      .ing_err_src(ing_err_src),
      .ing_err_txnid(ing_err_txnid),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .ing_dat_valid(ing_dat_valid),
      .ing_dat_flit(ing_dat_flit),
      .ing_dat_hint_valid(ing_dat_hint_valid),
      .ing_dat_hint_trk(ing_dat_hint_trk),
      .ing_ev_valid(ing_ev_valid),
      .ing_ev_class(ing_ev_class),
      .ing_ev_addr(ing_ev_addr),
      .ing_ev_node(ing_ev_node),
      .ing_ev_info(ing_ev_info),
      .ing_ev_cnt(ing_ev_cnt)
  );

  vh_egr u_egr (
      .clk(clk),
      .rst_n(home_rst_n),
      .crd_rst_n(rst_n),
      .snp_egr_valid(snp_egr_valid),
      .snp_egr_flit(snp_egr_flit),
      .egr_snp_ready(egr_snp_ready),
      .cmp_egr_rsp_valid(cmp_egr_rsp_valid),
      .cmp_egr_rsp_flit(cmp_egr_rsp_flit),
      .egr_cmp_rsp_ready(egr_cmp_rsp_ready),
      .cmp_egr_dat_valid(cmp_egr_dat_valid),
      .cmp_egr_dat_flit(cmp_egr_dat_flit),
      .egr_cmp_dat_ready(egr_cmp_dat_ready),
      .snp_out_valid(egr_snp_out_valid),
      .snp_out_flit(snp_out_flit),
      .snp_out_crd(snp_out_crd),
      .rsp_out_valid(egr_rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_crd(rsp_out_crd),
      .dat_out_valid(egr_dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_crd(dat_out_crd),
      .egr_perf_dat(egr_perf_dat)
  );

  vh_arb u_arb (
      .clk(clk),
      .rst_n(home_rst_n),
      .ing_req_valid(ing_req_valid),
      .ing_req_flit(ing_req_flit),
      .arb_ing_req_ready(arb_ing_req_ready),
      .ing_arb_hold_add_valid(ing_arb_hold_add_valid),
      .ing_arb_hold_add_requester(ing_arb_hold_add_requester),
      .ing_arb_hold_add_qos(ing_arb_hold_add_qos),
      .ing_arb_hold_drop_valid(ing_arb_hold_drop_valid),
      .ing_arb_hold_drop_requester(ing_arb_hold_drop_requester),
      .ing_arb_hold_drop_qos(ing_arb_hold_drop_qos),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx),
      .cfg_pf_thresh(cfg_pf_thresh),
      .cfg_qos_share(cfg_qos_share),
      .cfg_grant_reclaim(cfg_grant_reclaim),
      .cfg_qos_aging(cfg_qos_aging),
      .rsp_out_valid(egr_rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .cmp_arb_rsp_ready(cmp_arb_rsp_ready),
      .dir_init_done(dir_init_done),
      .arb_trk_alloc_valid(arb_trk_alloc_valid),
      .arb_trk_alloc_idx(arb_trk_alloc_idx),
      .arb_trk_alloc_flit(arb_trk_alloc_flit),
      .arb_cmp_rsp_valid(arb_cmp_rsp_valid),
      .arb_cmp_rsp_opc(arb_cmp_rsp_opc),
      .arb_cmp_rsp_tgt(arb_cmp_rsp_tgt),
      .arb_cmp_rsp_txnid(arb_cmp_rsp_txnid),
      .arb_cmp_rsp_qos(arb_cmp_rsp_qos),
      .arb_ev_valid(arb_ev_valid),
      .arb_ev_class(arb_ev_class),
      .arb_ev_addr(arb_ev_addr),
      .arb_ev_node(arb_ev_node),
      .arb_ev_info(arb_ev_info),
      .arb_ev_cnt(arb_ev_cnt),
      .arb_perf_accept(arb_perf_accept),
      .arb_perf_retry(arb_perf_retry),
      .arb_perf_decline(arb_perf_decline)
  );

  vh_trk #(
      .SET_W(SET_W)
  ) u_trk (
      .clk(clk),
      .rst_n(home_rst_n),
      .strap_slice_idx(strap_slice_idx),
      .fence_nodes(fence_nodes),
      .snp_owner_ev_trk(snp_owner_ev_trk),
      .trk_owner_ev_line(trk_owner_ev_line),
      .arb_trk_alloc_valid(arb_trk_alloc_valid),
      .arb_trk_alloc_idx(arb_trk_alloc_idx),
      .arb_trk_alloc_flit(arb_trk_alloc_flit),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx),
      .trk_mem_free_valid(trk_mem_free_valid),
      .trk_mem_free_idx(trk_mem_free_idx),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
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
      .snp_trk_done_unanswered(snp_trk_done_unanswered),
      .snp_trk_owed(snp_trk_owed),
      .snp_trk_unsent(snp_trk_unsent),
      .ing_dat_hint_valid(ing_dat_hint_valid),
      .ing_dat_hint_trk(ing_dat_hint_trk),
      .dbuf_trk_owed(dbuf_trk_owed),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .dbuf_trk_done_inval(dbuf_trk_done_inval),
      .dbuf_trk_done_pdirty(dbuf_trk_done_pdirty),
      .dbuf_trk_done_poison(dbuf_trk_done_poison),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_trk_rd_done_refetch(lld_trk_rd_done_refetch),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
      .mem_trk_rd_done_poison(mem_trk_rd_done_poison),
      .mem_trk_rd_taken_valid(mem_trk_rd_taken_valid),
      .mem_trk_rd_taken_trk(mem_trk_rd_taken_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_trk_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_trk_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .amo_trk_done_poison(amo_trk_done_poison),
      .amo_trk_done_wrote(amo_trk_done_wrote),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_trk_rsp_sent_valid(cmp_trk_rsp_sent_valid),
      .cmp_trk_rsp_sent_trk(cmp_trk_rsp_sent_trk),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .sf_p0_req_valid(sf_p0_req_valid),
      .sf_p0_req_kind(sf_p0_req_kind),
      .sf_p0_req_bi(sf_p0_req_bi),
      .sf_p0_req_sla(sf_p0_req_sla),
      .sf_bi_freed(sf_bi_freed),
      .ras_p0_req_valid(ras_p0_req_valid),
      .ras_p0_req_set(ras_p0_req_set),
      .mem_p0_req_valid(mem_p0_req_valid),
      .mem_p0_req_slot(mem_p0_req_slot),
      .mem_p0_req_sla(mem_p0_req_sla),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .trk_ras_p0_gnt(trk_ras_p0_gnt),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .snp_wbpend_nz(snp_wbpend_nz),
      .cfg_tick_div(cfg_tick_div),
      .cfg_timeout(cfg_timeout),
      .dir_init_done(dir_init_done),
      .trk_tick(trk_tick),
      .trk_dbuf_tmo_valid(trk_dbuf_tmo_valid),
      .trk_dbuf_tmo_trk(trk_dbuf_tmo_trk),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla(dir_p1_sla),
      .dir_p1_src(dir_p1_src),
      .dir_p1_set_sf_tag_a(dir_p1_set_sf_tag_a),
      .dir_p1_set_sf_tag_b(dir_p1_set_sf_tag_b),
      .dir_p1_set_sf_state(dir_p1_set_sf_state),
      .dir_p1_set_sf_fwd(dir_p1_set_sf_fwd),
      .dir_p1_set_llt(dir_p1_set_llt),
      .dir_p1_set_excl(dir_p1_set_excl),
      .dir_p2_pin_sf(dir_p2_pin_sf),
      .dir_p2_pin_llt(dir_p2_pin_llt),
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
      .trk_ev_valid(trk_ev_valid),
      .trk_ev_class(trk_ev_class),
      .trk_ev_addr(trk_ev_addr),
      .trk_ev_node(trk_ev_node),
      .trk_ev_info(trk_ev_info),
      .trk_ev_cnt(trk_ev_cnt),
      .trk_perf_llc_hit(trk_perf_llc_hit),
      .trk_perf_llc_miss(trk_perf_llc_miss),
      .trk_perf_busy(trk_perf_busy)
  );

  vh_sf #(
      .SET_W(SET_W)
  ) u_sf (
      .clk(clk),
      .rst_n(home_rst_n),
      .strap_slice_idx(strap_slice_idx),
      .trk_tick(trk_tick),
      .cfg_bi_timeout(cfg_bi_timeout),
      .fence_nodes(fence_nodes),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla(dir_p1_sla),
      .dir_p1_set_tag_a(dir_p1_set_sf_tag_a),
      .dir_p1_set_tag_b(dir_p1_set_sf_tag_b),
      .dir_p1_set_state(dir_p1_set_sf_state),
      .dir_p1_set_fwd(dir_p1_set_sf_fwd),
      .dir_p2_pin_sf(dir_p2_pin_sf),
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
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_kind(dir_p4_kind),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_bi(dir_p4_bi),
      .dir_p4_sf_op(dir_p4_sf_op),
      .dir_p4_sf_state(dir_p4_sf_state),
      .dir_p4_sf_owner(dir_p4_sf_owner),
      .dir_p4_sf_sharers(dir_p4_sf_sharers),
      .dir_p4_sf_unconfirmed(dir_p4_sf_unconfirmed),
      .sf_p4_re_tag(sf_p4_re_tag),
      .llt_p4_re_dirty(llt_p4_re_dirty),
      .sf_snp_job_valid(sf_snp_job_valid),
      .sf_snp_job_bi(sf_snp_job_bi),
      .sf_snp_job_gen(sf_snp_job_gen),
      .sf_snp_job_line(sf_snp_job_line),
      .sf_snp_job_vec(sf_snp_job_vec),
      .sf_snp_job_owner_valid(sf_snp_job_owner_valid),
      .sf_snp_job_owner(sf_snp_job_owner),
      .snp_sf_job_ready(snp_sf_job_ready),
      .sf_snp_abort_valid(sf_snp_abort_valid),
      .sf_snp_abort_bi(sf_snp_abort_bi),
      .snp_sf_done_valid(snp_sf_done_valid),
      .snp_sf_done_bi(snp_sf_done_bi),
      .snp_sf_done_dhome(snp_sf_done_dhome),
      .snp_sf_done_pdirty(snp_sf_done_pdirty),
      .snp_sf_done_unanswered(snp_sf_done_unanswered),
      .snp_sf_done_owed(snp_sf_done_owed),
      .snp_sf_late_valid(snp_sf_late_valid),
      .snp_sf_late_bi(snp_sf_late_bi),
      .snp_sf_late_gen(snp_sf_late_gen),
      .snp_sf_late_core(snp_sf_late_core),
      .snp_sf_late_dhome(snp_sf_late_dhome),
      .snp_sf_late_owed(snp_sf_late_owed),
      .ing_rsp_resp(ing_rsp_flit[VH_RSP_RESP_LSB+:3]),
      .ing_rsp_wbpend(ing_rsp_flit[VH_RSP_WBPEND_BIT]),
      .sf_snp_owed_open(sf_snp_owed_open),
      .sf_snp_owed_gen(sf_snp_owed_gen),
      .sf_snp_owed_core(sf_snp_owed_core),
      .dbuf_sf_owed_use(dbuf_sf_owed_use),
      .dbuf_sf_owed_core(dbuf_sf_owed_core),
      .sf_fence_owed(sf_fence_owed),
      .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
      .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
      .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
      .sf_dbuf_arm_node(sf_dbuf_arm_node),
      .sf_dbuf_close_valid(sf_dbuf_close_valid),
      .sf_dbuf_close_bi(sf_dbuf_close_bi),
      .dbuf_sf_done_valid(dbuf_sf_done_valid),
      .dbuf_sf_done_bi(dbuf_sf_done_bi),
      .dbuf_sf_done_pdirty(dbuf_sf_done_pdirty),
      .dbuf_sf_done_closed(dbuf_sf_done_closed),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .sf_p0_req_valid(sf_p0_req_valid),
      .sf_p0_req_kind(sf_p0_req_kind),
      .sf_p0_req_bi(sf_p0_req_bi),
      .sf_p0_req_sla(sf_p0_req_sla),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .sf_bi_freed(sf_bi_freed),
      .sf_ev_valid(sf_ev_valid),
      .sf_ev_class(sf_ev_class),
      .sf_ev_addr(sf_ev_addr),
      .sf_ev_node(sf_ev_node),
      .sf_ev_info(sf_ev_info),
      .sf_ev_cnt(sf_ev_cnt),
      .sf_perf_evict(sf_perf_evict),
      .snp_owner_ev_bi(snp_owner_ev_bi),
      .sf_owner_ev_line(sf_owner_ev_line)
  );

  vh_llt #(
      .SET_W(SET_W)
  ) u_llt (
      .clk(clk),
      .rst_n(home_rst_n),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla({dir_p1_sla[VH_SLA_W-1:SET_W], dir_p1_set_llt}),
      .dir_p2_pin_llt(dir_p2_pin_llt),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_way(llt_p3_way),
      .llt_p3_dirty(llt_p3_dirty),
      .llt_p3_alloc_ok(llt_p3_alloc_ok),
      .llt_p3_victim_valid(llt_p3_victim_valid),
      .llt_p3_victim_dirty(llt_p3_victim_dirty),
      .llt_p3_victim_sla(llt_p3_victim_sla),
      .llt_p3_replay(llt_p3_replay),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_kind(dir_p4_kind),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_llt_op(dir_p4_llt_op),
      .dir_p4_llt_dirty(dir_p4_llt_dirty),
      .sf_p4_re_tag(sf_p4_re_tag),
      .llt_p4_re_dirty(llt_p4_re_dirty),
      .ras_llt_scrub_drop(ras_llt_scrub_drop),
      .llt_lld_scrub_valid(llt_lld_scrub_valid),
      .llt_lld_scrub_set(llt_lld_scrub_set),
      .llt_lld_scrub_ways(llt_lld_scrub_ways),
      .llt_lld_scrub_dirty(llt_lld_scrub_dirty),
      .llt_ev_valid(llt_ev_valid),
      .llt_ev_class(llt_ev_class),
      .llt_ev_addr(llt_ev_addr),
      .llt_ev_node(llt_ev_node),
      .llt_ev_info(llt_ev_info),
      .llt_ev_cnt(llt_ev_cnt)
  );

  vh_snp u_snp (
      .clk(clk),
      .rst_n(home_rst_n),
      .strap_node_id(strap_node_id),
      .fence_nodes(fence_nodes),
      .dir_p4_snp_valid(dir_p4_snp_valid),
      .dir_p4_snp_htid(dir_p4_snp_htid),
      .dir_p4_snp_opc(dir_p4_snp_opc),
      .dir_p4_snp_line(dir_p4_snp_line),
      .dir_p4_snp_vec(dir_p4_snp_vec),
      .dir_p4_snp_fwd_node(dir_p4_snp_fwd_node),
      .dir_p4_snp_fwd_txnid(dir_p4_snp_fwd_txnid),
      .dir_p4_snp_owner_valid(dir_p4_snp_owner_valid),
      .dir_p4_snp_owner(dir_p4_snp_owner),
      .sf_snp_job_valid(sf_snp_job_valid),
      .sf_snp_job_bi(sf_snp_job_bi),
      .sf_snp_job_gen(sf_snp_job_gen),
      .sf_snp_job_line(sf_snp_job_line),
      .sf_snp_job_vec(sf_snp_job_vec),
      .sf_snp_job_owner_valid(sf_snp_job_owner_valid),
      .sf_snp_job_owner(sf_snp_job_owner),
      .snp_sf_job_ready(snp_sf_job_ready),
      .sf_snp_abort_valid(sf_snp_abort_valid),
      .sf_snp_abort_bi(sf_snp_abort_bi),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .trk_snp_abort_valid(trk_snp_abort_valid),
      .trk_snp_abort_trk(trk_snp_abort_trk),
      .dir_p4_wbpend_dec_valid(dir_p4_wbpend_dec_valid),
      .dir_p4_wbpend_dec_node(dir_p4_wbpend_dec_node),
      .snp_egr_valid(snp_egr_valid),
      .snp_egr_flit(snp_egr_flit),
      .egr_snp_ready(egr_snp_ready),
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
      .snp_trk_done_unanswered(snp_trk_done_unanswered),
      .snp_trk_owed(snp_trk_owed),
      .snp_fence_owed(snp_fence_owed),
      .snp_trk_unsent(snp_trk_unsent),
      .snp_sf_done_valid(snp_sf_done_valid),
      .snp_sf_done_bi(snp_sf_done_bi),
      .snp_sf_done_dhome(snp_sf_done_dhome),
      .snp_sf_done_pdirty(snp_sf_done_pdirty),
      .snp_sf_done_unanswered(snp_sf_done_unanswered),
      .snp_sf_done_owed(snp_sf_done_owed),
      .snp_sf_late_valid(snp_sf_late_valid),
      .snp_sf_late_bi(snp_sf_late_bi),
      .snp_sf_late_gen(snp_sf_late_gen),
      .snp_sf_late_core(snp_sf_late_core),
      .snp_sf_late_dhome(snp_sf_late_dhome),
      .snp_sf_late_owed(snp_sf_late_owed),
      .sf_snp_owed_open(sf_snp_owed_open),
      .sf_snp_owed_gen(sf_snp_owed_gen),
      .sf_snp_owed_core(sf_snp_owed_core),
      .snp_wbpend_nz(snp_wbpend_nz),
      .snp_ev_valid(snp_ev_valid),
      .snp_ev_class(snp_ev_class),
      .snp_ev_addr(snp_ev_addr),
      .snp_ev_node(snp_ev_node),
      .snp_ev_info(snp_ev_info),
      .snp_ev_cnt(snp_ev_cnt),
      .snp_owner_ev_trk(snp_owner_ev_trk),
      .snp_owner_ev_bi(snp_owner_ev_bi),
      .trk_owner_ev_line(trk_owner_ev_line),
      .sf_owner_ev_line(sf_owner_ev_line),
      .snp_perf_sent(snp_perf_sent)
  );

  vh_excl u_excl (
      .clk(clk),
      .rst_n(home_rst_n),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_sla({dir_p1_sla[VH_SLA_W-1:SET_W], dir_p1_set_excl}),
      .dir_p1_src(dir_p1_src),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_excl_set_valid(dir_p4_excl_set_valid),
      .dir_p4_excl_set_rq(dir_p4_excl_set_rq),
      .dir_p4_excl_clr_valid(dir_p4_excl_clr_valid),
      .excl_p3_ok(excl_p3_ok)
  );

  vh_lld #(
      .SET_W(SET_W)
  ) u_lld (
      .clk(clk),
      .rst_n(home_rst_n),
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
      .dir_p4_wq_valid(dir_p4_wq_valid),
      .dir_p4_wq_line(dir_p4_wq_line),
      .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
      .dir_p4_wq_set(dir_p4_wq_set),
      .dir_p4_wq_way(dir_p4_wq_way),
      .dir_p4_wq_buf(dir_p4_wq_buf),
      .dir_p4_wq_notify(dir_p4_wq_notify),
      .dir_p4_wq_trk(dir_p4_wq_trk),
      .mem_wq_slot_next(mem_wq_slot_next),
      .llt_lld_scrub_valid(llt_lld_scrub_valid),
      .llt_lld_scrub_set(llt_lld_scrub_set),
      .llt_lld_scrub_ways(llt_lld_scrub_ways),
      .llt_lld_scrub_dirty(llt_lld_scrub_dirty),
      .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_lld_rd_rvalid(dbuf_lld_rd_rvalid),
      .cmp_lld_book_ready(cmp_lld_book_ready),
      .dbuf_lld_hold(dbuf_lld_hold),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_rvalid(mem_lld_rd_rvalid),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .lld_p3_busy(lld_p3_busy),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .lld_cmp_book_valid(lld_cmp_book_valid),
      .lld_cmp_unbook_valid(lld_cmp_unbook_valid),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_trk_rd_done_refetch(lld_trk_rd_done_refetch),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .lld_dbuf_rd_valid(lld_dbuf_rd_valid),
      .lld_dbuf_rd_buf(lld_dbuf_rd_buf),
      .lld_dbuf_rd_beat(lld_dbuf_rd_beat),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .lld_ev_valid(lld_ev_valid),
      .lld_ev_class(lld_ev_class),
      .lld_ev_addr(lld_ev_addr),
      .lld_ev_node(lld_ev_node),
      .lld_ev_info(lld_ev_info),
      .lld_ev_cnt(lld_ev_cnt),
      .lld_ras_scrub_done(lld_ras_scrub_done),
      .lld_ras_scrub_drop(lld_ras_scrub_drop)
  );

  vh_mem #(
      .SET_W(SET_W)
  ) u_mem (
      .clk(clk),
      .rst_n(home_rst_n),
      .strap_slice_idx(strap_slice_idx),
      .dir_init_done(dir_init_done),
      .dir_p1_sla(dir_p1_sla),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(mem_axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wuser(axi_wuser),
      .axi_wvalid(mem_axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(mem_axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(mem_axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_ruser(axi_ruser),
      .axi_rvalid(axi_rvalid),
      .axi_rready(mem_axi_rready),
      .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
      .dir_p4_mem_rd_line(dir_p4_mem_rd_line),
      .dir_p4_mem_rd_trk(dir_p4_mem_rd_trk),
      .dir_p4_mem_rd_dst(dir_p4_mem_rd_dst),
      .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
      .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
      .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
      .dir_p4_wq_valid(dir_p4_wq_valid),
      .dir_p4_wq_line(dir_p4_wq_line),
      .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
      .dir_p4_wq_set(dir_p4_wq_set),
      .dir_p4_wq_way(dir_p4_wq_way),
      .dir_p4_wq_buf(dir_p4_wq_buf),
      .dir_p4_wq_notify(dir_p4_wq_notify),
      .dir_p4_wq_trk(dir_p4_wq_trk),
      .trk_free_valid(trk_mem_free_valid),
      .trk_free_idx(trk_mem_free_idx),
      .dir_p4_restore_drop_valid(dir_p4_restore_drop_valid),
      .dir_p4_restore_drop_slot(dir_p4_restore_drop_slot),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_mem_rd_rvalid(dbuf_mem_rd_rvalid),
      .dbuf_mem_rtn_ready(dbuf_mem_rtn_ready),
      .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_rvalid(mem_lld_rd_rvalid),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .mem_p3_wq_full(mem_p3_wq_full),
      .mem_p3_wq_match(mem_p3_wq_match),
      .mem_wq_slot_next(mem_wq_slot_next),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_last),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .mem_rtn_served(mem_rtn_served),
      .mem_rtn_rid(mem_rtn_rid),
      .mem_rtn_rresp(mem_rtn_rresp),
      .mem_rtn_line(mem_rtn_line),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
      .mem_trk_rd_done_poison(mem_trk_rd_done_poison),
      .mem_trk_rd_taken_valid(mem_trk_rd_taken_valid),
      .mem_trk_rd_taken_trk(mem_trk_rd_taken_trk),
      .mem_cmp_rtn_valid(mem_cmp_rtn_valid),
      .mem_cmp_rtn_trk(mem_cmp_rtn_trk),
      .mem_trk_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_trk_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .mem_p0_req_valid(mem_p0_req_valid),
      .mem_p0_req_slot(mem_p0_req_slot),
      .mem_p0_req_sla(mem_p0_req_sla),
      .mem_ev_valid(mem_ev_valid),
      .mem_ev_class(mem_ev_class),
      .mem_ev_addr(mem_ev_addr),
      .mem_ev_node(mem_ev_node),
      .mem_ev_info(mem_ev_info),
      .mem_ev_cnt(mem_ev_cnt),
      .mem_perf_rd(mem_perf_rd),
      .mem_perf_wr(mem_perf_wr)
  );

  vh_dbuf u_dbuf (
      .clk(clk),
      .rst_n(home_rst_n),
      .ing_dat_valid(ing_dat_valid),
      .ing_dat_flit(ing_dat_flit),
      .trk_dbuf_arm_valid(trk_dbuf_arm_valid),
      .trk_dbuf_arm_trk(trk_dbuf_arm_trk),
      .trk_dbuf_arm_gen(trk_dbuf_arm_gen),
      .trk_dbuf_arm_kind(trk_dbuf_arm_kind),
      .trk_dbuf_arm_node(trk_dbuf_arm_node),
      .trk_dbuf_clr_valid(trk_dbuf_clr_valid),
      .trk_dbuf_clr_trk(trk_dbuf_clr_trk),
      .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
      .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
      .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
      .sf_dbuf_arm_node(sf_dbuf_arm_node),
      .trk_dbuf_close_valid(trk_dbuf_close_valid),
      .trk_dbuf_close_trk(trk_dbuf_close_trk),
      .trk_dbuf_tmo_valid(trk_dbuf_tmo_valid),
      .trk_dbuf_tmo_trk(trk_dbuf_tmo_trk),
      .sf_dbuf_close_valid(sf_dbuf_close_valid),
      .sf_dbuf_close_bi(sf_dbuf_close_bi),
      .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
      .dir_p4_mem_rd_trk(dir_p4_mem_rd_trk),
      .dir_p4_mem_rd_dst(dir_p4_mem_rd_dst),
      .dir_p4_poison_valid(dir_p4_poison_valid),
      .dir_p4_poison_trk(dir_p4_poison_trk),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_last),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .mem_rtn_served(mem_rtn_served),
      .mem_rtn_rid(mem_rtn_rid),
      .mem_rtn_rresp(mem_rtn_rresp),
      .mem_rtn_line(mem_rtn_line),
      .lld_dbuf_rd_valid(lld_dbuf_rd_valid),
      .lld_dbuf_rd_buf(lld_dbuf_rd_buf),
      .lld_dbuf_rd_beat(lld_dbuf_rd_beat),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .amo_dbuf_rd_trk(amo_dbuf_rd_trk),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_poison(amo_dbuf_wr_poison),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .dbuf_trk_done_inval(dbuf_trk_done_inval),
      .dbuf_trk_done_pdirty(dbuf_trk_done_pdirty),
      .dbuf_trk_done_poison(dbuf_trk_done_poison),
      .dbuf_sf_done_valid(dbuf_sf_done_valid),
      .dbuf_sf_done_bi(dbuf_sf_done_bi),
      .dbuf_sf_done_pdirty(dbuf_sf_done_pdirty),
      .dbuf_sf_done_closed(dbuf_sf_done_closed),
      .dbuf_mem_rtn_ready(dbuf_mem_rtn_ready),
      .dbuf_lld_hold(dbuf_lld_hold),
      .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_lld_rd_rvalid(dbuf_lld_rd_rvalid),
      .dbuf_mem_rd_rvalid(dbuf_mem_rd_rvalid),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid),
      .dbuf_amo_opnd_data(dbuf_amo_opnd_data),
      .dbuf_amo_opnd_poison(dbuf_amo_opnd_poison),
      .dbuf_ev_valid(dbuf_ev_valid),
      .dbuf_ev_class(dbuf_ev_class),
      .dbuf_ev_addr(dbuf_ev_addr),
      .dbuf_ev_node(dbuf_ev_node),
      .dbuf_ev_info(dbuf_ev_info),
      .dbuf_ev_cnt(dbuf_ev_cnt),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .fence_nodes(fence_nodes),
      .fence_new_valid(fence_new_valid),
      .fence_new_node(fence_new_node),
      .dbuf_trk_owed(dbuf_trk_owed),
      .dbuf_sf_owed_use(dbuf_sf_owed_use),
      .dbuf_sf_owed_core(dbuf_sf_owed_core),
      .dbuf_fence_owed(dbuf_fence_owed)
  );

  vh_cmp u_cmp (
      .clk(clk),
      .rst_n(home_rst_n),
      .strap_node_id(strap_node_id),
      .ing_err_valid(ing_err_valid),
      .ing_err_opc(ing_err_opc),
      .ing_err_src(ing_err_src),
      .ing_err_txnid(ing_err_txnid),
      .arb_cmp_rsp_valid(arb_cmp_rsp_valid),
      .arb_cmp_rsp_opc(arb_cmp_rsp_opc),
      .arb_cmp_rsp_tgt(arb_cmp_rsp_tgt),
      .arb_cmp_rsp_txnid(arb_cmp_rsp_txnid),
      .arb_cmp_rsp_qos(arb_cmp_rsp_qos),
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
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .lld_cmp_book_valid(lld_cmp_book_valid),
      .lld_cmp_unbook_valid(lld_cmp_unbook_valid),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_last),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .mem_cmp_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_cmp_rtn_valid(mem_cmp_rtn_valid),
      .mem_cmp_rtn_trk(mem_cmp_rtn_trk),
      .mem_cmp_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .egr_cmp_rsp_ready(egr_cmp_rsp_ready),
      .egr_cmp_dat_ready(egr_cmp_dat_ready),
      .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .amo_cmp_rd_rvalid(amo_cmp_rd_rvalid),
      .amo_cmp_rd_data(amo_cmp_rd_data),
      .amo_cmp_rd_poison(amo_cmp_rd_poison),
      .cmp_egr_rsp_valid(cmp_egr_rsp_valid),
      .cmp_egr_rsp_flit(cmp_egr_rsp_flit),
      .cmp_egr_dat_valid(cmp_egr_dat_valid),
      .cmp_egr_dat_flit(cmp_egr_dat_flit),
      .cmp_ing_err_ready(cmp_ing_err_ready),
      .cmp_arb_rsp_ready(cmp_arb_rsp_ready),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .cmp_lld_book_ready(cmp_lld_book_ready),
      .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_trk_rsp_sent_valid(cmp_trk_rsp_sent_valid),
      .cmp_trk_rsp_sent_trk(cmp_trk_rsp_sent_trk),
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .cmp_amo_rd_valid(cmp_amo_rd_valid),
      .cmp_amo_rd_trk(cmp_amo_rd_trk)
  );

  vh_amo u_amo (
      .clk(clk),
      .rst_n(home_rst_n),
      .trk_amo_valid(trk_amo_valid),
      .trk_amo_trk(trk_amo_trk),
      .trk_amo_opc(trk_amo_opc),
      .trk_amo_size(trk_amo_size),
      .trk_amo_offset(trk_amo_offset),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .amo_trk_done_poison(amo_trk_done_poison),
      .amo_trk_done_wrote(amo_trk_done_wrote),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .amo_dbuf_rd_trk(amo_dbuf_rd_trk),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_amo_opnd_data(dbuf_amo_opnd_data),
      .dbuf_amo_opnd_poison(dbuf_amo_opnd_poison),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_poison(amo_dbuf_wr_poison),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .cmp_amo_rd_valid(cmp_amo_rd_valid),
      .cmp_amo_rd_trk(cmp_amo_rd_trk),
      .amo_cmp_rd_rvalid(amo_cmp_rd_rvalid),
      .amo_cmp_rd_data(amo_cmp_rd_data),
      .amo_cmp_rd_poison(amo_cmp_rd_poison)
  );

  vh_fence u_fence (
      .clk(clk),
      .rst_n(home_rst_n),
      .cfg_fence_limit(cfg_fence_limit),
      .snp_fence_owed(snp_fence_owed),
      .sf_fence_owed(sf_fence_owed),
      .dbuf_fence_owed(dbuf_fence_owed),
      .fence_nodes(fence_nodes),
      .fence_new_valid(fence_new_valid),
      .fence_new_node(fence_new_node),
      .fence_ev_valid(fence_ev_valid),
      .fence_ev_class(fence_ev_class),
      .fence_ev_addr(fence_ev_addr),
      .fence_ev_node(fence_ev_node),
      .fence_ev_info(fence_ev_info),
      .fence_ev_cnt(fence_ev_cnt)
  );

  vh_ras #(
      .SET_W(SET_W)
  ) u_ras (
      .clk(clk),
      .rst_n(home_rst_n),
      .ing_ev_valid(ing_ev_valid),
      .ing_ev_class(ing_ev_class),
      .ing_ev_addr(ing_ev_addr),
      .ing_ev_node(ing_ev_node),
      .ing_ev_info(ing_ev_info),
      .ing_ev_cnt(ing_ev_cnt),
      .arb_ev_valid(arb_ev_valid),
      .arb_ev_class(arb_ev_class),
      .arb_ev_addr(arb_ev_addr),
      .arb_ev_node(arb_ev_node),
      .arb_ev_info(arb_ev_info),
      .arb_ev_cnt(arb_ev_cnt),
      .trk_ev_valid(trk_ev_valid),
      .trk_ev_class(trk_ev_class),
      .trk_ev_addr(trk_ev_addr),
      .trk_ev_node(trk_ev_node),
      .trk_ev_info(trk_ev_info),
      .trk_ev_cnt(trk_ev_cnt),
      .sf_ev_valid(sf_ev_valid),
      .sf_ev_class(sf_ev_class),
      .sf_ev_addr(sf_ev_addr),
      .sf_ev_node(sf_ev_node),
      .sf_ev_info(sf_ev_info),
      .sf_ev_cnt(sf_ev_cnt),
      .llt_ev_valid(llt_ev_valid),
      .llt_ev_class(llt_ev_class),
      .llt_ev_addr(llt_ev_addr),
      .llt_ev_node(llt_ev_node),
      .llt_ev_info(llt_ev_info),
      .llt_ev_cnt(llt_ev_cnt),
      .snp_ev_valid(snp_ev_valid),
      .snp_ev_class(snp_ev_class),
      .snp_ev_addr(snp_ev_addr),
      .snp_ev_node(snp_ev_node),
      .snp_ev_info(snp_ev_info),
      .snp_ev_cnt(snp_ev_cnt),
      .lld_ev_valid(lld_ev_valid),
      .lld_ev_class(lld_ev_class),
      .lld_ev_addr(lld_ev_addr),
      .lld_ev_node(lld_ev_node),
      .lld_ev_info(lld_ev_info),
      .lld_ev_cnt(lld_ev_cnt),
      .mem_ev_valid(mem_ev_valid),
      .mem_ev_class(mem_ev_class),
      .mem_ev_addr(mem_ev_addr),
      .mem_ev_node(mem_ev_node),
      .mem_ev_info(mem_ev_info),
      .mem_ev_cnt(mem_ev_cnt),
      .dbuf_ev_valid(dbuf_ev_valid),
      .dbuf_ev_class(dbuf_ev_class),
      .dbuf_ev_addr(dbuf_ev_addr),
      .dbuf_ev_node(dbuf_ev_node),
      .dbuf_ev_info(dbuf_ev_info),
      .dbuf_ev_cnt(dbuf_ev_cnt),
      .fence_ev_valid(fence_ev_valid),
      .fence_ev_class(fence_ev_class),
      .fence_ev_addr(fence_ev_addr),
      .fence_ev_node(fence_ev_node),
      .fence_ev_info(fence_ev_info),
      .fence_ev_cnt(fence_ev_cnt),
      .dir_init_done(dir_init_done),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .ras_p0_req_valid(ras_p0_req_valid),
      .ras_p0_req_set(ras_p0_req_set),
      .trk_ras_p0_gnt(trk_ras_p0_gnt),
      .ras_llt_scrub_drop(ras_llt_scrub_drop),
      .lld_ras_scrub_done(lld_ras_scrub_done),
      .lld_ras_scrub_drop(lld_ras_scrub_drop),
      .reg_ras_valid(reg_ras_valid),
      .reg_ras_write(reg_ras_write),
      .reg_ras_addr(reg_ras_addr),
      .reg_ras_wdata(reg_ras_wdata),
      .reg_ras_wstrb(reg_ras_wstrb),
      .ras_reg_rdata(ras_reg_rdata),
      .ras_reg_err(ras_reg_err),
      .irq(irq)
  );

  vh_regs u_regs (
      .clk(clk),
      .rst_n(home_rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(regs_apb_pready),
      .apb_pslverr(apb_pslverr),
      .strap_node_id(strap_node_id),
      .strap_slice_idx(strap_slice_idx),
      .dir_init_done(dir_init_done),
      .fence_nodes(fence_nodes),
      .arb_perf_accept(arb_perf_accept),
      .arb_perf_retry(arb_perf_retry),
      .arb_perf_decline(arb_perf_decline),
      .trk_perf_llc_hit(trk_perf_llc_hit),
      .trk_perf_llc_miss(trk_perf_llc_miss),
      .snp_perf_sent(snp_perf_sent),
      .egr_perf_dat(egr_perf_dat),
      .mem_perf_rd(mem_perf_rd),
      .mem_perf_wr(mem_perf_wr),
      .sf_perf_evict(sf_perf_evict),
      .trk_perf_busy(trk_perf_busy),
      .reg_ras_valid(reg_ras_valid),
      .reg_ras_write(reg_ras_write),
      .reg_ras_addr(reg_ras_addr),
      .reg_ras_wdata(reg_ras_wdata),
      .reg_ras_wstrb(reg_ras_wstrb),
      .ras_reg_rdata(ras_reg_rdata),
      .ras_reg_err(ras_reg_err),
      .cfg_tick_div(cfg_tick_div),
      .cfg_timeout(cfg_timeout),
      .cfg_pf_thresh(cfg_pf_thresh),
      .cfg_qos_share(cfg_qos_share),
      .cfg_grant_reclaim(cfg_grant_reclaim),
      .cfg_qos_aging(cfg_qos_aging),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_bi_timeout(cfg_bi_timeout),
      .cfg_fence_limit(cfg_fence_limit)
  );


endmodule

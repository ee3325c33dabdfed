// Transaction tracker and directory pipeline control.
// Trackers hold accepted requests, serialize them per line through the CAM and wait chains,
// and issue their passes into the directory pipeline. The decision for the op in P3 is
// registered here as the P4 commands to the SF, LLC, snoop engine, data array, memory
// interface and monitors, and as the tracker's next waits.
module vh_trk #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [4:0] strap_slice_idx,

    // allocation
    input  wire        arb_trk_alloc_valid,
    input  wire [ 5:0] arb_trk_alloc_idx,
    input  wire [80:0] arb_trk_alloc_flit,
    output wire        trk_arb_free_valid,
    output wire [ 5:0] trk_arb_free_idx,

    // CompAck
    input wire        ing_rsp_valid,
    input wire [45:0] ing_rsp_flit,

    // lookups in P3
    input wire        sf_p3_hit,
    input wire [ 3:0] sf_p3_way,
    input wire [ 1:0] sf_p3_state,
    input wire [ 4:0] sf_p3_owner,
    input wire [31:0] sf_p3_sharers,
    input wire        sf_p3_alloc_ok,
    input wire        sf_p3_victim_valid,
    input wire        sf_p3_bi_hit,
    input wire        sf_p3_bi_full,
    input wire        sf_p3_replay,
    input wire        llt_p3_hit,
    input wire [ 3:0] llt_p3_way,
    input wire        llt_p3_dirty,
    input wire        llt_p3_alloc_ok,
    input wire        llt_p3_victim_valid,
    input wire        llt_p3_victim_dirty,
    input wire [36:0] llt_p3_victim_sla,
    input wire        llt_p3_replay,
    input wire        excl_p3_ok,
    input wire        mem_p3_wq_full,
    input wire        lld_p3_busy,

    // answers
    input wire        snp_trk_done_valid,
    input wire [ 5:0] snp_trk_done_trk,
    input wire [31:0] snp_trk_done_keep_vec,
    input wire        snp_trk_done_owner_valid,
    input wire [ 4:0] snp_trk_done_owner,
    input wire        snp_trk_done_owner_dirty,
    input wire        snp_trk_done_fwd,
    input wire        snp_trk_done_dhome,
    input wire        snp_trk_done_pdirty,
    input wire [31:0] snp_trk_done_unanswered,
    input wire        dbuf_trk_done_valid,
    input wire [ 5:0] dbuf_trk_done_trk,
    input wire        dbuf_trk_done_inval,
    input wire        dbuf_trk_done_pdirty,
    input wire        dbuf_trk_done_poison,
    input wire        lld_trk_rd_done_valid,
    input wire [ 5:0] lld_trk_rd_done_trk,
    input wire        lld_trk_rd_done_refetch,
    input wire        lld_wr_done_valid,
    input wire [ 6:0] lld_wr_done_buf,
    input wire        mem_trk_rd_done_valid,
    input wire [ 5:0] mem_trk_rd_done_trk,
    input wire        mem_trk_rd_done_poison,
    input wire        mem_trk_wr_done_valid,
    input wire [ 5:0] mem_trk_wr_done_trk,
    input wire        mem_trk_wr_done_err,
    input wire        mem_trk_rd_dirty_valid,
    input wire [ 5:0] mem_trk_rd_dirty_trk,
    input wire        amo_trk_done_valid,
    input wire [ 5:0] amo_trk_done_trk,
    input wire        amo_trk_done_poison,
    input wire        amo_trk_done_wrote,
    input wire        cmp_trk_sent_valid,
    input wire [ 5:0] cmp_trk_sent_trk,
    input wire        cmp_trk_rsp_sent_valid,
    input wire [ 5:0] cmp_trk_rsp_sent_trk,
    input wire        cmp_trk_rsp_ready,
    input wire        cmp_trk_dat_ready,

    // side passes
    input  wire             sf_p0_req_valid,
    input  wire [      2:0] sf_p0_req_kind,
    input  wire [      2:0] sf_p0_req_bi,
    input  wire [     36:0] sf_p0_req_sla,
    input  wire             ras_p0_req_valid,
    input  wire [SET_W-1:0] ras_p0_req_set,
    input  wire             mem_p0_req_valid,
    input  wire [      4:0] mem_p0_req_slot,
    input  wire [     36:0] mem_p0_req_sla,
    output wire             trk_sf_p0_gnt,
    output wire             trk_ras_p0_gnt,
    output wire             trk_mem_p0_gnt,

    input wire [31:0] snp_wbpend_nz,
    input wire [15:0] cfg_tick_div,
    input wire [ 3:0] cfg_timeout,

    output wire dir_init_done,
    output wire trk_tick,

    // P1 and P2
    output wire        dir_p1_valid,
    output wire [ 2:0] dir_p1_kind,
    output wire [36:0] dir_p1_sla,
    output wire [ 6:0] dir_p1_src,
    output wire [15:0] dir_p2_pin_sf,
    output wire [15:0] dir_p2_pin_llt,

    // P4 commands
    output reg             dir_p4_valid,
    output reg [      2:0] dir_p4_kind,
    output reg [     36:0] dir_p4_sla,
    output reg [      2:0] dir_p4_bi,
    output reg [      1:0] dir_p4_sf_op,
    output reg [      1:0] dir_p4_sf_state,
    output reg [      4:0] dir_p4_sf_owner,
    output reg [     31:0] dir_p4_sf_sharers,
    output reg [      1:0] dir_p4_llt_op,
    output reg             dir_p4_llt_dirty,
    output reg             dir_p4_snp_valid,
    output reg [      8:0] dir_p4_snp_htid,
    output reg [      3:0] dir_p4_snp_opc,
    output reg [     41:0] dir_p4_snp_line,
    output reg [     31:0] dir_p4_snp_vec,
    output reg [      6:0] dir_p4_snp_fwd_node,
    output reg [      7:0] dir_p4_snp_fwd_txnid,
    output reg             dir_p4_lld_rd_valid,
    output reg [SET_W-1:0] dir_p4_lld_rd_set,
    output reg [      3:0] dir_p4_lld_rd_way,
    output reg [      5:0] dir_p4_lld_rd_trk,
    output reg [      1:0] dir_p4_lld_rd_dst,
    output reg             dir_p4_lld_rd_dirty,
    output reg             dir_p4_lld_wr_valid,
    output reg [SET_W-1:0] dir_p4_lld_wr_set,
    output reg [      3:0] dir_p4_lld_wr_way,
    output reg [      6:0] dir_p4_lld_wr_buf,
    output reg             dir_p4_lld_wr_wq,
    output reg             dir_p4_wq_valid,
    output reg [     41:0] dir_p4_wq_line,
    output reg             dir_p4_wq_src_llc,
    output reg [SET_W-1:0] dir_p4_wq_set,
    output reg [      3:0] dir_p4_wq_way,
    output reg [      6:0] dir_p4_wq_buf,
    output reg             dir_p4_wq_notify,
    output reg [      5:0] dir_p4_wq_trk,
    output reg             dir_p4_mem_rd_valid,
    output reg [     41:0] dir_p4_mem_rd_line,
    output reg [      5:0] dir_p4_mem_rd_trk,
    output reg [      1:0] dir_p4_mem_rd_dst,
    output reg             dir_p4_excl_set_valid,
    output reg [      5:0] dir_p4_excl_set_rq,
    output reg             dir_p4_excl_clr_valid,
    output reg             dir_p4_wbpend_dec_valid,
    output reg [      4:0] dir_p4_wbpend_dec_node,

    // completions and data path requests
    output wire       trk_cmp_rsp_valid,
    output wire [3:0] trk_cmp_rsp_opc,
    output wire [6:0] trk_cmp_rsp_tgt,
    output wire [7:0] trk_cmp_rsp_txnid,
    output wire [8:0] trk_cmp_rsp_htid,
    output wire [2:0] trk_cmp_rsp_resp,
    output wire [1:0] trk_cmp_rsp_err,
    output wire       trk_cmp_hdr_valid,
    output wire [5:0] trk_cmp_hdr_trk,
    output wire [6:0] trk_cmp_hdr_tgt,
    output wire [7:0] trk_cmp_hdr_txnid,
    output wire [8:0] trk_cmp_hdr_htid,
    output wire [2:0] trk_cmp_hdr_resp,
    output wire [1:0] trk_cmp_hdr_err,
    output wire       trk_cmp_dat_valid,
    output wire [5:0] trk_cmp_dat_trk,
    output wire       trk_cmp_dat_src,
    output wire       trk_cmp_dat_poison,
    output wire       trk_dbuf_arm_valid,
    output wire [5:0] trk_dbuf_arm_trk,
    output wire [1:0] trk_dbuf_arm_gen,
    output wire [1:0] trk_dbuf_arm_kind,
    output wire       trk_dbuf_clr_valid,
    output wire [5:0] trk_dbuf_clr_trk,
    output wire       trk_dbuf_close_valid,
    output wire [5:0] trk_dbuf_close_trk,
    output wire       trk_amo_valid,
    output wire [5:0] trk_amo_trk,
    output wire [4:0] trk_amo_opc,
    output wire [2:0] trk_amo_size,
    output wire [5:0] trk_amo_offset,
    output wire       trk_mem_detach_valid,
    output wire [5:0] trk_mem_detach_trk,
    output wire       trk_snp_abort_valid,
    output wire [5:0] trk_snp_abort_trk,

    // events and counters
    output reg         trk_ev_valid,
    output reg  [ 4:0] trk_ev_class,
    output reg  [47:0] trk_ev_addr,
    output reg  [ 6:0] trk_ev_node,
    output reg  [15:0] trk_ev_info,
    output reg  [31:0] trk_ev_cnt,
    output reg         trk_perf_llc_hit,
    output reg         trk_perf_llc_miss,
    output wire [ 6:0] trk_perf_busy
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Request fields
  wire [4:0] alloc_opc = arb_trk_alloc_flit[VH_REQ_OPC_LSB+:VH_REQ_OPC_W];
  wire [6:0] alloc_src = arb_trk_alloc_flit[VH_REQ_SRC_LSB+:VH_NODE_W];
  wire [7:0] alloc_txnid = arb_trk_alloc_flit[VH_REQ_TXN_LSB+:VH_TXN_W];
  wire [2:0] alloc_size = arb_trk_alloc_flit[VH_REQ_SIZE_LSB+:VH_REQ_SIZE_W];
  wire [47:0] alloc_addr = arb_trk_alloc_flit[VH_REQ_ADDR_LSB+:VH_PA_W];
  wire [36:0] alloc_sla = alloc_addr[47:11];

  // I/O writes and atomics wait for their data first, so only the others bypass
  wire alloc_late = (alloc_opc == VH_REQ_WR_NOSNP_FULL) || (alloc_opc == VH_REQ_WR_NOSNP_PTL) ||
      ((alloc_opc >= VH_REQ_ATOM_ADD) && (alloc_opc <= VH_REQ_ATOM_UMAX));

  wire [63:0] ent_ready;
  wire [63:0] ent_amo_ready;
  wire [63:0] ent_wait_ready;
  wire [63:0] ent_handoff_ready;
  wire [63:0] cam_has_succ;
  wire [5:0] handoff_succ;
  wire handoff_valid;
  wire [63:0] ent_live;
  wire [63:0] ent_owned;
  wire [64*37-1:0] ent_sla_flat;
  wire [64*7-1:0] ent_src_flat;
  wire [63:0] cam_wait;
  wire alloc_match;
  wire alloc_wait;
  wire wake_valid;
  wire [5:0] wake_idx;
  wire leave_valid;
  wire [5:0] leave_idx;
  wire issue_valid;
  wire [5:0] issue_idx;
  wire byp_take;

  vh_trk_cam u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .cam_sla_flat(ent_sla_flat),
      .cam_live(ent_owned),
      .alloc_valid(arb_trk_alloc_valid),
      .alloc_idx(arb_trk_alloc_idx),
      .alloc_sla(alloc_sla),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .alloc_match(alloc_match),
      .alloc_wait(alloc_wait),
      .cam_wait(cam_wait),
      .cam_has_succ(cam_has_succ),
      .cam_handoff_succ(handoff_succ),
      .cam_handoff_idx(cmp_trk_sent_trk),
      .wake_valid(wake_valid),
      .wake_idx(wake_idx)
  );

  // Pipeline op registers
  wire [ 5:0] p1_idx;
  wire        p2_valid;
  wire [ 2:0] p2_kind;
  wire [ 5:0] p2_idx;
  wire [36:0] p2_sla;
  wire        p3_valid;
  wire [ 2:0] p3_kind;
  wire [ 5:0] p3_idx;
  wire [36:0] p3_sla;
  wire        p4_valid;
  wire [ 2:0] p4_kind;
  wire [36:0] p4_sla;
  wire        d_replay;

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
      .p3_replay(d_replay),
      .issue_valid(issue_valid),
      .issue_idx(issue_idx),
      .byp_take(byp_take),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla(dir_p1_sla),
      .dir_p1_src(dir_p1_src),
      .p1_idx(p1_idx),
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

  // Tracker view for the op in P2, registered into P3
  wire [ 4:0] v_opc;
  wire [ 6:0] v_src;
  wire [ 7:0] v_txnid;
  wire [47:0] v_addr;
  wire [ 1:0] v_gen;
  wire [ 1:0] v_step;
  wire        v_m_fwd;
  wire        v_m_ru;
  wire [ 4:0] v_snp_tgt;
  wire [31:0] v_keep;
  wire        v_own_v;
  wire [ 4:0] v_own;
  wire        v_own_d;
  wire        v_fwd;
  wire        v_dhome;
  wire        v_pdirty;
  wire        v_d_inval;
  wire        v_d_missing;
  wire        v_rd_missing;
  wire        v_rd_buf;
  wire        v_amo_wrote;
  wire [ 2:0] v_hdr_resp;
  wire [ 1:0] v_hdr_err;

  reg  [ 4:0] p3_opc;
  reg  [ 6:0] p3_src;
  reg  [ 7:0] p3_txnid;
  reg  [47:0] p3_addr;
  reg  [ 1:0] p3_gen;
  reg  [ 1:0] p3_step;
  reg         p3_m_fwd;
  reg         p3_m_ru;
  reg  [ 4:0] p3_snp_tgt;
  reg  [31:0] p3_keep;
  reg         p3_own_v;
  reg  [ 4:0] p3_own;
  reg         p3_own_d;
  reg         p3_fwd;
  reg         p3_dhome;
  reg         p3_pdirty;
  reg         p3_d_inval;
  reg         p3_d_missing;
  reg         p3_rd_missing;
  reg         p3_rd_buf;
  reg         p3_amo_wrote;
  reg  [ 2:0] p3_hdr_resp;
  reg  [ 1:0] p3_hdr_err;

  always @(posedge clk) begin
    p3_opc <= v_opc;
    p3_src <= v_src;
    p3_txnid <= v_txnid;
    p3_addr <= v_addr;
    p3_gen <= v_gen;
    p3_step <= v_step;
    p3_m_fwd <= v_m_fwd;
    p3_m_ru <= v_m_ru;
    p3_snp_tgt <= v_snp_tgt;
    p3_keep <= v_keep;
    p3_own_v <= v_own_v;
    p3_own <= v_own;
    p3_own_d <= v_own_d;
    p3_fwd <= v_fwd;
    p3_dhome <= v_dhome;
    p3_pdirty <= v_pdirty;
    p3_d_inval <= v_d_inval;
    p3_d_missing <= v_d_missing;
    p3_rd_missing <= v_rd_missing;
    p3_rd_buf <= v_rd_buf;
    p3_amo_wrote <= v_amo_wrote;
    p3_hdr_resp <= v_hdr_resp;
    p3_hdr_err <= v_hdr_err;
  end

  // Decision
  wire        d_park;
  wire        d_write;
  wire [ 1:0] d_sf_op;
  wire [ 1:0] d_sf_state;
  wire [ 4:0] d_sf_owner;
  wire [31:0] d_sf_sharers;
  wire [ 1:0] d_llt_op;
  wire        d_llt_dirty;
  wire        d_snp_valid;
  wire [ 3:0] d_snp_opc;
  wire [31:0] d_snp_vec;
  wire        d_lrd_valid;
  wire [ 1:0] d_lrd_dst;
  wire        d_lwr_valid;
  wire [ 6:0] d_lwr_buf;
  wire        d_lwr_wq;
  wire        d_wq_valid;
  wire [41:0] d_wq_line;
  wire        d_wq_src_llc;
  wire [ 6:0] d_wq_buf;
  wire        d_wq_notify;
  wire        d_mrd_valid;
  wire [ 1:0] d_mrd_dst;
  wire        d_excl_set;
  wire        d_excl_clr;
  wire        d_wbpend_dec;
  wire        d_hdr_valid;
  wire [ 2:0] d_hdr_resp;
  wire [ 1:0] d_hdr_err;
  wire        d_arm_snp;
  wire        d_arm_wr;
  wire        d_ev_unlisted;
  wire        d_perf_hit;
  wire        d_perf_miss;
  wire [ 1:0] u_step;
  wire        u_pass;
  wire        u_w_snp;
  wire        u_w_rd;
  wire        u_rd_mem;
  wire        u_rd_buf;
  wire        u_w_wr;
  wire        u_wr_mem;
  wire        u_w_ack;
  wire        u_w_sent;
  wire        u_amo;
  wire        u_cdat;
  wire        u_cdat_src;
  wire        u_cdat_poison;
  wire        u_rsp;
  wire        u_rsp_end;
  wire [ 3:0] u_rsp_opc;
  wire [ 2:0] u_rsp_resp;
  wire [ 1:0] u_rsp_err;
  wire        u_m_fwd;
  wire        u_m_ru;
  wire [ 4:0] u_snp_tgt;
  wire [ 1:0] u_pin_sf;
  wire [ 1:0] u_pin_llt;

  vh_dir_dec u_dec (
      .op_valid(p3_valid),
      .op_kind(p3_kind),
      .op_idx(p3_idx),
      .op_sla(p3_sla),
      .strap_slice_idx(strap_slice_idx),
      .e_opc(p3_opc),
      .e_src(p3_src),
      .e_addr(p3_addr),
      .e_step(p3_step),
      .e_m_fwd(p3_m_fwd),
      .e_m_ru(p3_m_ru),
      .e_snp_tgt(p3_snp_tgt),
      .e_keep(p3_keep),
      .e_own_v(p3_own_v),
      .e_own(p3_own),
      .e_own_d(p3_own_d),
      .e_fwd(p3_fwd),
      .e_dhome(p3_dhome),
      .e_pdirty(p3_pdirty),
      .e_d_inval(p3_d_inval),
      .e_d_missing(p3_d_missing),
      .e_rd_missing(p3_rd_missing),
      .e_rd_buf(p3_rd_buf),
      .e_amo_wrote(p3_amo_wrote),
      .e_hdr_resp(p3_hdr_resp),
      .e_hdr_err(p3_hdr_err),
      .sf_p3_hit(sf_p3_hit),
      .sf_p3_way(sf_p3_way),
      .sf_p3_state(sf_p3_state),
      .sf_p3_owner(sf_p3_owner),
      .sf_p3_sharers(sf_p3_sharers),
      .sf_p3_alloc_ok(sf_p3_alloc_ok),
      .sf_p3_victim_valid(sf_p3_victim_valid),
      .sf_p3_bi_hit(sf_p3_bi_hit),
      .sf_p3_bi_full(sf_p3_bi_full),
      .sf_p3_replay(sf_p3_replay),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_dirty(llt_p3_dirty),
      .llt_p3_alloc_ok(llt_p3_alloc_ok),
      .llt_p3_victim_valid(llt_p3_victim_valid),
      .llt_p3_victim_dirty(llt_p3_victim_dirty),
      .llt_p3_victim_sla(llt_p3_victim_sla),
      .llt_p3_replay(llt_p3_replay),
      .excl_p3_ok(excl_p3_ok),
      .mem_p3_wq_full(mem_p3_wq_full),
      .lld_p3_busy(lld_p3_busy),
      .snp_wbpend_nz(snp_wbpend_nz),
      .d_replay(d_replay),
      .d_park(d_park),
      .d_write(d_write),
      .d_sf_op(d_sf_op),
      .d_sf_state(d_sf_state),
      .d_sf_owner(d_sf_owner),
      .d_sf_sharers(d_sf_sharers),
      .d_llt_op(d_llt_op),
      .d_llt_dirty(d_llt_dirty),
      .d_snp_valid(d_snp_valid),
      .d_snp_opc(d_snp_opc),
      .d_snp_vec(d_snp_vec),
      .d_lrd_valid(d_lrd_valid),
      .d_lrd_dst(d_lrd_dst),
      .d_lwr_valid(d_lwr_valid),
      .d_lwr_buf(d_lwr_buf),
      .d_lwr_wq(d_lwr_wq),
      .d_wq_valid(d_wq_valid),
      .d_wq_line(d_wq_line),
      .d_wq_src_llc(d_wq_src_llc),
      .d_wq_buf(d_wq_buf),
      .d_wq_notify(d_wq_notify),
      .d_mrd_valid(d_mrd_valid),
      .d_mrd_dst(d_mrd_dst),
      .d_excl_set(d_excl_set),
      .d_excl_clr(d_excl_clr),
      .d_wbpend_dec(d_wbpend_dec),
      .d_hdr_valid(d_hdr_valid),
      .d_hdr_resp(d_hdr_resp),
      .d_hdr_err(d_hdr_err),
      .d_arm_snp(d_arm_snp),
      .d_arm_wr(d_arm_wr),
      .d_ev_unlisted(d_ev_unlisted),
      .d_perf_hit(d_perf_hit),
      .d_perf_miss(d_perf_miss),
      .u_step(u_step),
      .u_pass(u_pass),
      .u_w_snp(u_w_snp),
      .u_w_rd(u_w_rd),
      .u_rd_mem(u_rd_mem),
      .u_rd_buf(u_rd_buf),
      .u_w_wr(u_w_wr),
      .u_wr_mem(u_wr_mem),
      .u_w_ack(u_w_ack),
      .u_w_sent(u_w_sent),
      .u_amo(u_amo),
      .u_cdat(u_cdat),
      .u_cdat_src(u_cdat_src),
      .u_cdat_poison(u_cdat_poison),
      .u_rsp(u_rsp),
      .u_rsp_end(u_rsp_end),
      .u_rsp_opc(u_rsp_opc),
      .u_rsp_resp(u_rsp_resp),
      .u_rsp_err(u_rsp_err),
      .u_m_fwd(u_m_fwd),
      .u_m_ru(u_m_ru),
      .u_snp_tgt(u_snp_tgt),
      .u_pin_sf(u_pin_sf),
      .u_pin_llt(u_pin_llt)
  );

  // Tracker entries
  wire        p3_req = p3_valid && (p3_kind == VH_OPK_REQ);
  wire        ev_ack_stray;
  wire [ 6:0] ev_ack_node;
  wire [ 8:0] ev_ack_htid;
  wire        ev_tmo;
  wire [ 5:0] ev_tmo_idx;
  wire [47:0] ev_tmo_addr;
  wire [ 6:0] ev_tmo_node;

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
      .v_opc(v_opc),
      .v_src(v_src),
      .v_txnid(v_txnid),
      .v_addr(v_addr),
      .v_gen(v_gen),
      .v_step(v_step),
      .v_m_fwd(v_m_fwd),
      .v_m_ru(v_m_ru),
      .v_snp_tgt(v_snp_tgt),
      .v_keep(v_keep),
      .v_own_v(v_own_v),
      .v_own(v_own),
      .v_own_d(v_own_d),
      .v_fwd(v_fwd),
      .v_dhome(v_dhome),
      .v_pdirty(v_pdirty),
      .v_d_inval(v_d_inval),
      .v_d_missing(v_d_missing),
      .v_rd_missing(v_rd_missing),
      .v_rd_buf(v_rd_buf),
      .v_amo_wrote(v_amo_wrote),
      .v_hdr_resp(v_hdr_resp),
      .v_hdr_err(v_hdr_err),
      .upd_valid(p3_req),
      .upd_idx(p3_idx),
      .upd_replay(d_replay),
      .upd_park(d_park),
      .u_step(u_step),
      .u_pass(u_pass),
      .u_w_snp(u_w_snp),
      .u_w_rd(u_w_rd),
      .u_rd_mem(u_rd_mem),
      .u_rd_buf(u_rd_buf),
      .u_w_wr(u_w_wr),
      .u_wr_mem(u_wr_mem),
      .u_w_ack(u_w_ack),
      .u_w_sent(u_w_sent),
      .u_amo(u_amo),
      .u_cdat(u_cdat),
      .u_cdat_src(u_cdat_src),
      .u_cdat_poison(u_cdat_poison),
      .u_rsp(u_rsp),
      .u_rsp_end(u_rsp_end),
      .u_rsp_opc(u_rsp_opc),
      .u_rsp_resp(u_rsp_resp),
      .u_rsp_err(u_rsp_err),
      .u_m_fwd(u_m_fwd),
      .u_m_ru(u_m_ru),
      .u_snp_tgt(u_snp_tgt),
      .u_pin_sf(u_pin_sf),
      .u_pin_llt(u_pin_llt),
      .sf_p3_way(sf_p3_way),
      .llt_p3_way(llt_p3_way),
      .d_arm_snp(d_arm_snp),
      .d_arm_wr(d_arm_wr),
      .d_hdr_valid(d_hdr_valid),
      .d_hdr_resp(d_hdr_resp),
      .d_hdr_err(d_hdr_err),
      .p1_valid(dir_p1_valid),
      .p1_set(dir_p1_sla[SET_W-1:0]),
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
      .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
      .trk_cmp_rsp_opc(trk_cmp_rsp_opc),
      .trk_cmp_rsp_tgt(trk_cmp_rsp_tgt),
      .trk_cmp_rsp_txnid(trk_cmp_rsp_txnid),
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
      .ev_ack_stray(ev_ack_stray),
      .ev_ack_node(ev_ack_node),
      .ev_ack_htid(ev_ack_htid),
      .ev_tmo(ev_tmo),
      .ev_tmo_idx(ev_tmo_idx),
      .ev_tmo_addr(ev_tmo_addr),
      .ev_tmo_node(ev_tmo_node),
      .trk_perf_busy(trk_perf_busy)
  );

  // P4 command registers
  wire [SET_W-1:0] p3_set = p3_sla[SET_W-1:0];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_p4_valid <= 1'b0;
      dir_p4_sf_op <= VH_AOP_NOP;
      dir_p4_llt_op <= VH_AOP_NOP;
      dir_p4_snp_valid <= 1'b0;
      dir_p4_lld_rd_valid <= 1'b0;
      dir_p4_lld_wr_valid <= 1'b0;
      dir_p4_wq_valid <= 1'b0;
      dir_p4_mem_rd_valid <= 1'b0;
      dir_p4_excl_set_valid <= 1'b0;
      dir_p4_excl_clr_valid <= 1'b0;
      dir_p4_wbpend_dec_valid <= 1'b0;
      trk_perf_llc_hit <= 1'b0;
      trk_perf_llc_miss <= 1'b0;
    end else begin
      dir_p4_valid <= d_write;
      dir_p4_sf_op <= d_write ? d_sf_op : VH_AOP_NOP;
      dir_p4_llt_op <= d_write ? d_llt_op : VH_AOP_NOP;
      dir_p4_snp_valid <= d_write && d_snp_valid;
      dir_p4_lld_rd_valid <= d_write && d_lrd_valid;
      dir_p4_lld_wr_valid <= d_write && d_lwr_valid;
      dir_p4_wq_valid <= d_write && d_wq_valid;
      dir_p4_mem_rd_valid <= d_write && d_mrd_valid;
      dir_p4_excl_set_valid <= d_write && d_excl_set;
      dir_p4_excl_clr_valid <= d_write && d_excl_clr;
      dir_p4_wbpend_dec_valid <= d_write && d_wbpend_dec;
      trk_perf_llc_hit <= d_write && d_perf_hit;
      trk_perf_llc_miss <= d_write && d_perf_miss;
    end
  end

  always @(posedge clk) begin
    dir_p4_kind <= p3_kind;
    dir_p4_sla <= p3_sla;
    dir_p4_bi <= p3_idx[2:0];
    dir_p4_sf_state <= d_sf_state;
    dir_p4_sf_owner <= d_sf_owner;
    dir_p4_sf_sharers <= d_sf_sharers;
    dir_p4_llt_dirty <= d_llt_dirty;
    dir_p4_snp_htid <= {1'b0, p3_gen, p3_idx};
    dir_p4_snp_opc <= d_snp_opc;
    dir_p4_snp_line <= p3_addr[47:6];
    dir_p4_snp_vec <= d_snp_vec;
    dir_p4_snp_fwd_node <= p3_src;
    dir_p4_snp_fwd_txnid <= p3_txnid;
    dir_p4_lld_rd_set <= p3_set;
    dir_p4_lld_rd_way <= llt_p3_way;
    dir_p4_lld_rd_trk <= p3_idx;
    dir_p4_lld_rd_dst <= d_lrd_dst;
    dir_p4_lld_rd_dirty <= llt_p3_hit && llt_p3_dirty;
    dir_p4_lld_wr_set <= p3_set;
    dir_p4_lld_wr_way <= llt_p3_way;
    dir_p4_lld_wr_buf <= d_lwr_buf;
    dir_p4_lld_wr_wq <= d_lwr_wq;
    dir_p4_wq_line <= d_wq_line;
    dir_p4_wq_src_llc <= d_wq_src_llc;
    dir_p4_wq_set <= p3_set;
    dir_p4_wq_way <= llt_p3_way;
    dir_p4_wq_buf <= d_wq_buf;
    dir_p4_wq_notify <= d_wq_notify;
    dir_p4_wq_trk <= p3_idx;
    dir_p4_mem_rd_line <= p3_addr[47:6];
    dir_p4_mem_rd_trk <= p3_idx;
    dir_p4_mem_rd_dst <= d_mrd_dst;
    dir_p4_excl_set_rq <= p3_src[5:0];
    dir_p4_wbpend_dec_node <= p3_src[4:0];
  end

  // Events: one logged per cycle, every one counted
  wire        ev_unl = d_write && d_ev_unlisted;
  reg  [31:0] ev_bits;
  always @* begin
    ev_bits = 32'd0;
    if (ev_tmo) ev_bits[VH_EV_TRK_TIMEOUT] = 1'b1;
    if (ev_unl) ev_bits[VH_EV_WB_UNLISTED] = 1'b1;
    if (ev_ack_stray) ev_bits[VH_EV_ACK_STRAY] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ev_valid <= 1'b0;
      trk_ev_cnt   <= 32'd0;
    end else begin
      trk_ev_valid <= ev_tmo || ev_unl || ev_ack_stray;
      trk_ev_cnt   <= ev_bits;
    end
  end

  always @(posedge clk) begin
    if (ev_tmo) begin
      trk_ev_class <= VH_EV_TRK_TIMEOUT;
      trk_ev_addr  <= ev_tmo_addr;
      trk_ev_node  <= ev_tmo_node;
      trk_ev_info  <= {10'd0, ev_tmo_idx};
    end else if (ev_unl) begin
      trk_ev_class <= VH_EV_WB_UNLISTED;
      trk_ev_addr  <= p3_addr;
      trk_ev_node  <= p3_src;
      trk_ev_info  <= {5'd0, p3_opc, p3_idx};
    end else begin
      trk_ev_class <= VH_EV_ACK_STRAY;
      trk_ev_addr  <= 48'd0;
      trk_ev_node  <= ev_ack_node;
      trk_ev_info  <= {7'd0, ev_ack_htid};
    end
  end

  wire unused_ok = &{
    1'b0,
    ent_live,
    alloc_wait,
    wake_valid,
    wake_idx,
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

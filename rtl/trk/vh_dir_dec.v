// Directory decision for the op in P3.
// We combine the op's tracker state with the SF and LLC lookups and either replay the op,
// writing nothing, or produce every P4 command and the tracker's next waits. A tracker's
// pass is a lookup, a commit after snoops or write data, a final write after a merge or an
// atomic, or a refetch after an uncorrectable clean LLC line.
module vh_dir_dec (
    input wire        op_valid,
    input wire [ 2:0] op_kind,
    input wire [ 5:0] op_idx,
    input wire [36:0] op_sla,
    input wire [ 4:0] strap_slice_idx,

    // tracker view, registered at P2
    input wire [ 4:0] e_opc,
    input wire [ 6:0] e_src,
    input wire [47:0] e_addr,
    input wire [ 1:0] e_step,
    input wire        e_m_fwd,
    input wire        e_m_ru,
    input wire [ 4:0] e_snp_tgt,
    input wire [31:0] e_keep,
    input wire        e_own_v,
    input wire [ 4:0] e_own,
    input wire        e_own_d,
    input wire        e_fwd,
    input wire        e_dhome,
    input wire        e_pdirty,
    input wire        e_d_inval,
    input wire        e_d_missing,
    input wire        e_rd_missing,
    input wire        e_rd_buf,
    input wire        e_amo_wrote,
    input wire [ 2:0] e_hdr_resp,
    input wire [ 1:0] e_hdr_err,

    // lookups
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
    input wire        llt_p3_dirty,
    input wire        llt_p3_alloc_ok,
    input wire        llt_p3_victim_valid,
    input wire        llt_p3_victim_dirty,
    input wire [36:0] llt_p3_victim_sla,
    input wire        llt_p3_replay,
    input wire        excl_p3_ok,
    input wire        mem_p3_wq_full,
    input wire        lld_p3_busy,
    input wire [31:0] snp_wbpend_nz,

    // result
    output reg         d_replay,
    output reg         d_park,
    output wire        d_write,
    output reg  [ 1:0] d_sf_op,
    output reg  [ 1:0] d_sf_state,
    output reg  [ 4:0] d_sf_owner,
    output reg  [31:0] d_sf_sharers,
    output reg  [ 1:0] d_llt_op,
    output reg         d_llt_dirty,
    output reg         d_snp_valid,
    output reg  [ 3:0] d_snp_opc,
    output reg  [31:0] d_snp_vec,
    output reg         d_lrd_valid,
    output reg  [ 1:0] d_lrd_dst,
    output reg         d_lwr_valid,
    output reg  [ 6:0] d_lwr_buf,
    output reg         d_lwr_wq,
    output reg         d_wq_valid,
    output reg  [41:0] d_wq_line,
    output reg         d_wq_src_llc,
    output reg  [ 6:0] d_wq_buf,
    output reg         d_wq_notify,
    output reg         d_mrd_valid,
    output reg  [ 1:0] d_mrd_dst,
    output reg         d_excl_set,
    output reg         d_excl_clr,
    output reg         d_wbpend_dec,
    output reg         d_hdr_valid,
    output reg  [ 2:0] d_hdr_resp,
    output reg  [ 1:0] d_hdr_err,
    output reg         d_arm_snp,
    output reg         d_arm_wr,
    output reg         d_ev_unlisted,
    output reg         d_perf_hit,
    output reg         d_perf_miss,

    // tracker update
    output reg [1:0] u_step,
    output reg       u_pass,
    output reg       u_w_snp,
    output reg       u_w_rd,
    output reg       u_rd_mem,
    output reg       u_rd_buf,
    output reg       u_w_wr,
    output reg       u_wr_mem,
    output reg       u_w_ack,
    output reg       u_w_sent,
    output reg       u_amo,
    output reg       u_cdat,
    output reg       u_cdat_src,
    output reg       u_cdat_poison,
    output reg       u_rsp,
    output reg       u_rsp_end,
    output reg [3:0] u_rsp_opc,
    output reg [2:0] u_rsp_resp,
    output reg [1:0] u_rsp_err,
    output reg       u_m_fwd,
    output reg       u_m_ru,
    output reg [4:0] u_snp_tgt,
    output reg [1:0] u_pin_sf,
    output reg [1:0] u_pin_llt
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] STEP_LOOKUP = 2'd0;
  localparam [1:0] STEP_COMMIT = 2'd1;
  localparam [1:0] STEP_FINAL = 2'd2;
  localparam [1:0] STEP_REFETCH = 2'd3;

  localparam [1:0] PIN_KEEP = 2'd0;
  localparam [1:0] PIN_SET = 2'd1;
  localparam [1:0] PIN_CLEAR = 2'd2;

  // Requester and lookup terms
  wire           is_req = (op_kind == VH_OPK_REQ);
  wire           is_bia = (op_kind == VH_OPK_BIA);
  wire           is_berr = (op_kind == VH_OPK_BERR);
  wire           is_core = (e_src < VH_IO_BASE);
  wire    [ 4:0] rq_core = e_src[4:0];
  wire    [31:0] rq_bit = is_core ? (32'd1 << rq_core) : 32'd0;
  wire    [ 1:0] sf_st = sf_p3_hit ? sf_p3_state : VH_SF_I;
  wire    [31:0] sf_sh = sf_p3_hit ? sf_p3_sharers : 32'd0;
  wire           has_owner = sf_p3_hit && ((sf_p3_state == VH_SF_U) || (sf_p3_state == VH_SF_O));
  wire           owner_is_rq = is_core && (sf_p3_owner == rq_core);
  wire           owner_other = has_owner && !owner_is_rq;
  wire    [31:0] owner_bit = 32'd1 << sf_p3_owner;
  wire    [31:0] others = sf_sh & ~rq_bit;
  wire           rq_listed = |(sf_sh & rq_bit);
  wire           llc_hit = llt_p3_hit;
  wire           llc_dirty = llt_p3_hit && llt_p3_dirty;
  wire    [31:0] tgt_bit = 32'd1 << e_snp_tgt;
  wire    [41:0] rq_line = e_addr[47:6];
  wire    [41:0] victim_line = vh_line_of_sla(llt_p3_victim_sla, strap_slice_idx);
  wire           dat_ok = e_dhome && !e_d_missing;

  reg     [ 4:0] first_other;
  integer        k;
  always @* begin
    first_other = 5'd0;
    for (k = VH_CORE_N - 1; k >= 0; k = k - 1) if (others[k]) first_other = k[4:0];
  end

  // Opcode classes
  wire op_read = (e_opc == VH_REQ_RD_SHARED) || (e_opc == VH_REQ_EXCL_LOAD) ||
      (e_opc == VH_REQ_PREFETCH);
  wire op_upg = (e_opc == VH_REQ_UPGRADE) || (e_opc == VH_REQ_EXCL_STORE);
  wire op_wb = (e_opc == VH_REQ_WB_DIRTY) || (e_opc == VH_REQ_WB_CLEAN);
  wire op_wns = (e_opc == VH_REQ_WR_NOSNP_FULL) || (e_opc == VH_REQ_WR_NOSNP_PTL);
  wire op_amo = (e_opc >= VH_REQ_ATOM_ADD) && (e_opc <= VH_REQ_ATOM_UMAX);
  wire es_fail = (e_opc == VH_REQ_EXCL_STORE) && !excl_p3_ok && (e_step == STEP_LOOKUP);
  wire upg_as_ru = (e_step == STEP_LOOKUP) ? (!es_fail && !rq_listed) : e_m_ru;
  wire op_ru = (e_opc == VH_REQ_RD_UNIQUE) || (op_upg && upg_as_ru);
  wire [1:0] ex_err = ((e_opc == VH_REQ_EXCL_LOAD) || (e_opc == VH_REQ_EXCL_STORE)) ?
      VH_ERR_EXOK : VH_ERR_OK;

  // Intent, turned into array commands below
  reg ns_wr;
  reg [1:0] ns_state;
  reg [4:0] ns_owner;
  reg [31:0] ns_sh;
  reg lw_wr;
  reg lw_dirty;
  reg lw_inv;
  reg lw_touch;
  reg supply;
  reg [2:0] sup_resp_buf;
  reg [2:0] sup_resp_llc;
  reg [2:0] sup_resp_mem;
  reg wcommit;
  reg amo_src;
  reg [31:0] kept;
  reg sole;
  reg wb_owner_left;
  reg [4:0] fwd_tgt;

  always @* begin
    d_sf_op = VH_AOP_NOP;
    d_sf_state = VH_SF_I;
    d_sf_owner = 5'd0;
    d_sf_sharers = 32'd0;
    d_llt_op = VH_AOP_NOP;
    d_llt_dirty = 1'b0;
    d_snp_valid = 1'b0;
    d_snp_opc = VH_SNP_UNIQUE;
    d_snp_vec = 32'd0;
    d_lrd_valid = 1'b0;
    d_lrd_dst = VH_DST_EGR;
    d_lwr_valid = 1'b0;
    d_lwr_buf = {1'b0, op_idx};
    d_lwr_wq = 1'b0;
    d_wq_valid = 1'b0;
    d_wq_line = rq_line;
    d_wq_src_llc = 1'b0;
    d_wq_buf = {1'b0, op_idx};
    d_wq_notify = 1'b0;
    d_mrd_valid = 1'b0;
    d_mrd_dst = VH_DST_EGR;
    d_excl_set = 1'b0;
    d_excl_clr = 1'b0;
    d_wbpend_dec = 1'b0;
    d_hdr_valid = 1'b0;
    d_hdr_resp = VH_ST_I;
    d_hdr_err = VH_ERR_OK;
    d_arm_snp = 1'b0;
    d_arm_wr = 1'b0;
    d_ev_unlisted = 1'b0;
    d_perf_hit = 1'b0;
    d_perf_miss = 1'b0;

    u_step = e_step;
    u_pass = 1'b0;
    u_w_snp = 1'b0;
    u_w_rd = 1'b0;
    u_rd_mem = 1'b0;
    u_rd_buf = 1'b0;
    u_w_wr = 1'b0;
    u_wr_mem = 1'b0;
    u_w_ack = 1'b0;
    u_w_sent = 1'b0;
    u_amo = 1'b0;
    u_cdat = 1'b0;
    u_cdat_src = 1'b0;
    u_cdat_poison = 1'b0;
    u_rsp = 1'b0;
    u_rsp_end = 1'b0;
    u_rsp_opc = VH_RSP_COMP;
    u_rsp_resp = VH_ST_I;
    u_rsp_err = VH_ERR_OK;
    u_m_fwd = e_m_fwd;
    u_m_ru = e_m_ru;
    u_snp_tgt = e_snp_tgt;
    u_pin_sf = PIN_KEEP;
    u_pin_llt = PIN_KEEP;

    ns_wr = 1'b0;
    ns_state = VH_SF_I;
    ns_owner = 5'd0;
    ns_sh = 32'd0;
    lw_wr = 1'b0;
    lw_dirty = 1'b0;
    lw_inv = 1'b0;
    lw_touch = 1'b0;
    supply = 1'b0;
    sup_resp_buf = VH_ST_SC;
    sup_resp_llc = VH_ST_SC;
    sup_resp_mem = VH_ST_SC;
    wcommit = 1'b0;
    amo_src = 1'b0;
    kept = (sf_sh & ~tgt_bit) | e_keep | rq_bit;
    sole = 1'b0;
    wb_owner_left = has_owner && !owner_is_rq;
    fwd_tgt = owner_other ? sf_p3_owner : first_other;

    // Request passes
    if (is_req) begin
      if (e_step == STEP_REFETCH) begin
        // Clean LLC line with an uncorrectable chunk: drop the way and read memory
        lw_inv = 1'b1;
        d_mrd_valid = 1'b1;
        d_mrd_dst = e_rd_buf ? VH_DST_BUF : VH_DST_EGR;
        u_w_rd = 1'b1;
        u_rd_mem = 1'b1;
        u_rd_buf = e_rd_buf;
        if (!e_rd_buf) begin
          d_hdr_valid = 1'b1;
          d_hdr_resp  = e_hdr_resp;
          d_hdr_err   = e_hdr_err;
        end
        if (e_opc == VH_REQ_WR_NOSNP_PTL) begin
          u_pass = 1'b1;
          u_step = STEP_FINAL;
        end
      end else if (op_read) begin
        if (e_step == STEP_LOOKUP) begin
          if (e_opc == VH_REQ_EXCL_LOAD) d_excl_set = 1'b1;
          if (owner_other || ((others != 32'd0) && !llc_hit)) begin
            d_snp_valid = 1'b1;
            d_snp_opc = VH_SNP_SHARED_FWD;
            d_snp_vec = 32'd1 << fwd_tgt;
            d_arm_snp = 1'b1;
            u_w_snp = 1'b1;
            u_w_ack = 1'b1;
            u_pass = 1'b1;
            u_step = STEP_COMMIT;
            u_m_fwd = 1'b1;
            u_snp_tgt = fwd_tgt;
            ns_wr = 1'b1;
            ns_state = sf_st;
            ns_owner = sf_p3_owner;
            ns_sh = sf_sh | rq_bit;
            lw_touch = 1'b1;
          end else if (llc_hit) begin
            d_lrd_valid = 1'b1;
            u_w_rd = 1'b1;
            u_w_sent = 1'b1;
            u_w_ack = 1'b1;
            d_hdr_valid = 1'b1;
            d_hdr_resp = VH_ST_SC;
            d_hdr_err = ex_err;
            ns_wr = 1'b1;
            ns_state = VH_SF_S;
            ns_sh = sf_sh | rq_bit;
            lw_touch = 1'b1;
          end else begin
            // A unique clean grant can be written silently, so every monitor on the line goes
            d_excl_clr = 1'b1;
            d_mrd_valid = 1'b1;
            u_w_rd = 1'b1;
            u_rd_mem = 1'b1;
            u_w_sent = 1'b1;
            u_w_ack = 1'b1;
            d_hdr_valid = 1'b1;
            d_hdr_resp = VH_ST_UC;
            d_hdr_err = ex_err;
            ns_wr = 1'b1;
            ns_state = VH_SF_U;
            ns_owner = rq_core;
            ns_sh = rq_bit;
          end
        end else begin
          // Commit after the forwarding snoop
          ns_wr = 1'b1;
          ns_owner = e_own;
          ns_sh = kept;
          ns_state = (e_own_v && e_own_d) ? VH_SF_O : VH_SF_S;
          if (dat_ok && e_pdirty) begin
            lw_wr = 1'b1;
            lw_dirty = 1'b1;
          end
          if (!e_fwd) begin
            sole = ((kept & ~rq_bit) == 32'd0) && !e_own_v;
            supply = 1'b1;
            sup_resp_mem = sole ? VH_ST_UC : VH_ST_SC;
            if (!e_dhome && !llc_hit && sole) begin
              ns_state   = VH_SF_U;
              ns_owner   = rq_core;
              // Same as a unique grant at lookup. The clear drops the requester's own monitor
              // too, so an ExclLoad sets it again in the same command.
              d_excl_clr = 1'b1;
              d_excl_set = (e_opc == VH_REQ_EXCL_LOAD);
            end
          end
        end
      end else if (op_ru) begin
        if (e_step == STEP_LOOKUP) begin
          d_excl_clr = 1'b1;
          u_m_ru = 1'b1;
          // A forwarded CompData cannot carry EXOK, so an ExclStore always gets its data here
          if (owner_other && (others == owner_bit) && (e_opc != VH_REQ_EXCL_STORE)) begin
            d_snp_valid = 1'b1;
            d_snp_opc = VH_SNP_UNIQUE_FWD;
            d_snp_vec = owner_bit;
            u_m_fwd = 1'b1;
            u_snp_tgt = sf_p3_owner;
          end else if (others != 32'd0) begin
            d_snp_valid = 1'b1;
            d_snp_opc = VH_SNP_UNIQUE;
            d_snp_vec = others;
            u_m_fwd = 1'b0;
          end
          if (d_snp_valid) begin
            d_arm_snp = 1'b1;
            u_w_snp = 1'b1;
            u_w_ack = 1'b1;
            u_pass = 1'b1;
            u_step = STEP_COMMIT;
            ns_wr = 1'b1;
            ns_state = sf_st;
            ns_owner = sf_p3_owner;
            ns_sh = sf_sh | rq_bit;
          end else begin
            supply = 1'b1;
            u_w_ack = 1'b1;
            lw_inv = 1'b1;
            ns_wr = 1'b1;
            ns_state = VH_SF_U;
            ns_owner = rq_core;
            ns_sh = rq_bit;
          end
        end else begin
          ns_wr = 1'b1;
          ns_state = VH_SF_U;
          ns_owner = rq_core;
          ns_sh = rq_bit | e_keep;
          lw_inv = 1'b1;
          // A forwarded unique copy already carries any dirtiness, so data sent home is dropped
          supply = !(e_m_fwd && e_fwd);
        end
        sup_resp_buf = e_pdirty ? VH_ST_UD : VH_ST_UC;
        sup_resp_llc = llc_dirty ? VH_ST_UD : VH_ST_UC;
        sup_resp_mem = VH_ST_UC;
      end else if (op_upg) begin
        if (es_fail) begin
          u_rsp = 1'b1;
          u_rsp_resp = rq_listed ? VH_ST_SC : VH_ST_I;
          u_rsp_err = VH_ERR_EXFAIL;
          u_w_ack = 1'b1;
        end else if ((e_step == STEP_LOOKUP) && (others != 32'd0)) begin
          d_excl_clr = 1'b1;
          d_snp_valid = 1'b1;
          d_snp_opc = VH_SNP_MAKE_INVALID;
          d_snp_vec = others;
          u_w_snp = 1'b1;
          u_pass = 1'b1;
          u_step = STEP_COMMIT;
          u_m_fwd = 1'b0;
          u_m_ru = 1'b0;
        end else begin
          if (e_step == STEP_LOOKUP) d_excl_clr = 1'b1;
          u_rsp = 1'b1;
          // The requester's clean copy takes over any dirtiness of the line
          u_rsp_resp = (llc_dirty || (sf_st == VH_SF_O)) ? VH_ST_UD : VH_ST_UC;
          u_rsp_err = ex_err;
          u_w_ack = 1'b1;
          lw_inv = 1'b1;
          ns_wr = 1'b1;
          ns_state = VH_SF_U;
          ns_owner = rq_core;
          ns_sh = rq_bit | e_keep;
        end
      end else if (op_wb && (e_step == STEP_LOOKUP)) begin
        // The data is asked for only after the lookup, which parks a writeback whose line is
        // being back-invalidated: answering earlier would let the writer drop the line before
        // the back-invalidation snoop reaches it.
        u_rsp = 1'b1;
        u_rsp_opc = VH_RSP_COMP_DBID;
        d_arm_wr = 1'b1;
        u_pass = 1'b1;
        u_step = STEP_COMMIT;
      end else if (op_wb || (e_opc == VH_REQ_EVICT)) begin
        if (e_opc == VH_REQ_EVICT) u_rsp = 1'b1;
        if (!rq_listed) begin
          if (is_core && snp_wbpend_nz[rq_core]) d_wbpend_dec = 1'b1;
          else d_ev_unlisted = 1'b1;
        end else begin
          // Data that never came was filled poisoned by the buffer and is written like any other
          ns_wr = 1'b1;
          ns_sh = sf_sh & ~rq_bit;
          ns_owner = sf_p3_owner;
          // A kept node leaving does not change another owner's state
          ns_state = owner_is_rq ? VH_SF_S : sf_st;
          if (op_wb && !e_d_inval) begin
            if (e_opc == VH_REQ_WB_DIRTY) begin
              lw_wr = 1'b1;
              lw_dirty = 1'b1;
            end else if (!llc_hit && !wb_owner_left) begin
              lw_wr = 1'b1;
              lw_dirty = 1'b0;
            end else begin
              lw_touch = 1'b1;
            end
          end
        end
      end else if (e_opc == VH_REQ_CLEAN_SHARED) begin
        if (e_step == STEP_LOOKUP) begin
          if (has_owner) begin
            d_snp_valid = 1'b1;
            d_snp_opc = VH_SNP_CLEAN_SHARED;
            d_snp_vec = owner_bit;
            d_arm_snp = 1'b1;
            u_w_snp = 1'b1;
            u_pass = 1'b1;
            u_step = STEP_COMMIT;
            u_snp_tgt = sf_p3_owner;
          end else if (llc_dirty) begin
            d_wq_valid = 1'b1;
            d_wq_src_llc = 1'b1;
            d_wq_notify = 1'b1;
            u_w_wr = 1'b1;
            u_wr_mem = 1'b1;
            lw_wr = 1'b1;
            lw_dirty = 1'b0;
            u_rsp_end = 1'b1;
          end else begin
            u_rsp = 1'b1;
          end
        end else begin
          ns_wr = 1'b1;
          ns_sh = (sf_sh & ~tgt_bit) | e_keep;
          ns_owner = e_own;
          ns_state = e_own_v ? (e_own_d ? VH_SF_O : VH_SF_U) : VH_SF_S;
          if (dat_ok && e_pdirty) begin
            d_wq_valid = 1'b1;
            d_wq_notify = 1'b1;
            u_w_wr = 1'b1;
            u_wr_mem = 1'b1;
            u_rsp_end = 1'b1;
          end else begin
            u_rsp = 1'b1;
          end
        end
      end else if (e_opc == VH_REQ_MAKE_INVALID) begin
        if (e_step == STEP_LOOKUP) begin
          d_excl_clr = 1'b1;
          lw_inv = 1'b1;
          if (sf_sh != 32'd0) begin
            d_snp_valid = 1'b1;
            d_snp_opc = VH_SNP_MAKE_INVALID;
            d_snp_vec = sf_sh;
            u_w_snp = 1'b1;
            u_pass = 1'b1;
            u_step = STEP_COMMIT;
          end else begin
            ns_wr = 1'b1;
            u_rsp = 1'b1;
          end
        end else begin
          ns_wr = 1'b1;
          ns_sh = e_keep;
          ns_state = VH_SF_S;
          u_rsp = 1'b1;
        end
      end else if (e_opc == VH_REQ_RD_NOSNP) begin
        sup_resp_buf = VH_ST_I;
        sup_resp_llc = VH_ST_I;
        sup_resp_mem = VH_ST_I;
        if ((e_step == STEP_LOOKUP) && owner_other) begin
          d_snp_valid = 1'b1;
          d_snp_opc = VH_SNP_ONCE;
          d_snp_vec = owner_bit;
          d_arm_snp = 1'b1;
          u_w_snp = 1'b1;
          u_pass = 1'b1;
          u_step = STEP_COMMIT;
          u_snp_tgt = sf_p3_owner;
        end else begin
          supply = 1'b1;
        end
      end else if (op_wns) begin
        if (e_step == STEP_LOOKUP) begin
          d_excl_clr = 1'b1;
          if (sf_sh != 32'd0) begin
            d_snp_valid = 1'b1;
            d_snp_opc = VH_SNP_UNIQUE;
            d_snp_vec = sf_sh;
            d_arm_snp = 1'b1;
            u_w_snp = 1'b1;
            u_pass = 1'b1;
            u_step = STEP_COMMIT;
          end else begin
            wcommit = 1'b1;
          end
        end else if (e_step == STEP_COMMIT) begin
          wcommit = 1'b1;
        end else if (!e_rd_missing) begin
          // Merged line goes back where it came from
          if (llc_hit) begin
            lw_wr = 1'b1;
            lw_dirty = 1'b1;
          end else begin
            d_wq_valid = 1'b1;
            d_wq_notify = 1'b1;
            u_w_wr = 1'b1;
            u_wr_mem = 1'b1;
          end
        end
      end else if (op_amo) begin
        if (e_step == STEP_LOOKUP) begin
          d_hdr_valid = 1'b1;
          if (e_d_missing) begin
            u_cdat = 1'b1;
            u_cdat_src = 1'b1;
            u_cdat_poison = 1'b1;
            u_w_sent = 1'b1;
          end else begin
            d_excl_clr = 1'b1;
            if (sf_sh != 32'd0) begin
              d_snp_valid = 1'b1;
              d_snp_opc = VH_SNP_UNIQUE;
              d_snp_vec = sf_sh;
              u_w_snp = 1'b1;
            end
            if (has_owner) begin
              // Dirty data may come home, so the line is read only after the answers
              d_arm_snp = 1'b1;
              u_pass = 1'b1;
              u_step = STEP_COMMIT;
            end else begin
              amo_src = 1'b1;
            end
          end
        end else if (e_step == STEP_COMMIT) begin
          if (dat_ok) begin
            u_amo = 1'b1;
          end else if (e_dhome) begin
            u_cdat = 1'b1;
            u_cdat_src = 1'b1;
            u_cdat_poison = 1'b1;
            u_w_sent = 1'b1;
            u_pass = 1'b1;
            u_step = STEP_FINAL;
          end else begin
            amo_src = 1'b1;
          end
        end else begin
          ns_wr = 1'b1;
          ns_sh = e_keep;
          ns_state = VH_SF_S;
          if (e_amo_wrote || (dat_ok && e_pdirty)) begin
            lw_wr = 1'b1;
            lw_dirty = 1'b1;
          end
        end
      end else begin
        // Ingress filters every other opcode; complete it so the tracker frees
        u_rsp = 1'b1;
        u_rsp_err = VH_ERR_DERR;
      end

      // Write to an I/O target after any invalidation
      if (wcommit) begin
        ns_wr = 1'b1;
        ns_sh = e_keep;
        ns_state = VH_SF_S;
        // Dirty data home, even filled poisoned after a timeout, covers every unwritten byte
        if ((e_opc == VH_REQ_WR_NOSNP_FULL) || e_dhome) begin
          if (llc_hit) begin
            lw_wr = 1'b1;
            lw_dirty = 1'b1;
          end else begin
            d_wq_valid = 1'b1;
            d_wq_notify = 1'b1;
            u_w_wr = 1'b1;
            u_wr_mem = 1'b1;
          end
        end else begin
          // Partial write: fill the unwritten bytes first, then write the whole line
          if (llc_hit) begin
            d_lrd_valid = 1'b1;
            d_lrd_dst = VH_DST_BUF;
            u_w_rd = 1'b1;
            u_rd_buf = 1'b1;
            lw_touch = 1'b1;
          end else begin
            d_mrd_valid = 1'b1;
            d_mrd_dst = VH_DST_BUF;
            u_w_rd = 1'b1;
            u_rd_mem = 1'b1;
            u_rd_buf = 1'b1;
          end
          u_pass = 1'b1;
          u_step = STEP_FINAL;
        end
      end

      // Line read into the buffer for the ALU
      if (amo_src) begin
        if (llc_hit) begin
          d_lrd_valid = 1'b1;
          d_lrd_dst = VH_DST_BUF;
          lw_touch = 1'b1;
        end else begin
          d_mrd_valid = 1'b1;
          d_mrd_dst = VH_DST_BUF;
          u_rd_mem = 1'b1;
        end
        u_w_rd = 1'b1;
        u_rd_buf = 1'b1;
        u_amo = 1'b1;
      end

      // Data to the requester from the buffer, the LLC or memory
      if (supply) begin
        d_hdr_valid = 1'b1;
        d_hdr_err = ex_err;
        u_w_sent = 1'b1;
        if (e_dhome) begin
          d_hdr_resp = sup_resp_buf;
          u_cdat = 1'b1;
          u_cdat_poison = e_d_missing;
        end else if (llc_hit) begin
          d_hdr_resp = sup_resp_llc;
          d_lrd_valid = 1'b1;
          u_w_rd = 1'b1;
          if (!lw_inv && !lw_wr) lw_touch = 1'b1;
        end else begin
          d_hdr_resp = sup_resp_mem;
          d_mrd_valid = 1'b1;
          u_w_rd = 1'b1;
          u_rd_mem = 1'b1;
        end
      end

      if ((e_step == STEP_LOOKUP) && (op_read || op_ru || op_amo ||
                                     (e_opc == VH_REQ_RD_NOSNP))) begin
        d_perf_hit  = llc_hit;
        d_perf_miss = !llc_hit;
      end
    end

    // Back-invalidation data and restored write-queue lines go in dirty
    if (is_bia || is_berr) begin
      lw_wr = 1'b1;
      lw_dirty = 1'b1;
      d_lwr_wq = is_berr;
      d_lwr_buf = is_bia ? {4'b1000, op_idx[2:0]} : {2'b00, op_idx[4:0]};
    end

    // SF command
    if (ns_wr) begin
      if (ns_sh != 32'd0) begin
        d_sf_op = sf_p3_hit ? VH_AOP_UPD : VH_AOP_ALLOC;
        d_sf_state = (ns_state == VH_SF_I) ? VH_SF_S : ns_state;
        d_sf_owner = ns_owner;
        d_sf_sharers = ns_sh;
      end else begin
        d_sf_op = sf_p3_hit ? VH_AOP_INV : VH_AOP_NOP;
      end
    end

    // LLC command, with the fill from the buffer when data is written
    if (lw_wr) begin
      d_llt_op = llc_hit ? VH_AOP_UPD : VH_AOP_ALLOC;
      d_llt_dirty = lw_dirty;
      if (!(is_req && (e_opc == VH_REQ_CLEAN_SHARED))) begin
        d_lwr_valid = 1'b1;
        u_w_wr = 1'b1;
      end
    end else if (lw_inv) begin
      d_llt_op = llc_hit ? VH_AOP_INV : VH_AOP_NOP;
    end else if (lw_touch && llc_hit) begin
      d_llt_op = VH_AOP_UPD;
      d_llt_dirty = llc_dirty;
    end

    // A dirty LLC victim goes to memory
    if ((d_llt_op == VH_AOP_ALLOC) && llt_p3_victim_valid && llt_p3_victim_dirty) begin
      d_wq_valid = 1'b1;
      d_wq_src_llc = 1'b1;
      d_wq_notify = 1'b0;
      d_wq_line = victim_line;
    end

    // Ways held until the tracker frees
    if ((d_sf_op == VH_AOP_UPD) || (d_sf_op == VH_AOP_ALLOC)) u_pin_sf = PIN_SET;
    else if (d_sf_op == VH_AOP_INV) u_pin_sf = PIN_CLEAR;
    else if (sf_p3_hit) u_pin_sf = PIN_SET;
    if ((d_llt_op == VH_AOP_UPD) || (d_llt_op == VH_AOP_ALLOC)) u_pin_llt = PIN_SET;
    else if (d_llt_op == VH_AOP_INV) u_pin_llt = PIN_CLEAR;
    else if (llc_hit) u_pin_llt = PIN_SET;

    // Replay when a resource is missing; nothing is written then
    d_park   = is_req && sf_p3_bi_hit;
    d_replay = 1'b0;
    if (is_req || is_bia || is_berr) begin
      if (llt_p3_replay) d_replay = 1'b1;
      if (is_req && (sf_p3_replay || sf_p3_bi_hit)) d_replay = 1'b1;
      if ((d_sf_op == VH_AOP_ALLOC) && (!sf_p3_alloc_ok || (sf_p3_victim_valid && sf_p3_bi_full)))
        d_replay = 1'b1;
      if ((d_llt_op == VH_AOP_ALLOC) && !llt_p3_alloc_ok) d_replay = 1'b1;
      if (d_wq_valid && mem_p3_wq_full && !is_berr) d_replay = 1'b1;
      if ((d_lrd_valid || d_lwr_valid || (d_wq_valid && d_wq_src_llc)) && lld_p3_busy)
        d_replay = 1'b1;
    end
    if (!op_valid) d_replay = 1'b0;
  end

  assign d_write = op_valid && !d_replay;

  // Unused lookup fields
  wire unused_ok = &{1'b0, sf_p3_way, op_sla, e_addr[5:0], 1'b0};

endmodule

// Snoop filter: 16-way sets of tag and state words with a pseudo-LRU tree per set.
// A directory op reads its whole set in P1 and decodes and compares every way in P2. P3 and P4
// (vh_sf_pipe) pick the hit and allocation way and build the new row, which is written back
// from registers in the next cycle. Tag words are kept in two RAM copies so an uncorrectable
// copy is rebuilt from the other. A way whose state word is lost goes to the back-invalidation
// buffer with every core listed.
`include "vh_widths.vh"

module vh_sf #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [  `VH_SLICE_W-1:0] strap_slice_idx,
    input wire                     trk_tick,
    input wire [`VH_TIMEOUT_W-1:0] cfg_bi_timeout,
    input wire [     `VH_RQ_N-1:0] fence_nodes,

    // P1 and P2
    input wire                 dir_p1_valid,
    input wire [`VH_OPK_W-1:0] dir_p1_kind,
    input wire [`VH_SLA_W-1:0] dir_p1_sla,
    // copies of the set for the RAM reads and the forward compare
    input wire [    SET_W-1:0] dir_p1_set_tag_a,
    input wire [    SET_W-1:0] dir_p1_set_tag_b,
    input wire [    SET_W-1:0] dir_p1_set_state,
    input wire [    SET_W-1:0] dir_p1_set_fwd,
    input wire [`VH_WAY_N-1:0] dir_p2_pin_sf,

    // P3
    output wire                      sf_p3_hit,
    output wire [     `VH_WAY_W-1:0] sf_p3_way,
    output wire [`VH_SF_STATE_W-1:0] sf_p3_state,
    output wire [    `VH_CORE_W-1:0] sf_p3_owner,
    output wire [    `VH_CORE_N-1:0] sf_p3_sharers,
    output wire                      sf_p3_unconfirmed,
    output wire                      sf_p3_alloc_ok,
    output wire                      sf_p3_victim_valid,
    output wire                      sf_p3_bi_hit,
    output wire                      sf_p3_bi_full,
    output wire                      sf_p3_replay,

    // P4
    input wire                      dir_p4_valid,
    input wire [     `VH_OPK_W-1:0] dir_p4_kind,
    input wire [     `VH_SLA_W-1:0] dir_p4_sla,
    input wire [      `VH_BI_W-1:0] dir_p4_bi,
    input wire [     `VH_AOP_W-1:0] dir_p4_sf_op,
    input wire [`VH_SF_STATE_W-1:0] dir_p4_sf_state,
    input wire [    `VH_CORE_W-1:0] dir_p4_sf_owner,
    input wire [    `VH_CORE_N-1:0] dir_p4_sf_sharers,
    input wire                      dir_p4_sf_unconfirmed,

    // LLC state of a line reinstalled at P4. No reinstall depends on it since a silent owner is
    // kept beside its own poisoned fill, and the LLC's compare is left for its next layout.
    output wire [36-SET_W:0] sf_p4_re_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire              llt_p4_re_dirty,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snoop engine
    output wire                           sf_snp_job_valid,
    output wire [           `VH_BI_W-1:0] sf_snp_job_bi,
    output wire [          `VH_GEN_W-1:0] sf_snp_job_gen,
    output wire [         `VH_LINE_W-1:0] sf_snp_job_line,
    output wire [         `VH_CORE_N-1:0] sf_snp_job_vec,
    output wire                           sf_snp_job_owner_valid,
    output wire [         `VH_CORE_W-1:0] sf_snp_job_owner,
    input  wire                           snp_sf_job_ready,
    output wire                           sf_snp_abort_valid,
    output wire [           `VH_BI_W-1:0] sf_snp_abort_bi,
    input  wire                           snp_sf_done_valid,
    input  wire [           `VH_BI_W-1:0] snp_sf_done_bi,
    input  wire                           snp_sf_done_dhome,
    input  wire                           snp_sf_done_pdirty,
    input  wire [         `VH_CORE_N-1:0] snp_sf_done_unanswered,
    input  wire [         `VH_CORE_N-1:0] snp_sf_done_owed,
    input  wire                           snp_sf_late_valid,
    input  wire [           `VH_BI_W-1:0] snp_sf_late_bi,
    input  wire [          `VH_GEN_W-1:0] snp_sf_late_gen,
    input  wire [         `VH_CORE_W-1:0] snp_sf_late_core,
    input  wire                           snp_sf_late_dhome,
    input  wire                           snp_sf_late_owed,
    input  wire [                    2:0] ing_rsp_resp,
    input  wire                           ing_rsp_wbpend,
    output wire [           `VH_BI_N-1:0] sf_snp_owed_open,
    output wire [ `VH_BI_N*`VH_GEN_W-1:0] sf_snp_owed_gen,
    output wire [`VH_BI_N*`VH_CORE_W-1:0] sf_snp_owed_core,

    // Data owed to ended uses by one core each
    input  wire [           `VH_BI_USE_N-1:0] dbuf_sf_owed_use,
    input  wire [`VH_BI_USE_N*`VH_CORE_W-1:0] dbuf_sf_owed_core,
    output wire [             `VH_CORE_N-1:0] sf_fence_owed,

    // Line buffers and LLC fills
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

    // BIA and reinstall pass requests
    output wire                 sf_p0_req_valid,
    output wire [`VH_OPK_W-1:0] sf_p0_req_kind,
    output wire [ `VH_BI_W-1:0] sf_p0_req_bi,
    output wire [`VH_SLA_W-1:0] sf_p0_req_sla,
    input  wire                 trk_sf_p0_gnt,
    output wire                 sf_bi_freed,

    // RAS and performance
    output wire                     sf_ev_valid,
    output wire [     `VH_EV_W-1:0] sf_ev_class,
    output wire [     `VH_PA_W-1:0] sf_ev_addr,
    output wire [   `VH_NODE_W-1:0] sf_ev_node,
    output wire [`VH_EV_INFO_W-1:0] sf_ev_info,
    output wire [     `VH_EV_N-1:0] sf_ev_cnt,
    output wire                     sf_perf_evict,

    // line of a fenced-owner record
    input  wire [  `VH_BI_W-1:0] snp_owner_ev_bi,
    output wire [`VH_LINE_W-1:0] sf_owner_ev_line
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  function integer secded_cw;
    input integer dw;
    integer r;
    begin
      r = 1;
      while ((1 << r) < dw + r + 1) r = r + 1;
      secded_cw = r + 1;
    end
  endfunction

  localparam TAG_W = VH_SLA_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam WAYS = VH_WAY_N;

  // Tag word {valid, tag}
  localparam TD_W = TAG_W + 1;
  localparam TC_W = secded_cw(TD_W);
  localparam TW_W = TD_W + TC_W;

  // State word {state, owner, sharers}
  // State word: unconfirmed mark, state, owner and sharers
  localparam SD_W = 1 + 2 + VH_CORE_W + VH_CORE_N;
  localparam SC_W = secded_cw(SD_W);
  localparam SW_W = SD_W + SC_W;

  // Pseudo-LRU tree
  localparam PD_W = WAYS - 1;
  localparam PC_W = secded_cw(PD_W);
  localparam PW_W = PD_W + PC_W;

  // RAM split
  localparam TAG_BANK_WAYS = 8;
  localparam TAG_BANKS = WAYS / TAG_BANK_WAYS;
  localparam ST_BANK_WAYS = 4;
  localparam ST_BANKS = WAYS / ST_BANK_WAYS;

  // Arrays
  wire [WAYS*TW_W-1:0] ram_tag_a_rdata;
  wire [WAYS*TW_W-1:0] ram_tag_b_rdata;
  wire [WAYS*SW_W-1:0] ram_state_rdata;
  wire [     PW_W-1:0] ram_plru_rdata;
  wire                 ram_we;
  wire [    SET_W-1:0] ram_waddr;
  wire [WAYS*TW_W-1:0] ram_tag_wdata;
  wire [WAYS*SW_W-1:0] ram_state_wdata;
  wire [     PW_W-1:0] ram_plru_wdata;

  genvar gi;
  generate
    for (gi = 0; gi < TAG_BANKS; gi = gi + 1) begin : g_tag_bank
      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(TAG_BANK_WAYS * TW_W)
      ) u_tag_a (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_set_tag_a),
          .ram_rdata(ram_tag_a_rdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_tag_wdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W])
      );

      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(TAG_BANK_WAYS * TW_W)
      ) u_tag_b (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_set_tag_b),
          .ram_rdata(ram_tag_b_rdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_tag_wdata[gi*TAG_BANK_WAYS*TW_W+:TAG_BANK_WAYS*TW_W])
      );
    end

    for (gi = 0; gi < ST_BANKS; gi = gi + 1) begin : g_state_bank
      vh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(ST_BANK_WAYS * SW_W)
      ) u_state (
          .clk(clk),
          .ram_re(dir_p1_valid),
          .ram_raddr(dir_p1_set_state),
          .ram_rdata(ram_state_rdata[gi*ST_BANK_WAYS*SW_W+:ST_BANK_WAYS*SW_W]),
          .ram_we(ram_we),
          .ram_waddr(ram_waddr),
          .ram_wdata(ram_state_wdata[gi*ST_BANK_WAYS*SW_W+:ST_BANK_WAYS*SW_W])
      );
    end
  endgenerate

  vh_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(PW_W)
  ) u_plru (
      .clk(clk),
      .ram_re(dir_p1_valid),
      .ram_raddr(dir_p1_set_state),
      .ram_rdata(ram_plru_rdata),
      .ram_we(ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_plru_wdata)
  );

  // P2 registers
  reg        p2_valid;
  reg [ 2:0] p2_kind;
  reg [36:0] p2_sla;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p2_kind  <= VH_OPK_REQ;
      p2_sla   <= 37'd0;
    end else begin
      p2_valid <= dir_p1_valid;
      p2_kind  <= dir_p1_kind;
      p2_sla   <= dir_p1_sla;
    end
  end

  wire                 p2_check = p2_valid && (p2_kind != VH_OPK_INIT);

  // The row is written in P5, in the cycle an op of the same set may already read it in P1, and
  // the RAM then returns the old row. That op takes the written row from a copy made in P1.
  reg                  p2_fwd;
  reg  [    SET_W-1:0] p5_fwd_set;
  reg  [WAYS*TW_W-1:0] p2_fwd_tag;
  reg  [WAYS*SW_W-1:0] p2_fwd_state;
  reg  [     PW_W-1:0] p2_fwd_plru;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_fwd <= 1'b0;
    end else begin
      p2_fwd <= dir_p1_valid && ram_we && (p5_fwd_set == dir_p1_set_fwd);
    end
  end

  always @(posedge clk) begin
    p2_fwd_tag   <= ram_tag_wdata;
    p2_fwd_state <= ram_state_wdata;
    p2_fwd_plru  <= ram_plru_wdata;
  end

  wire [WAYS*TW_W-1:0] p2_tag_a_word = p2_fwd ? p2_fwd_tag : ram_tag_a_rdata;
  wire [WAYS*TW_W-1:0] p2_tag_b_word = p2_fwd ? p2_fwd_tag : ram_tag_b_rdata;
  wire [WAYS*SW_W-1:0] p2_state_word = p2_fwd ? p2_fwd_state : ram_state_rdata;
  wire [     PW_W-1:0] p2_plru_word = p2_fwd ? p2_fwd_plru : ram_plru_rdata;

  // P2 decode and compare
  wire [WAYS*TD_W-1:0] p2_tagw;
  wire [WAYS*SD_W-1:0] p2_statew;
  wire [     WAYS-1:0] p2_hitv;
  wire [   2*WAYS-1:0] p2_class;
  wire [     WAYS-1:0] p2_tag_fix;
  wire [     WAYS-1:0] p2_tag_ue;
  wire [     WAYS-1:0] p2_state_ce;
  wire [     WAYS-1:0] p2_state_ue_valid;
  wire [     WAYS-1:0] p2_state_ue_free;
  wire [     WAYS-1:0] p2_err;
  wire [   3*WAYS-1:0] p2_err_word;
  wire [   8*WAYS-1:0] p2_err_syn;

  generate
    for (gi = 0; gi < WAYS; gi = gi + 1) begin : g_way
      vh_sf_way #(
          .TAG_W(TAG_W),
          .TC_W (TC_W),
          .SD_W (SD_W),
          .SC_W (SC_W)
      ) u_way (
          .way_tag_a(p2_tag_a_word[gi*TW_W+:TW_W]),
          .way_tag_b(p2_tag_b_word[gi*TW_W+:TW_W]),
          .way_state(p2_state_word[gi*SW_W+:SW_W]),
          .way_look_tag(p2_sla[36:SET_W]),
          .way_check(p2_check),
          .way_tagw(p2_tagw[gi*TD_W+:TD_W]),
          .way_statew(p2_statew[gi*SD_W+:SD_W]),
          .way_hit(p2_hitv[gi]),
          .way_class(p2_class[gi*2+:2]),
          .way_tag_fix(p2_tag_fix[gi]),
          .way_tag_ue(p2_tag_ue[gi]),
          .way_state_ce(p2_state_ce[gi]),
          .way_state_ue_valid(p2_state_ue_valid[gi]),
          .way_state_ue_free(p2_state_ue_free[gi]),
          .way_err(p2_err[gi]),
          .way_err_word(p2_err_word[gi*3+:3]),
          .way_err_syn(p2_err_syn[gi*8+:8])
      );
    end
  endgenerate

  wire [PD_W-1:0] p2_plru_data;
  wire p2_plru_ce_raw;
  wire p2_plru_ue_raw;
  wire [PC_W-1:0] p2_plru_syn;

  vh_secded_dec #(
      .DW(PD_W),
      .CW(PC_W)
  ) u_dec_plru (
      .dec_data_i(p2_plru_word[PD_W-1:0]),
      .dec_check_i(p2_plru_word[PW_W-1:PD_W]),
      .dec_data_o(p2_plru_data),
      .dec_ce_o(p2_plru_ce_raw),
      .dec_ue_o(p2_plru_ue_raw),
      .dec_syndrome_o(p2_plru_syn)
  );

  wire p2_plru_err = p2_check && (p2_plru_ce_raw || p2_plru_ue_raw);

  // P3 and P4
  wire bi_look_hit;
  wire bi_look_free_any;
  wire [2:0] bi_look_free_idx;
  wire [VH_GEN_W-1:0] bi_look_free_gen;
  wire bi_look_free_clean;
  wire [31:0] bi_look_free_owed;
  wire bi_look_free_moved;
  wire bi_look_miss;
  wire bi_look_reinstall;
  wire bi_look_reinstall_own;
  wire [2:0] bi_look_reinstall_idx;
  wire [VH_GEN_W-1:0] bi_look_reinstall_gen;
  wire bi_look_own_valid;
  wire [31:0] bi_look_own_owed;
  wire bi_look_own_miss;
  wire [31:0] bi_look_reinstall_vec;
  wire [TAG_W-1:0] bi_look_reinstall_tag;
  wire [VH_SF_STATE_W-1:0] bi_look_reinstall_state;
  wire [VH_CORE_W-1:0] bi_look_reinstall_owner;
  wire bi_look_re_ok;
  wire bi_ins_valid;
  wire [2:0] bi_ins_idx;
  wire [VH_GEN_W-1:0] bi_ins_gen;
  wire [TAG_W-1:0] bi_ins_tag;
  wire [31:0] bi_ins_vec;
  wire [VH_SF_STATE_W-1:0] bi_ins_state;
  wire [VH_CORE_W-1:0] bi_ins_owner;
  wire [VH_NODE_W-1:0] bi_ins_node;
  wire bi_re_done;
  wire [2:0] bi_re_idx;
  wire bi_ev_timeout;
  wire bi_ev_uncontained;
  wire [2:0] bi_ev_idx;
  wire [41:0] bi_ev_line;
  wire bi_ev_ready;
  wire p4_we;
  wire [SET_W-1:0] p4_set;
  wire [WAYS*TW_W-1:0] p4_tag_wdata;
  wire [WAYS*SW_W-1:0] p4_state_wdata;
  wire [PW_W-1:0] p4_plru_wdata;

  vh_sf_pipe #(
      .SET_W(SET_W),
      .TAG_W(TAG_W),
      .TC_W (TC_W),
      .SD_W (SD_W),
      .SC_W (SC_W),
      .WAYS (WAYS),
      .PC_W (PC_W)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(strap_slice_idx),
      .pipe_p2_valid(p2_valid),
      .pipe_p2_kind(p2_kind),
      .pipe_p2_sla(p2_sla),
      .dir_p2_pin_sf(dir_p2_pin_sf),
      .pipe_p2_tagw(p2_tagw),
      .pipe_p2_statew(p2_statew),
      .pipe_p2_hitv(p2_hitv),
      .pipe_p2_class(p2_class),
      .pipe_p2_tag_fix(p2_tag_fix),
      .pipe_p2_tag_ue(p2_tag_ue),
      .pipe_p2_state_ce(p2_state_ce),
      .pipe_p2_state_ue_valid(p2_state_ue_valid),
      .pipe_p2_state_ue_free(p2_state_ue_free),
      .pipe_p2_plru(p2_plru_data),
      .pipe_p2_plru_ue(p2_plru_ue_raw),
      .pipe_p2_plru_err(p2_plru_err),
      .pipe_p2_plru_syn(p2_plru_syn),
      .pipe_p2_err(p2_err),
      .pipe_p2_err_word(p2_err_word),
      .pipe_p2_err_syn(p2_err_syn),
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
      .pipe_look_hit(bi_look_hit),
      .pipe_look_free_any(bi_look_free_any),
      .pipe_look_free_idx(bi_look_free_idx),
      .pipe_look_free_gen(bi_look_free_gen),
      .pipe_look_free_clean(bi_look_free_clean),
      .pipe_look_free_owed(bi_look_free_owed),
      .pipe_look_free_moved(bi_look_free_moved),
      .pipe_look_miss(bi_look_miss),
      .pipe_look_reinstall(bi_look_reinstall),
      .pipe_look_reinstall_own(bi_look_reinstall_own),
      .pipe_look_reinstall_idx(bi_look_reinstall_idx),
      .pipe_look_reinstall_gen(bi_look_reinstall_gen),
      .pipe_look_own_valid(bi_look_own_valid),
      .pipe_look_own_owed(bi_look_own_owed),
      .pipe_look_own_miss(bi_look_own_miss),
      .pipe_look_reinstall_vec(bi_look_reinstall_vec),
      .pipe_look_reinstall_tag(bi_look_reinstall_tag),
      .pipe_look_reinstall_state(bi_look_reinstall_state),
      .pipe_look_reinstall_owner(bi_look_reinstall_owner),
      .pipe_p4_re_tag(sf_p4_re_tag),
      .pipe_look_re_ok(bi_look_re_ok),
      .pipe_ins_valid(bi_ins_valid),
      .pipe_ins_idx(bi_ins_idx),
      .pipe_ins_gen(bi_ins_gen),
      .pipe_ins_tag(bi_ins_tag),
      .pipe_ins_vec(bi_ins_vec),
      .pipe_ins_state(bi_ins_state),
      .pipe_ins_owner(bi_ins_owner),
      .pipe_ins_node(bi_ins_node),
      .pipe_re_done(bi_re_done),
      .pipe_re_idx(bi_re_idx),
      .pipe_bi_timeout(bi_ev_timeout),
      .pipe_bi_uncontained(bi_ev_uncontained),
      .pipe_bi_idx(bi_ev_idx),
      .pipe_bi_line(bi_ev_line),
      .pipe_bi_ready(bi_ev_ready),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_kind(dir_p4_kind),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_sf_op(dir_p4_sf_op),
      .dir_p4_sf_state(dir_p4_sf_state),
      .dir_p4_sf_owner(dir_p4_sf_owner),
      .dir_p4_sf_sharers(dir_p4_sf_sharers),
      .dir_p4_sf_unconfirmed(dir_p4_sf_unconfirmed),
      .pipe_p4_we(p4_we),
      .pipe_p4_set(p4_set),
      .pipe_p4_tag_wdata(p4_tag_wdata),
      .pipe_p4_state_wdata(p4_state_wdata),
      .pipe_p4_plru_wdata(p4_plru_wdata),
      .sf_ev_valid(sf_ev_valid),
      .sf_ev_class(sf_ev_class),
      .sf_ev_addr(sf_ev_addr),
      .sf_ev_node(sf_ev_node),
      .sf_ev_info(sf_ev_info),
      .sf_ev_cnt(sf_ev_cnt),
      .sf_perf_evict(sf_perf_evict)
  );

  // P5 write, from registers because every write data bit drives a macro in each row of both tag
  // copies
  reg p5_we;
  reg [SET_W-1:0] p5_set;
  reg [WAYS*TW_W-1:0] p5_tag_wdata;
  reg [WAYS*SW_W-1:0] p5_state_wdata;
  reg [PW_W-1:0] p5_plru_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_we <= 1'b0;
    end else begin
      p5_we <= p4_we;
    end
  end

  // The forward compare has its own copy of the write set, away from the macro address pins.
  // Loading it only for a write also stops synthesis from merging it back into p5_set.
  always @(posedge clk) begin
    if (p4_we) p5_fwd_set <= p4_set;
  end

  always @(posedge clk) begin
    p5_set <= p4_set;
    p5_tag_wdata <= p4_tag_wdata;
    p5_state_wdata <= p4_state_wdata;
    p5_plru_wdata <= p4_plru_wdata;
  end

  assign ram_we = p5_we;
  assign ram_waddr = p5_set;
  assign ram_tag_wdata = p5_tag_wdata;
  assign ram_state_wdata = p5_state_wdata;
  assign ram_plru_wdata = p5_plru_wdata;

  // Back-invalidation buffer
  wire bi_pass_valid = dir_p4_valid && (dir_p4_kind == VH_OPK_BIA);
  wire bi_repass_valid = dir_p4_valid && (dir_p4_kind == VH_OPK_BIR);

  vh_sf_bi #(
      .SET_W(SET_W)
  ) u_bi (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(strap_slice_idx),
      .fence_cores(fence_nodes[`VH_CORE_N-1:0]),
      .trk_tick(trk_tick),
      .cfg_bi_timeout(cfg_bi_timeout),
      .bi_ev_ready(bi_ev_ready),
      .bi_look_p1_sla(dir_p1_sla),
      .bi_look_re_ok(bi_look_re_ok),
      .bi_look_hit(bi_look_hit),
      .bi_look_free_any(bi_look_free_any),
      .bi_look_free_idx(bi_look_free_idx),
      .bi_look_free_gen(bi_look_free_gen),
      .bi_look_free_clean(bi_look_free_clean),
      .bi_look_free_owed(bi_look_free_owed),
      .bi_look_free_moved(bi_look_free_moved),
      .bi_look_miss(bi_look_miss),
      .bi_look_reinstall(bi_look_reinstall),
      .bi_look_reinstall_own(bi_look_reinstall_own),
      .bi_look_reinstall_idx(bi_look_reinstall_idx),
      .bi_look_reinstall_gen(bi_look_reinstall_gen),
      .bi_look_own_valid(bi_look_own_valid),
      .bi_look_own_owed(bi_look_own_owed),
      .bi_look_own_miss(bi_look_own_miss),
      .bi_look_reinstall_vec(bi_look_reinstall_vec),
      .bi_look_reinstall_tag(bi_look_reinstall_tag),
      .bi_look_reinstall_state(bi_look_reinstall_state),
      .bi_look_reinstall_owner(bi_look_reinstall_owner),
      .bi_ins_valid(bi_ins_valid),
      .bi_ins_idx(bi_ins_idx),
      .bi_ins_gen(bi_ins_gen),
      .bi_ins_tag(bi_ins_tag),
      .bi_ins_vec(bi_ins_vec),
      .bi_ins_state(bi_ins_state),
      .bi_ins_owner(bi_ins_owner),
      .bi_ins_node(bi_ins_node),
      .bi_pass_valid(bi_pass_valid),
      .bi_repass_valid(bi_repass_valid),
      .bi_pass_idx(dir_p4_bi),
      .bi_re_done(bi_re_done),
      .bi_re_idx(bi_re_idx),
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
      .ing_rsp_resp(ing_rsp_resp),
      .ing_rsp_wbpend(ing_rsp_wbpend),
      .sf_snp_owed_open(sf_snp_owed_open),
      .sf_snp_owed_gen(sf_snp_owed_gen),
      .sf_snp_owed_core(sf_snp_owed_core),
      .fence_nodes(fence_nodes),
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
      .bi_freed(sf_bi_freed),
      .bi_ev_timeout(bi_ev_timeout),
      .bi_ev_uncontained(bi_ev_uncontained),
      .bi_ev_idx(bi_ev_idx),
      .bi_ev_line(bi_ev_line),
      .snp_owner_ev_bi(snp_owner_ev_bi),
      .sf_owner_ev_line(sf_owner_ev_line)
  );

  // Only cores are snooped
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, fence_nodes[`VH_RQ_N-1:`VH_CORE_N], 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

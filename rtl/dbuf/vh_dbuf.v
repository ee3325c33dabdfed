// Line buffers: two beats for each of the 64 trackers and 8 back-invalidation entries, held
// in two 1R1W halves so that two writes can land per cycle. Writer data (with strobes) and
// fill data of a beat live in opposite halves, and a read merges them byte by byte, so a
// partial write never needs a read-modify-write. Inbound DAT is taken only from the node
// that the arm names. Inbound DAT and LLC returns are never refused; memory returns and ALU
// writes wait when both halves are taken.
`include "vh_widths.vh"

module vh_dbuf (
    input wire clk,
    input wire rst_n,

    // Inbound DAT
    input wire                 ing_dat_valid,
    input wire [`VH_DAT_W-1:0] ing_dat_flit,

    // Arms, clears and closes
    input wire                  trk_dbuf_arm_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_arm_trk,
    input wire [ `VH_GEN_W-1:0] trk_dbuf_arm_gen,
    input wire [           1:0] trk_dbuf_arm_kind,
    input wire [`VH_NODE_W-1:0] trk_dbuf_arm_node,
    input wire                  trk_dbuf_clr_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_clr_trk,
    input wire                  sf_dbuf_arm_valid,
    input wire [  `VH_BI_W-1:0] sf_dbuf_arm_bi,
    input wire [ `VH_GEN_W-1:0] sf_dbuf_arm_gen,
    input wire [`VH_NODE_W-1:0] sf_dbuf_arm_node,
    input wire                  trk_dbuf_close_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_close_trk,
    input wire                  trk_dbuf_tmo_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_tmo_trk,
    input wire                  sf_dbuf_close_valid,
    input wire [  `VH_BI_W-1:0] sf_dbuf_close_bi,

    // Memory reads into a buffer and their detach at a timeout
    input wire                 dir_p4_mem_rd_valid,
    input wire [`VH_TRK_W-1:0] dir_p4_mem_rd_trk,
    input wire [`VH_DST_W-1:0] dir_p4_mem_rd_dst,

    // Tracker buffers that a fenced pass writes to the LLC with every chunk poisoned
    input wire                 dir_p4_poison_valid,
    input wire [`VH_TRK_W-1:0] dir_p4_poison_trk,

    input wire                 trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,

    // LLC returns
    input wire                  lld_rtn_valid,
    input wire [ `VH_DST_W-1:0] lld_rtn_dst,
    input wire [ `VH_BUF_W-1:0] lld_rtn_idx,
    input wire                  lld_rtn_beat,
    // Beats carry their own beat number, so the last flags are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                  lld_rtn_last,
    input wire                  mem_rtn_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_BEAT_W-1:0] lld_rtn_data,
    input wire [ `VH_PSN_W-1:0] lld_rtn_poison,

    // Memory returns
    input  wire                      mem_rtn_valid,
    input  wire [     `VH_DST_W-1:0] mem_rtn_dst,
    input  wire [     `VH_TRK_W-1:0] mem_rtn_trk,
    input  wire                      mem_rtn_beat,
    input  wire [    `VH_BEAT_W-1:0] mem_rtn_data,
    input  wire [     `VH_PSN_W-1:0] mem_rtn_poison,
    input  wire                      mem_rtn_served,
    input  wire [  `VH_AXI_ID_W-1:0] mem_rtn_rid,
    input  wire [`VH_AXI_RESP_W-1:0] mem_rtn_rresp,
    input  wire [    `VH_LINE_W-1:0] mem_rtn_line,
    output wire                      dbuf_mem_rtn_ready,
    output wire                      dbuf_lld_hold,

    // Read ports
    input  wire                 lld_dbuf_rd_valid,
    input  wire [`VH_BUF_W-1:0] lld_dbuf_rd_buf,
    input  wire                 lld_dbuf_rd_beat,
    input  wire                 mem_dbuf_rd_valid,
    input  wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    input  wire                 mem_dbuf_rd_beat,
    input  wire                 cmp_dbuf_rd_valid,
    input  wire [`VH_TRK_W-1:0] cmp_dbuf_rd_trk,
    input  wire                 cmp_dbuf_rd_beat,
    input  wire                 amo_dbuf_rd_valid,
    input  wire [`VH_TRK_W-1:0] amo_dbuf_rd_trk,
    input  wire                 amo_dbuf_rd_beat,
    output wire                 dbuf_lld_rd_ready,
    output wire                 dbuf_mem_rd_ready,
    output wire                 dbuf_cmp_rd_ready,
    output wire                 dbuf_amo_rd_ready,

    // ALU writes
    input  wire                  amo_dbuf_wr_valid,
    input  wire [ `VH_TRK_W-1:0] amo_dbuf_wr_trk,
    input  wire                  amo_dbuf_wr_beat,
    input  wire [`VH_BEAT_W-1:0] amo_dbuf_wr_data,
    input  wire [ `VH_PSN_W-1:0] amo_dbuf_wr_poison,
    output wire                  dbuf_amo_wr_ready,

    // Done
    output wire                 dbuf_trk_done_valid,
    output wire [`VH_TRK_W-1:0] dbuf_trk_done_trk,
    output wire                 dbuf_trk_done_inval,
    output wire                 dbuf_trk_done_pdirty,
    output wire                 dbuf_trk_done_poison,
    output wire                 dbuf_sf_done_valid,
    output wire [ `VH_BI_W-1:0] dbuf_sf_done_bi,
    output wire                 dbuf_sf_done_pdirty,
    output wire                 dbuf_sf_done_closed,

    // Read data
    output wire [   `VH_BEAT_W-1:0] dbuf_rd_data,
    output wire [     `VH_BE_W-1:0] dbuf_rd_be,
    output wire [    `VH_PSN_W-1:0] dbuf_rd_poison,
    output wire                     dbuf_lld_rd_rvalid,
    output wire                     dbuf_mem_rd_rvalid,
    output wire                     dbuf_cmp_rd_rvalid,
    output wire                     dbuf_amo_rd_rvalid,
    output wire [2*`VH_CHUNK_W-1:0] dbuf_amo_opnd_data,
    output wire [              1:0] dbuf_amo_opnd_poison,

    // RAS
    output reg                     dbuf_ev_valid,
    output reg [     `VH_EV_W-1:0] dbuf_ev_class,
    output reg [     `VH_PA_W-1:0] dbuf_ev_addr,
    output reg [   `VH_NODE_W-1:0] dbuf_ev_node,
    output reg [`VH_EV_INFO_W-1:0] dbuf_ev_info,
    output reg [     `VH_EV_N-1:0] dbuf_ev_cnt,

    // Data owed after a timeout, and the fence that ends it
    input  wire                               ing_rsp_valid,
    input  wire [              `VH_RSP_W-1:0] ing_rsp_flit,
    input  wire [               `VH_RQ_N-1:0] fence_nodes,
    input  wire                               fence_new_valid,
    input  wire [             `VH_NODE_W-1:0] fence_new_node,
    output wire [              `VH_TRK_N-1:0] dbuf_trk_owed,
    output wire [           `VH_BI_USE_N-1:0] dbuf_sf_owed_use,
    output wire [`VH_BI_USE_N*`VH_CORE_W-1:0] dbuf_sf_owed_core,
    output wire [               `VH_RQ_N-1:0] dbuf_fence_owed
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_dbuf.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Inbound queue head
  wire iq_valid;
  wire [BA_W-1:0] iq_addr;
  wire [1:0] iq_wkind;
  wire [VH_BEAT_W-1:0] iq_data;
  wire [VH_PSN_W-1:0] iq_poison;
  wire [VH_BE_W-1:0] iq_be;
  wire iq_arm_kept;
  wire iq_pop;

  // Clears and closes
  wire [VH_BUF_N-1:0] clr_dec;
  wire [BEAT_N-1:0] close_wr_beat;
  wire [BEAT_N-1:0] close_fill_beat;
  wire op_close_valid;

  // Strays and stale drops
  wire in_stray;
  wire [VH_NODE_W-1:0] stray_node;
  wire [VH_EV_INFO_W-1:0] stray_info;
  wire late_report;
  wire late_drop;
  wire [VH_NODE_W-1:0] late_node;
  wire [VH_EV_INFO_W-1:0] late_info;

  // Debts left by closes
  wire owe_wr_valid;
  wire owe_snp_valid;
  wire [VH_TRK_W-1:0] owe_trk;
  wire [VH_NODE_W-1:0] owe_wr_node;
  wire [VH_GEN_W-1:0] owe_wr_gen;
  wire [1:0] owe_wr_miss;
  wire [VH_NODE_W-1:0] owe_snp_node;
  wire [VH_GEN_W-1:0] owe_snp_gen;
  wire [1:0] owe_snp_miss;
  wire owe_bi_valid;
  wire [VH_BI_W-1:0] owe_bi;
  wire [VH_NODE_W-1:0] owe_bi_node;
  wire [VH_GEN_W-1:0] owe_bi_gen;
  wire [1:0] owe_bi_miss;
  wire mem_late;

  // Write ports, beat state and queued memory beats
  wire [1:0] wr_en;
  wire [2*BA_W-1:0] wr_addr;
  wire [2*VH_BBEAT_CW-1:0] wr_code;
  wire [BEAT_N-1:0] bs_wr;
  wire [BEAT_N-1:0] bs_wr_half;
  wire [BEAT_N-1:0] bs_wr_full;
  wire [BEAT_N-1:0] bs_fill;
  wire [BEAT_N-1:0] bs_fill_half;
  wire [BEAT_N-1:0] bs_wr_psn;
  wire [BEAT_N-1:0] bs_fill_psn;
  wire mq_valid;
  wire [1:0] mq_level;
  wire [BA_W-1:0] mq_head_addr;
  wire [BA_W-1:0] mq_tail_addr;

  // ECC events
  wire ev_ue;
  wire ev_ce;
  wire [VH_EV_INFO_W-1:0] ev_ue_info;
  wire [VH_EV_INFO_W-1:0] ev_ce_info;

  vh_dbuf_arm u_arm (
      .clk(clk),
      .rst_n(rst_n),
      .ing_dat_valid(ing_dat_valid),
      .ing_dat_flit(ing_dat_flit),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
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
      .iq_valid(iq_valid),
      .iq_addr(iq_addr),
      .iq_wkind(iq_wkind),
      .iq_data(iq_data),
      .iq_poison(iq_poison),
      .iq_be(iq_be),
      .iq_arm_kept(iq_arm_kept),
      .iq_pop(iq_pop),
      .clr_dec(clr_dec),
      .close_wr_beat(close_wr_beat),
      .close_fill_beat(close_fill_beat),
      .op_close_valid(op_close_valid),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .dbuf_trk_done_inval(dbuf_trk_done_inval),
      .dbuf_trk_done_pdirty(dbuf_trk_done_pdirty),
      .dbuf_trk_done_poison(dbuf_trk_done_poison),
      .dbuf_sf_done_valid(dbuf_sf_done_valid),
      .dbuf_sf_done_bi(dbuf_sf_done_bi),
      .dbuf_sf_done_pdirty(dbuf_sf_done_pdirty),
      .dbuf_sf_done_closed(dbuf_sf_done_closed),
      .in_stray(in_stray),
      .stray_node(stray_node),
      .stray_info(stray_info),
      .late_report(late_report),
      .late_drop(late_drop),
      .late_node(late_node),
      .late_info(late_info),
      .owe_wr_valid(owe_wr_valid),
      .owe_snp_valid(owe_snp_valid),
      .owe_trk(owe_trk),
      .owe_wr_node(owe_wr_node),
      .owe_wr_gen(owe_wr_gen),
      .owe_wr_miss(owe_wr_miss),
      .owe_snp_node(owe_snp_node),
      .owe_snp_gen(owe_snp_gen),
      .owe_snp_miss(owe_snp_miss),
      .owe_bi_valid(owe_bi_valid),
      .owe_bi(owe_bi),
      .owe_bi_node(owe_bi_node),
      .owe_bi_gen(owe_bi_gen),
      .owe_bi_miss(owe_bi_miss)
  );

  vh_dbuf_owe u_owe (
      .clk(clk),
      .rst_n(rst_n),
      .owe_wr_valid(owe_wr_valid),
      .owe_snp_valid(owe_snp_valid),
      .owe_trk(owe_trk),
      .owe_wr_node(owe_wr_node),
      .owe_wr_gen(owe_wr_gen),
      .owe_wr_miss(owe_wr_miss),
      .owe_snp_node(owe_snp_node),
      .owe_snp_gen(owe_snp_gen),
      .owe_snp_miss(owe_snp_miss),
      .owe_bi_valid(owe_bi_valid),
      .owe_bi(owe_bi),
      .owe_bi_node(owe_bi_node),
      .owe_bi_gen(owe_bi_gen),
      .owe_bi_miss(owe_bi_miss),
      .ing_dat_valid(ing_dat_valid),
      .ing_dat_flit(ing_dat_flit),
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

  vh_dbuf_place u_place (
      .clk(clk),
      .rst_n(rst_n),
      .iq_valid(iq_valid),
      .iq_addr(iq_addr),
      .iq_wkind(iq_wkind),
      .iq_data(iq_data),
      .iq_poison(iq_poison),
      .iq_be(iq_be),
      .iq_arm_kept(iq_arm_kept),
      .iq_pop(iq_pop),
      .clr_dec(clr_dec),
      .close_wr_beat(close_wr_beat),
      .close_fill_beat(close_fill_beat),
      .trk_dbuf_close_valid(trk_dbuf_close_valid),
      .trk_dbuf_close_trk(trk_dbuf_close_trk),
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
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .dbuf_mem_rtn_ready(dbuf_mem_rtn_ready),
      .mem_late(mem_late),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .amo_dbuf_wr_data(amo_dbuf_wr_data),
      .amo_dbuf_wr_poison(amo_dbuf_wr_poison),
      .dbuf_amo_wr_ready(dbuf_amo_wr_ready),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_code(wr_code),
      .bs_wr(bs_wr),
      .bs_wr_half(bs_wr_half),
      .bs_wr_full(bs_wr_full),
      .bs_fill(bs_fill),
      .bs_fill_half(bs_fill_half),
      .bs_wr_psn(bs_wr_psn),
      .bs_fill_psn(bs_fill_psn),
      .mq_valid(mq_valid),
      .mq_level(mq_level),
      .mq_head_addr(mq_head_addr),
      .mq_tail_addr(mq_tail_addr),
      .dbuf_lld_hold(dbuf_lld_hold)
  );

  vh_dbuf_read u_read (
      .clk(clk),
      .rst_n(rst_n),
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
      .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
      .dbuf_amo_rd_ready(dbuf_amo_rd_ready),
      .amo_dbuf_wr_valid(amo_dbuf_wr_valid),
      .amo_dbuf_wr_trk(amo_dbuf_wr_trk),
      .amo_dbuf_wr_beat(amo_dbuf_wr_beat),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_code(wr_code),
      .bs_wr(bs_wr),
      .bs_wr_half(bs_wr_half),
      .bs_wr_full(bs_wr_full),
      .bs_fill(bs_fill),
      .bs_fill_half(bs_fill_half),
      .bs_wr_psn(bs_wr_psn),
      .bs_fill_psn(bs_fill_psn),
      .mq_valid(mq_valid),
      .mq_level(mq_level),
      .mq_head_addr(mq_head_addr),
      .mq_tail_addr(mq_tail_addr),
      .iq_pop(iq_pop),
      .iq_arm_kept(iq_arm_kept),
      .iq_wkind(iq_wkind),
      .iq_opnd_trk(iq_addr[VH_TRK_W:1]),
      .iq_opnd_data(iq_data[2*VH_CHUNK_W-1:0]),
      .iq_opnd_poison(iq_poison[1:0]),
      .op_close_valid(op_close_valid),
      .trk_dbuf_close_trk(trk_dbuf_close_trk),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_lld_rd_rvalid(dbuf_lld_rd_rvalid),
      .dbuf_mem_rd_rvalid(dbuf_mem_rd_rvalid),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_amo_rd_rvalid(dbuf_amo_rd_rvalid),
      .dbuf_amo_opnd_data(dbuf_amo_opnd_data),
      .dbuf_amo_opnd_poison(dbuf_amo_opnd_poison),
      .ev_ue(ev_ue),
      .ev_ce(ev_ce),
      .ev_ue_info(ev_ue_info),
      .ev_ce_info(ev_ce_info)
  );

  // Events are counted in their own cycle. Several can come in one cycle, so they wait for the
  // log in a queue, in the order of the table below within a cycle, and one is offered per
  // cycle. An event that finds every entry taken is only counted.
  localparam EV_N = 5;
  localparam EV_REC_W = VH_EV_W + VH_LINE_W + VH_NODE_W + VH_EV_INFO_W;
  localparam EVQ_DEPTH = 8;
  localparam EVQ_AW = 3;
  localparam EVQ_POS_W = 4;

  wire [EV_N-1:0] ev_new = {ev_ce, mem_late, late_drop, in_stray, ev_ue};
  reg [EV_REC_W-1:0] ev_rec[0:EV_N-1];

  always @* begin
    ev_rec[0] = {VH_EV_BUF_UE, {VH_LINE_W{1'b0}}, {VH_NODE_W{1'b0}}, ev_ue_info};
    ev_rec[1] = {VH_EV_DAT_STRAY, {VH_LINE_W{1'b0}}, stray_node, stray_info};
    ev_rec[2] = {VH_EV_DAT_STRAY, {VH_LINE_W{1'b0}}, late_node, late_info};
    ev_rec[3] = {
      VH_EV_AXI_LATE,
      mem_rtn_line,
      {VH_NODE_W{1'b0}},
      mem_rtn_trk,
      mem_rtn_rid,
      mem_rtn_rresp,
      mem_rtn_beat,
      mem_rtn_served
    };
    ev_rec[4] = {VH_EV_BUF_CE, {VH_LINE_W{1'b0}}, {VH_NODE_W{1'b0}}, ev_ce_info};
  end

  // Event queue. Position 0 is offered this cycle, and position p lands p entries past the head.
  reg [EV_REC_W-1:0] evq_mem[0:EVQ_DEPTH-1];
  reg [EVQ_AW-1:0] evq_head;
  reg [EVQ_AW:0] evq_level;
  reg [EVQ_POS_W-1:0] ev_pos[0:EV_N-1];
  reg [EVQ_POS_W-1:0] ev_total;
  reg [EV_REC_W-1:0] ev_first;
  integer v;

  always @* begin
    ev_total = {{(EVQ_POS_W - EVQ_AW - 1) {1'b0}}, evq_level};
    for (v = 0; v < EV_N; v = v + 1) begin
      ev_pos[v] = ev_total;
      ev_total  = ev_total + {{(EVQ_POS_W - 1) {1'b0}}, ev_new[v]};
    end
  end

  always @* begin
    ev_first = evq_mem[evq_head];
    if (evq_level == {(EVQ_AW + 1) {1'b0}}) begin
      for (v = EV_N - 1; v >= 0; v = v - 1) if (ev_new[v]) ev_first = ev_rec[v];
    end
  end

  wire ev_offer = ev_total != {EVQ_POS_W{1'b0}};
  wire ev_overflow = ev_total > EVQ_DEPTH + 1;
  wire [EVQ_POS_W-1:0] ev_kept = ev_overflow ? EVQ_DEPTH + 1 : ev_total;

  always @(posedge clk) begin
    for (v = 0; v < EV_N; v = v + 1) begin
      if (ev_new[v] && (ev_pos[v] != {EVQ_POS_W{1'b0}}) && (ev_pos[v] <= EVQ_DEPTH))
        evq_mem[evq_head+ev_pos[v][EVQ_AW-1:0]] <= ev_rec[v];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_head  <= {EVQ_AW{1'b0}};
      evq_level <= {(EVQ_AW + 1) {1'b0}};
    end else begin
      if (ev_offer) evq_head <= evq_head + {{(EVQ_AW - 1) {1'b0}}, 1'b1};
      evq_level <= ev_kept[EVQ_AW:0] - {{EVQ_AW{1'b0}}, ev_offer};
    end
  end

  // Offer and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_ev_valid <= 1'b0;
      dbuf_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      dbuf_ev_valid                <= ev_offer;
      dbuf_ev_cnt                  <= {VH_EV_N{1'b0}};
      dbuf_ev_cnt[VH_EV_BUF_UE]    <= ev_ue;
      dbuf_ev_cnt[VH_EV_BUF_CE]    <= ev_ce;
      dbuf_ev_cnt[VH_EV_DAT_STRAY] <= in_stray || late_report;
      dbuf_ev_cnt[VH_EV_AXI_LATE]  <= mem_late;
    end
  end

  always @(posedge clk) begin
    dbuf_ev_class <= ev_first[EV_REC_W-1-:VH_EV_W];
    dbuf_ev_addr  <= {ev_first[VH_NODE_W+VH_EV_INFO_W+:VH_LINE_W], {VH_LINE_LSB{1'b0}}};
    dbuf_ev_node  <= ev_first[VH_EV_INFO_W+:VH_NODE_W];
    dbuf_ev_info  <= ev_first[VH_EV_INFO_W-1:0];
  end

endmodule

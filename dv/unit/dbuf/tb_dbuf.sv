// Line buffer and completion generator testbench
module tb_dbuf;

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [6:0] HOME_ID = 7'd70;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n;
  int   cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic ing_dat_valid;
  logic [VH_DAT_W-1:0] ing_dat_flit;
  logic trk_dbuf_arm_valid;
  logic [5:0] trk_dbuf_arm_trk;
  logic [1:0] trk_dbuf_arm_gen;
  logic [1:0] trk_dbuf_arm_kind;
  logic [6:0] trk_dbuf_arm_node;
  logic trk_dbuf_clr_valid;
  logic [5:0] trk_dbuf_clr_trk;
  logic sf_dbuf_arm_valid;
  logic [2:0] sf_dbuf_arm_bi;
  logic [1:0] sf_dbuf_arm_gen;
  logic [6:0] sf_dbuf_arm_node;
  logic trk_dbuf_close_valid;
  logic [5:0] trk_dbuf_close_trk;
  logic trk_dbuf_tmo_valid;
  logic [5:0] trk_dbuf_tmo_trk;
  logic sf_dbuf_close_valid;
  logic [2:0] sf_dbuf_close_bi;
  logic dir_p4_mem_rd_valid;
  logic [5:0] dir_p4_mem_rd_trk;
  logic [1:0] dir_p4_mem_rd_dst;
  logic trk_mem_detach_valid;
  logic [5:0] trk_mem_detach_trk;
  logic lld_rtn_valid;
  logic [1:0] lld_rtn_dst;
  logic [6:0] lld_rtn_idx;
  logic lld_rtn_beat;
  logic lld_rtn_last;
  logic [255:0] lld_rtn_data;
  logic [3:0] lld_rtn_poison;
  logic lld_cmp_book_valid;
  logic lld_cmp_unbook_valid;
  logic mem_rtn_valid;
  logic amo_dbuf_wr_valid;
  logic [5:0] amo_dbuf_wr_trk;
  logic amo_dbuf_wr_beat;
  logic [255:0] amo_dbuf_wr_data;
  logic [3:0] amo_dbuf_wr_poison;
  logic [1:0] mem_rtn_dst;
  logic [5:0] mem_rtn_trk;
  logic mem_rtn_beat;
  logic mem_rtn_last;
  logic [255:0] mem_rtn_data;
  logic [3:0] mem_rtn_poison;
  logic mem_rtn_served;
  logic [5:0] mem_rtn_rid;
  logic [1:0] mem_rtn_rresp;
  logic [41:0] mem_rtn_line;
  logic lld_dbuf_rd_valid;
  logic [6:0] lld_dbuf_rd_buf;
  logic lld_dbuf_rd_beat;
  logic mem_dbuf_rd_valid;
  logic [6:0] mem_dbuf_rd_buf;
  logic mem_dbuf_rd_beat;
  logic ing_err_valid;
  logic [4:0] ing_err_opc;
  logic [6:0] ing_err_src;
  logic [7:0] ing_err_txnid;
  logic arb_cmp_rsp_valid;
  logic [3:0] arb_cmp_rsp_opc;
  logic [6:0] arb_cmp_rsp_tgt;
  logic [7:0] arb_cmp_rsp_txnid;
  logic [1:0] arb_cmp_rsp_qos;
  logic trk_cmp_rsp_valid;
  logic [3:0] trk_cmp_rsp_opc;
  logic [6:0] trk_cmp_rsp_tgt;
  logic [7:0] trk_cmp_rsp_txnid;
  logic [8:0] trk_cmp_rsp_htid;
  logic [2:0] trk_cmp_rsp_resp;
  logic [1:0] trk_cmp_rsp_err;
  logic trk_cmp_hdr_valid;
  logic [5:0] trk_cmp_hdr_trk;
  logic [6:0] trk_cmp_hdr_tgt;
  logic [7:0] trk_cmp_hdr_txnid;
  logic [8:0] trk_cmp_hdr_htid;
  logic [2:0] trk_cmp_hdr_resp;
  logic [1:0] trk_cmp_hdr_err;
  logic trk_cmp_dat_valid;
  logic [5:0] trk_cmp_dat_trk;
  logic trk_cmp_dat_src;
  logic trk_cmp_dat_poison;
  logic egr_cmp_rsp_ready;
  logic egr_cmp_dat_ready;
  logic ing_rsp_valid;
  logic [VH_RSP_W-1:0] ing_rsp_flit;
  logic dir_p4_poison_valid;
  logic [5:0] dir_p4_poison_trk;
  wire [63:0] dbuf_trk_owed;
  wire [31:0] dbuf_sf_owed_use;

  wire dbuf_trk_done_valid;
  wire [5:0] dbuf_trk_done_trk;
  wire dbuf_trk_done_inval;
  wire dbuf_trk_done_pdirty;
  wire dbuf_trk_done_poison;
  wire dbuf_sf_done_valid;
  wire [2:0] dbuf_sf_done_bi;
  wire dbuf_sf_done_pdirty;
  wire dbuf_mem_rtn_ready;
  wire dbuf_lld_hold;
  wire dbuf_lld_rd_ready;
  wire dbuf_mem_rd_ready;
  wire dbuf_cmp_rd_ready;
  wire dbuf_lld_rd_rvalid;
  wire dbuf_mem_rd_rvalid;
  wire dbuf_cmp_rd_rvalid;
  wire [255:0] dbuf_rd_data;
  wire [31:0] dbuf_rd_be;
  wire [3:0] dbuf_rd_poison;
  wire dbuf_ev_valid;
  wire [VH_EV_W-1:0] dbuf_ev_class;
  wire [VH_EV_N-1:0] dbuf_ev_cnt;
  wire cmp_dbuf_rd_valid;
  wire [5:0] cmp_dbuf_rd_trk;
  wire cmp_dbuf_rd_beat;
  wire cmp_egr_rsp_valid;
  wire [VH_RSP_W-1:0] cmp_egr_rsp_flit;
  wire cmp_egr_dat_valid;
  wire [VH_DAT_W-1:0] cmp_egr_dat_flit;
  wire cmp_ing_err_ready;
  wire cmp_arb_rsp_ready;
  wire cmp_trk_rsp_ready;
  wire cmp_trk_dat_ready;
  wire cmp_lld_book_ready;
  wire cmp_mem_rtn_ready;
  wire cmp_trk_sent_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] cmp_trk_sent_trk;
  wire [VH_PA_W-1:0] dbuf_ev_addr;
  wire [VH_NODE_W-1:0] dbuf_ev_node;
  wire [VH_EV_INFO_W-1:0] dbuf_ev_info;
  wire dbuf_amo_rd_ready;
  wire dbuf_amo_rd_rvalid;
  wire dbuf_amo_wr_ready;
  wire [127:0] dbuf_amo_opnd_data;
  wire [1:0] dbuf_amo_opnd_poison;
  wire cmp_amo_rd_valid;
  wire [5:0] cmp_amo_rd_trk;
  /* verilator lint_on UNUSEDSIGNAL */

  vh_dbuf u_dbuf (
      .clk(clk),
      .rst_n(rst_n),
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
      .amo_dbuf_rd_valid(1'b0),
      .amo_dbuf_rd_trk(6'd0),
      .amo_dbuf_rd_beat(1'b0),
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
      .fence_nodes('0),
      .fence_new_valid(1'b0),
      .fence_new_node('0),
      .dbuf_trk_owed(dbuf_trk_owed),
      .dbuf_sf_owed_use(dbuf_sf_owed_use),
      .dbuf_sf_owed_core(),
      .dbuf_fence_owed()
  );

  vh_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .strap_node_id(HOME_ID),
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
      .mem_cmp_rd_dirty_valid(1'b0),
      .mem_cmp_rd_dirty_trk(6'd0),
      .egr_cmp_rsp_ready(egr_cmp_rsp_ready),
      .egr_cmp_dat_ready(egr_cmp_dat_ready),
      .dbuf_cmp_rd_ready(dbuf_cmp_rd_ready),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .amo_cmp_rd_rvalid(1'b0),
      .amo_cmp_rd_data(64'd0),
      .amo_cmp_rd_poison(1'b0),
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
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .cmp_amo_rd_valid(cmp_amo_rd_valid),
      .cmp_amo_rd_trk(cmp_amo_rd_trk)
  );

  // Reference model of one buffer beat
  typedef struct {
    bit wr;
    logic [255:0] wr_data;
    logic [31:0] wr_be;
    logic [3:0] wr_psn;
    bit fill;
    logic [255:0] fill_data;
    logic [3:0] fill_psn;
  } beat_model_t;

  beat_model_t model[72][2];

  function automatic void expect_beat(input beat_model_t m, output logic [255:0] d,
                                      output logic [31:0] be, output logic [3:0] p);
    for (int y = 0; y < 32; y++) begin
      if (m.wr && m.wr_be[y]) d[y*8+:8] = m.wr_data[y*8+:8];
      else if (m.fill) d[y*8+:8] = m.fill_data[y*8+:8];
      else d[y*8+:8] = 8'h00;
    end
    be = m.fill ? '1 : (m.wr ? m.wr_be : '0);
    for (int c = 0; c < 4; c++) begin
      if (m.wr && (&m.wr_be[c*8+:8])) p[c] = m.wr_psn[c];
      else p[c] = (m.fill & m.fill_psn[c]) | (m.wr & m.wr_psn[c]);
    end
  endfunction

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endtask

  // Monitors
  int done_cnt[64];
  logic [2:0] done_fq[64][$];
  logic [2:0] last_flags[64];
  int sf_done_cnt[8];
  logic sf_done_pdirty[8];
  int strays;
  logic [6:0] stray_nodes[$];
  logic [127:0] opnd_written[64];
  int late_beats;
  logic [57:0] late_recs[$];
  logic [22:0] stray_recs[$];
  int logged[32];

  // Event queue model: the events counted in a cycle join those waiting, one is offered, and
  // at most eight wait behind it. Stale drops are counted late, so the model is exact only
  // while none are dropped.
  int model_level;
  int model_offered;

  always @(posedge clk) begin
    if (rst_n) begin
      int total;
      total = model_level + int'(dbuf_ev_cnt[VH_EV_BUF_UE]) + int'(dbuf_ev_cnt[VH_EV_BUF_CE]) +
          int'(dbuf_ev_cnt[VH_EV_DAT_STRAY]) + int'(dbuf_ev_cnt[VH_EV_AXI_LATE]);
      if (total > 0) model_offered++;
      model_level = ((total > 9) ? 9 : total) - int'(total > 0);
    end
  end

  // Offered events against the queue rule, class by class: the events counted in a cycle join
  // the queue as BUF_UE, DAT_STRAY, AXI_LATE, BUF_CE, the oldest is offered in that same cycle,
  // and an event that finds eight waiting behind the one on offer is dropped. A stale drop is
  // offered a cycle before it is counted, so the check is on only while none can happen.
  bit order_check;
  int order_checked;
  logic [VH_EV_W-1:0] order_queue[$];

  always @(posedge clk) begin
    if (rst_n && order_check) begin
      automatic logic [VH_EV_W-1:0] counted[$];
      if (dbuf_ev_cnt[VH_EV_BUF_UE]) counted.push_back(VH_EV_BUF_UE);
      if (dbuf_ev_cnt[VH_EV_DAT_STRAY]) counted.push_back(VH_EV_DAT_STRAY);
      if (dbuf_ev_cnt[VH_EV_AXI_LATE]) counted.push_back(VH_EV_AXI_LATE);
      if (dbuf_ev_cnt[VH_EV_BUF_CE]) counted.push_back(VH_EV_BUF_CE);
      foreach (counted[i]) if (order_queue.size() < 9) order_queue.push_back(counted[i]);
      if (order_queue.size() == 0) begin
        if (dbuf_ev_valid)
          fail($sformatf("event order: class %0d offered with none waiting", dbuf_ev_class));
      end else begin
        if (!dbuf_ev_valid || dbuf_ev_class != order_queue[0])
          fail($sformatf(
               "event order: offered %0d class %0d, expected class %0d",
               dbuf_ev_valid,
               dbuf_ev_class,
               order_queue[0]
               ));
        void'(order_queue.pop_front());
        order_checked++;
      end
    end
  end

  int ce_events;
  int ue_events;
  int sent_cnt;
  logic [VH_DAT_W-1:0] dat_q[$];
  int dat_cycle_q[$];
  logic [VH_RSP_W-1:0] rsp_q[$];
  int lld_egr_cycle;

  // Placement corners reached
  int cov_two_writes;
  int cov_ing_wait;
  int cov_mem_wait;
  int cov_fill_dropped;
  int cov_merge_read;
  int max_iq;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dbuf.wr_en == 2'b11) cov_two_writes++;
      if (int'(u_dbuf.u_arm.iq_level) > max_iq) max_iq = int'(u_dbuf.u_arm.iq_level);
      if (u_dbuf.iq_valid && !u_dbuf.iq_pop) cov_ing_wait++;
      if (u_dbuf.mq_valid && !u_dbuf.u_place.mq_pop) cov_mem_wait++;
      if ((u_dbuf.u_place.place_drop & 3'b101) != 0) cov_fill_dropped++;
      if (u_dbuf.u_read.r1_valid && u_dbuf.u_read.use_wr && u_dbuf.u_read.use_fill)
        cov_merge_read++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dbuf_trk_done_valid) begin
        done_cnt[dbuf_trk_done_trk]++;
        done_fq[dbuf_trk_done_trk].push_back(
            {dbuf_trk_done_inval, dbuf_trk_done_pdirty, dbuf_trk_done_poison});
      end
      if (dbuf_sf_done_valid) begin
        sf_done_cnt[dbuf_sf_done_bi]++;
        sf_done_pdirty[dbuf_sf_done_bi] = dbuf_sf_done_pdirty;
      end
      if (dbuf_ev_cnt[VH_EV_DAT_STRAY]) strays++;
      if (dbuf_ev_valid && dbuf_ev_class == VH_EV_DAT_STRAY) begin
        stray_nodes.push_back(dbuf_ev_node);
        stray_recs.push_back({dbuf_ev_node, dbuf_ev_info});
      end
      if (u_dbuf.u_read.op_we) opnd_written[u_dbuf.u_read.iq_opnd_trk] = u_dbuf.u_read.iq_opnd_data;
      if (dbuf_ev_cnt[VH_EV_AXI_LATE]) late_beats++;
      if (dbuf_ev_valid && dbuf_ev_class == VH_EV_AXI_LATE)
        late_recs.push_back({dbuf_ev_addr[47:6], dbuf_ev_info});
      if (dbuf_ev_cnt[VH_EV_BUF_CE]) ce_events++;
      if (dbuf_ev_cnt[VH_EV_BUF_UE]) ue_events++;
      if (dbuf_ev_valid) logged[dbuf_ev_class]++;
      if (dbuf_ev_valid && !(dbuf_ev_class inside {VH_EV_BUF_UE, VH_EV_BUF_CE, VH_EV_DAT_STRAY,
                                                    VH_EV_AXI_LATE}))
        fail("logged class not raised by the line buffers");
      if (cmp_egr_dat_valid && egr_cmp_dat_ready) begin
        dat_q.push_back(cmp_egr_dat_flit);
        dat_cycle_q.push_back(cycle);
      end
      if (cmp_egr_rsp_valid && egr_cmp_rsp_ready) rsp_q.push_back(cmp_egr_rsp_flit);
      if (cmp_trk_sent_valid) sent_cnt++;
      if (lld_rtn_valid && lld_rtn_dst == VH_DST_EGR && lld_egr_cycle < 0) lld_egr_cycle = cycle;
    end
  end

  // Inbound DAT, LLC and memory drivers
  typedef struct {
    logic [1:0] dst;
    logic [6:0] idx;
    logic beat;
    logic [255:0] data;
    logic [3:0] psn;
  } rtn_t;

  mailbox #(logic [VH_DAT_W-1:0]) in_mb = new();
  mailbox #(rtn_t) lld_mb = new();
  mailbox #(rtn_t) mem_mb = new();
  int lld_driven[72];
  int mem_driven[72];
  int in_driven;

  always @(negedge clk) begin
    logic [VH_DAT_W-1:0] f;
    if (in_mb.try_get(f)) begin
      ing_dat_valid <= 1'b1;
      ing_dat_flit  <= f;
      in_driven++;
    end else ing_dat_valid <= 1'b0;
  end

  // LLC returns. A line into a buffer starts only while the line buffers do not hold LLC
  // reads, its second beat follows, and the beats return lld_latency cycles after their start
  // (4 in the slice, 0 for the directed tests written before the hold).
  int lld_latency;
  bit lld_second;
  rtn_t lld_pipe[$];
  int lld_due[$];
  int lld_hold_cycles;

  always @(negedge clk) begin
    rtn_t r;
    rtn_t next;
    if (lld_second && lld_mb.try_get(r)) begin
      lld_pipe.push_back(r);
      lld_due.push_back(cycle + lld_latency);
      lld_second = 1'b0;
    end else if (lld_mb.try_peek(r) && !(r.dst == VH_DST_BUF && dbuf_lld_hold)) begin
      void'(lld_mb.try_get(r));
      lld_pipe.push_back(r);
      lld_due.push_back(cycle + lld_latency);
      lld_second = !r.beat && lld_mb.try_peek(next) && next.idx == r.idx && next.beat;
    end else lld_second = 1'b0;
    if (dbuf_lld_hold) lld_hold_cycles++;

    if (lld_pipe.size() > 0 && lld_due[0] <= cycle) begin
      r = lld_pipe.pop_front();
      void'(lld_due.pop_front());
      lld_rtn_valid  <= 1'b1;
      lld_rtn_dst    <= r.dst;
      lld_rtn_idx    <= r.idx;
      lld_rtn_beat   <= r.beat;
      lld_rtn_last   <= r.beat;
      lld_rtn_data   <= r.data;
      lld_rtn_poison <= r.psn;
      lld_driven[r.idx]++;
    end else lld_rtn_valid <= 1'b0;
  end

  // Longest run of cycles in which the shared memory and ALU write slot was refused
  int shared_streak;
  int shared_worst;

  always @(posedge clk) begin
    if (rst_n && u_dbuf.u_place.cand_valid[2] && !u_dbuf.u_place.place[2]) begin
      shared_streak++;
      if (shared_streak > shared_worst) shared_worst = shared_streak;
    end else shared_streak = 0;
  end

  // Memory beats come every other cycle, or back to back while mem_fast is set
  bit mem_fast;

  initial begin
    rtn_t r;
    mem_rtn_valid = 1'b0;
    mem_fast = 1'b0;
    forever begin
      if (!mem_rtn_valid) begin
        mem_mb.get(r);
        @(negedge clk);
      end else if (!mem_mb.try_get(r)) begin
        mem_rtn_valid = 1'b0;
        continue;
      end
      mem_rtn_valid  = 1'b1;
      mem_rtn_dst    = r.dst;
      mem_rtn_trk    = r.idx[5:0];
      mem_rtn_beat   = r.beat;
      mem_rtn_last   = r.beat;
      mem_rtn_data   = r.data;
      mem_rtn_poison = r.psn;
      // The tag fields of a beat are taken from its data, so a log record can be checked
      // against the beat it stands for
      mem_rtn_rid    = r.data[5:0];
      mem_rtn_rresp  = r.data[7:6];
      mem_rtn_served = r.data[8];
      mem_rtn_line   = r.data[255:214];
      @(posedge clk);
      while (!((r.dst == VH_DST_BUF) ? dbuf_mem_rtn_ready : cmp_mem_rtn_ready)) @(posedge clk);
      mem_driven[r.idx]++;
      @(negedge clk);
      if (!mem_fast) mem_rtn_valid = 1'b0;
    end
  end

  // Control pulses share one process at a time
  semaphore ctl_sem = new(1);
  semaphore lld_rd_sem = new(1);
  semaphore mem_rd_sem = new(1);
  semaphore cmp_sem = new(1);
  semaphore issue_sem = new(1);

  // Memory read into a tracker buffer, as the directory issues it
  task automatic mem_issue(input int trk);
    issue_sem.get(1);
    @(negedge clk);
    dir_p4_mem_rd_valid = 1'b1;
    dir_p4_mem_rd_trk   = trk[5:0];
    dir_p4_mem_rd_dst   = VH_DST_BUF;
    @(negedge clk);
    dir_p4_mem_rd_valid = 1'b0;
    issue_sem.put(1);
  endtask

  task automatic mem_detach(input int trk);
    issue_sem.get(1);
    @(negedge clk);
    trk_mem_detach_valid = 1'b1;
    trk_mem_detach_trk   = trk[5:0];
    @(negedge clk);
    trk_mem_detach_valid = 1'b0;
    issue_sem.put(1);
  endtask

  task automatic ctl_clr(input int trk);
    ctl_sem.get(1);
    @(negedge clk);
    trk_dbuf_clr_valid = 1'b1;
    trk_dbuf_clr_trk   = trk[5:0];
    @(negedge clk);
    trk_dbuf_clr_valid = 1'b0;
    ctl_sem.put(1);
    model[trk][0].wr   = 0;
    model[trk][0].fill = 0;
    model[trk][1].wr   = 0;
    model[trk][1].fill = 0;
  endtask

  // Expected senders: a writer node 0 to 39 and a snooped core 0 to 31 per buffer
  function automatic logic [6:0] wr_node_of(input int buf_idx);
    return 7'((buf_idx * 5 + 3) % 40);
  endfunction

  function automatic logic [6:0] snp_node_of(input int buf_idx);
    return 7'((buf_idx * 7 + 1) % 32);
  endfunction

  task automatic ctl_arm(input int trk, input logic [1:0] gen, input logic [1:0] kind);
    ctl_sem.get(1);
    @(negedge clk);
    trk_dbuf_arm_valid = 1'b1;
    trk_dbuf_arm_trk   = trk[5:0];
    trk_dbuf_arm_gen   = gen;
    trk_dbuf_arm_kind  = kind;
    trk_dbuf_arm_node  = (kind == 2'd3) ? snp_node_of(trk) : wr_node_of(trk);
    @(negedge clk);
    trk_dbuf_arm_valid = 1'b0;
    ctl_sem.put(1);
  endtask

  function automatic logic [VH_DAT_W-1:0] dat_flit(
      input logic [2:0] opc, input logic [8:0] htid, input bit beat, input logic [31:0] be,
      input logic [3:0] psn, input logic [255:0] data, input bit inval, input bit pdirty);
    logic [VH_DAT_W-1:0] f;
    f = '0;
    f[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] = opc;
    f[VH_DAT_SRC_LSB+:7] = (opc == VH_DAT_SNP_DATA) ?
        snp_node_of(htid[8] ? 64 + int'(htid[2:0]) : int'(htid[5:0])) :
        wr_node_of(htid[8] ? 64 + int'(htid[2:0]) : int'(htid[5:0]));
    f[VH_DAT_TGT_LSB+:7] = HOME_ID;
    f[VH_DAT_HTID_LSB+:9] = htid;
    f[VH_DAT_INVAL_BIT] = inval;
    f[VH_DAT_PDIRTY_BIT] = pdirty;
    f[VH_DAT_BEAT_BIT] = beat;
    f[VH_DAT_BE_LSB+:32] = be;
    f[VH_DAT_PSN_LSB+:4] = psn;
    f[VH_DAT_DATA_LSB+:256] = data;
    return f;
  endfunction

  function automatic logic [255:0] rand_beat();
    logic [255:0] d;
    for (int w = 0; w < 8; w++) d[w*32+:32] = $urandom();
    return d;
  endfunction

  function automatic logic [3:0] rand_psn();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'd0;
  endfunction

  function automatic logic [31:0] rand_be();
    logic [31:0] be;
    int pick = $urandom_range(0, 9);
    if (pick < 3) return '1;
    if (pick == 3) return '0;
    be = $urandom();
    for (int c = 0; c < 4; c++) if ($urandom_range(0, 2) == 0) be[c*8+:8] = 8'hff;
    return be;
  endfunction

  // A fill of both beats from the LLC or memory, then time to land
  task automatic do_fill(input int trk);
    rtn_t r;
    bit   from_mem = ($urandom_range(0, 1) == 1);
    int   base = from_mem ? mem_driven[trk] : lld_driven[trk];
    int   order = $urandom_range(0, 1);
    if (from_mem) mem_issue(trk);
    for (int i = 0; i < 2; i++) begin
      r.dst                        = VH_DST_BUF;
      r.idx                        = 7'(trk);
      r.beat                       = 1'(i ^ order);
      r.data                       = rand_beat();
      r.psn                        = rand_psn();
      model[trk][r.beat].fill      = 1;
      model[trk][r.beat].fill_data = r.data;
      model[trk][r.beat].fill_psn  = r.psn;
      if (from_mem) mem_mb.put(r);
      else lld_mb.put(r);
    end
    while ((from_mem ? mem_driven[trk] : lld_driven[trk]) < base + 2) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_done(input int trk, input int prior);
    int guard = 0;
    while (done_fq[trk].size() == 0) begin
      @(posedge clk);
      if (++guard > 200) fail($sformatf("no done for buffer %0d", trk));
    end
    if (done_cnt[trk] <= prior) fail("done count");
    last_flags[trk] = done_fq[trk].pop_front();
  endtask

  task automatic read_port(input int port, input int buf_idx, input int beat,
                           output logic [255:0] d, output logic [31:0] be, output logic [3:0] p);
    if (port == 0) lld_rd_sem.get(1);
    else mem_rd_sem.get(1);
    @(negedge clk);
    if (port == 0) begin
      lld_dbuf_rd_valid = 1'b1;
      lld_dbuf_rd_buf   = 7'(buf_idx);
      lld_dbuf_rd_beat  = 1'(beat);
    end else begin
      mem_dbuf_rd_valid = 1'b1;
      mem_dbuf_rd_buf   = 7'(buf_idx);
      mem_dbuf_rd_beat  = 1'(beat);
    end
    @(posedge clk);
    while (!(port == 0 ? dbuf_lld_rd_ready : dbuf_mem_rd_ready)) @(posedge clk);
    @(negedge clk);
    if (port == 0) lld_dbuf_rd_valid = 1'b0;
    else mem_dbuf_rd_valid = 1'b0;
    @(posedge clk);
    if (port == 0 ? dbuf_lld_rd_rvalid : dbuf_mem_rd_rvalid) fail("read data one cycle early");
    @(posedge clk);
    if (!(port == 0 ? dbuf_lld_rd_rvalid : dbuf_mem_rd_rvalid))
      fail(port == 0 ? "LLC read latency" : "memory read latency");
    d  = dbuf_rd_data;
    be = dbuf_rd_be;
    p  = dbuf_rd_poison;
    if (port == 0) lld_rd_sem.put(1);
    else mem_rd_sem.put(1);
  endtask

  task automatic write_hdr(input int trk, input logic [6:0] tgt, input logic [7:0] txnid,
                           input logic [8:0] htid, input logic [2:0] resp);
    @(negedge clk);
    trk_cmp_hdr_valid = 1'b1;
    trk_cmp_hdr_trk   = trk[5:0];
    trk_cmp_hdr_tgt   = tgt;
    trk_cmp_hdr_txnid = txnid;
    trk_cmp_hdr_htid  = htid;
    trk_cmp_hdr_resp  = resp;
    trk_cmp_hdr_err   = VH_ERR_OK;
    @(negedge clk);
    trk_cmp_hdr_valid = 1'b0;
  endtask

  task automatic send_cmp_dat(input int trk, input bit poison);
    @(negedge clk);
    trk_cmp_dat_valid  = 1'b1;
    trk_cmp_dat_trk    = 6'(trk);
    trk_cmp_dat_src    = 1'b0;
    trk_cmp_dat_poison = poison;
    @(posedge clk);
    while (!cmp_trk_dat_ready) @(posedge clk);
    @(negedge clk);
    trk_cmp_dat_valid = 1'b0;
  endtask

  // ALU result beat, with the cycles it waited for the write port
  task automatic alu_write(input int trk, input int beat, input logic [255:0] result,
                           input logic [3:0] psn, output int waited);
    @(negedge clk);
    amo_dbuf_wr_valid  = 1'b1;
    amo_dbuf_wr_trk    = 6'(trk);
    amo_dbuf_wr_beat   = 1'(beat);
    amo_dbuf_wr_data   = result;
    amo_dbuf_wr_poison = psn;
    waited = 0;
    @(posedge clk);
    while (!dbuf_amo_wr_ready) begin
      waited++;
      @(posedge clk);
    end
    @(negedge clk);
    amo_dbuf_wr_valid = 1'b0;
  endtask

  // Close a buffer in the cycle in which a beat for it comes in
  task automatic close_with_beat(input int trk, input logic [VH_DAT_W-1:0] flit,
                                 input string message);
    ctl_sem.get(1);
    @(posedge clk);
    in_mb.put(flit);
    @(negedge clk);
    trk_dbuf_close_valid = 1'b1;
    trk_dbuf_close_trk   = 6'(trk);
    @(posedge clk);
    if (!(ing_dat_valid && trk_dbuf_close_valid)) fail(message);
    @(negedge clk);
    trk_dbuf_close_valid = 1'b0;
    ctl_sem.put(1);
  endtask

  task automatic pop_dat(output logic [VH_DAT_W-1:0] f, output int at);
    int guard = 0;
    while (dat_q.size() == 0) begin
      @(posedge clk);
      if (++guard > 200) fail("no DAT flit");
    end
    f  = dat_q.pop_front();
    at = dat_cycle_q.pop_front();
  endtask

  task automatic check_flit(input logic [VH_DAT_W-1:0] f, input logic [6:0] tgt,
                            input logic [7:0] txnid, input logic [8:0] htid, input logic [2:0] resp,
                            input logic [1:0] err, input bit beat, input logic [255:0] data,
                            input logic [3:0] psn, input string what);
    if (f[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] !== VH_DAT_COMP_DATA) fail({what, ": opcode"});
    if (f[VH_DAT_SRC_LSB+:7] !== HOME_ID) fail({what, ": source"});
    if (f[VH_DAT_TGT_LSB+:7] !== tgt) fail({what, ": target"});
    if (f[VH_DAT_TXN_LSB+:8] !== txnid) fail({what, ": txnid"});
    if (f[VH_DAT_HTID_LSB+:9] !== htid) fail({what, ": htid"});
    if (f[VH_DAT_RESP_LSB+:3] !== resp) fail({what, ": resp"});
    if (f[VH_DAT_ERR_LSB+:2] !== err) fail({what, ": err"});
    if (f[VH_DAT_BEAT_BIT] !== beat) fail({what, ": beat"});
    if (f[VH_DAT_BE_LSB+:32] !== '1) fail({what, ": byte enables"});
    if (f[VH_DAT_PSN_LSB+:4] !== psn) fail({what, ": poison"});
    if (f[VH_DAT_DATA_LSB+:256] !== data) fail({what, ": data"});
  endtask

  // Read a buffer through the completion generator and check both beats
  task automatic check_by_cmp(input int trk);
    logic [255:0] d[2];
    logic [31:0] be;
    logic [3:0] p[2];
    logic [VH_DAT_W-1:0] f;
    logic [7:0] txnid = 8'($urandom());
    int at;
    int guard = 0;
    cmp_sem.get(1);
    for (int b = 0; b < 2; b++) expect_beat(model[trk][b], d[b], be, p[b]);
    write_hdr(trk, 7'd12, txnid, {1'b0, 2'd1, trk[5:0]}, VH_ST_UD);
    send_cmp_dat(trk, 1'b0);
    for (int b = 0; b < 2; b++) begin
      pop_dat(f, at);
      check_flit(f, 7'd12, txnid, {1'b0, 2'd1, trk[5:0]}, VH_ST_UD, VH_ERR_OK, b[0], d[b], p[b],
                 $sformatf("buffer %0d beat %0d by CompData", trk, b));
    end
    cmp_sem.put(1);
  endtask

  task automatic check_buffer(input int buf_idx);
    logic [255:0] d, wd;
    logic [31:0] be, wbe;
    logic [3:0] p, wp;
    int port;
    if (buf_idx < 64 && $urandom_range(0, 2) == 0) begin
      check_by_cmp(buf_idx);
      return;
    end
    for (int b = 0; b < 2; b++) begin
      port = $urandom_range(0, 1);
      expect_beat(model[buf_idx][b], wd, wbe, wp);
      read_port(port, buf_idx, b, d, be, p);
      if (d !== wd || be !== wbe || p !== wp) begin
        $display("buffer %0d beat %0d model wr=%0d be=%h fill=%0d", buf_idx, b,
                 model[buf_idx][b].wr, model[buf_idx][b].wr_be, model[buf_idx][b].fill);
        $display("  got  %h %h %h", d, be, p);
        $display("  want %h %h %h", wd, wbe, wp);
        fail("buffer contents");
      end
    end
  endtask

  int exp_strays;

  // One random transaction on a tracker buffer
  task automatic random_txn(input int trk);
    logic [1:0] gen = 2'($urandom());
    int mode = $urandom_range(0, 5);
    int prior;
    logic [VH_DAT_W-1:0] beats[2];
    bit inval_any, pdirty_any, psn_any;
    bit fill_before, fill_during, fill_after, snp_after, snp_with;
    logic [VH_DAT_W-1:0] snp_beats[2];
    bit snp_pdirty;
    int order;

    ctl_clr(trk);
    if (mode <= 3) begin
      fill_before = ($urandom_range(0, 2) == 0);
      fill_during = !fill_before && ($urandom_range(0, 1) == 0);
      fill_after  = !fill_before && !fill_during && ($urandom_range(0, 1) == 0);
      snp_after   = ($urandom_range(0, 3) == 0);
      if (fill_before) do_fill(trk);
      snp_with = !fill_before && !fill_during && ($urandom_range(0, 2) == 0);
      ctl_arm(trk, gen, 2'd1);
      if (snp_with) begin
        ctl_arm(trk, gen, 2'd3);
        snp_pdirty = ($urandom_range(0, 1) == 0);
        for (int b = 0; b < 2; b++) begin
          logic [255:0] data = rand_beat();
          logic [  3:0] psn = rand_psn();
          model[trk][b].fill = 1;
          model[trk][b].fill_data = data;
          model[trk][b].fill_psn = psn;
          snp_beats[b] = dat_flit(VH_DAT_SNP_DATA, {1'b0, gen, trk[5:0]}, b[0], '1, psn, data, 1'b0,
                                  snp_pdirty);
        end
      end
      inval_any  = 0;
      pdirty_any = 0;
      psn_any    = 0;
      for (int b = 0; b < 2; b++) begin
        logic [31:0] be = rand_be();
        logic [3:0] psn = rand_psn();
        logic [255:0] data = rand_beat();
        bit inval = ($urandom_range(0, 9) == 0);
        bit pdirty = ($urandom_range(0, 1) == 0);
        beats[b] =
            dat_flit(VH_DAT_WR_DATA, {1'b0, gen, trk[5:0]}, b[0], be, psn, data, inval, pdirty);
        model[trk][b].wr = 1;
        model[trk][b].wr_data = data;
        model[trk][b].wr_be = be;
        model[trk][b].wr_psn = psn;
        inval_any |= inval;
        pdirty_any |= pdirty;
        psn_any |= (|psn);
      end
      prior = done_cnt[trk];
      order = $urandom_range(0, 1);
      // Forks are kept out of this task because it runs in several threads at once
      if ($urandom_range(0, 4) == 0) begin
        in_mb.put(
            dat_flit(
            VH_DAT_WR_DATA, {1'b0, gen + 2'd1, trk[5:0]}, 1'b0, '1, 4'd0, rand_beat(), 1'b0, 1'b0));
        exp_strays++;
      end
      in_mb.put(beats[order]);
      if (snp_with) in_mb.put(snp_beats[1]);
      in_mb.put(beats[1-order]);
      if (snp_with) in_mb.put(snp_beats[0]);
      if (fill_during) do_fill(trk);
      if (snp_with) begin
        // Both arms finish; the WrData one completes first because its last beat leads
        wait_done(trk, prior);
        if (last_flags[trk] !== {inval_any, pdirty_any, psn_any}) fail("WrData done flags");
        wait_done(trk, prior + 1);
        if (last_flags[trk] !== {
              1'b0,
              snp_pdirty,
              |{snp_beats[0][VH_DAT_PSN_LSB+:4], snp_beats[1][VH_DAT_PSN_LSB+:4]}
            })
          fail("SnpData done flags");
      end else begin
        wait_done(trk, prior);
        if (last_flags[trk] !== {inval_any, pdirty_any, psn_any}) fail("done flags");
      end
      if ($urandom_range(0, 5) == 0) begin
        in_mb.put(beats[$urandom_range(0, 1)]);
        exp_strays++;
      end
      repeat (8) @(posedge clk);
      if (fill_after) do_fill(trk);
      if (snp_after) begin
        ctl_arm(trk, gen, 2'd3);
        prior = done_cnt[trk];
        for (int b = 0; b < 2; b++) begin
          logic [255:0] data = rand_beat();
          logic [  3:0] psn = rand_psn();
          model[trk][b].fill      = 1;
          model[trk][b].fill_data = data;
          model[trk][b].fill_psn  = psn;
          in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b0, gen, trk[5:0]}, b[0], '1, psn, data, 1'b0, 1'b1
                    ));
        end
        wait_done(trk, prior);
        if (last_flags[trk][1] !== 1'b1) fail("snoop data pdirty");
      end
    end else if (mode == 4) begin
      ctl_arm(trk, gen, 2'd3);
      prior = done_cnt[trk];
      pdirty_any = ($urandom_range(0, 1) == 0);
      for (int b = 0; b < 2; b++) begin
        logic [255:0] data = rand_beat();
        logic [  3:0] psn = rand_psn();
        model[trk][b].fill = 1;
        model[trk][b].fill_data = data;
        model[trk][b].fill_psn = psn;
        beats[b] =
            dat_flit(VH_DAT_SNP_DATA, {1'b0, gen, trk[5:0]}, b[0], '1, psn, data, 1'b0, pdirty_any);
      end
      in_mb.put(beats[1]);
      in_mb.put(beats[0]);
      wait_done(trk, prior);
      if (last_flags[trk][1] !== pdirty_any) fail("snoop data pdirty flag");
    end else begin
      do_fill(trk);
    end
    repeat (8) @(posedge clk);
    if (done_fq[trk].size() != 0) fail("extra done pulse");
    check_buffer(trk);
  endtask

  task automatic idle_inputs();
    trk_dbuf_arm_valid   = 1'b0;
    trk_dbuf_clr_valid   = 1'b0;
    sf_dbuf_arm_valid    = 1'b0;
    trk_dbuf_close_valid = 1'b0;
    trk_dbuf_tmo_valid   = 1'b0;
    trk_dbuf_tmo_trk     = '0;
    sf_dbuf_close_valid  = 1'b0;
    dir_p4_mem_rd_valid  = 1'b0;
    trk_mem_detach_valid = 1'b0;
    ing_rsp_valid        = 1'b0;
    ing_rsp_flit         = '0;
    dir_p4_poison_valid  = 1'b0;
    dir_p4_poison_trk    = '0;
    lld_cmp_book_valid   = 1'b0;
    lld_cmp_unbook_valid = 1'b0;
    lld_dbuf_rd_valid    = 1'b0;
    mem_dbuf_rd_valid    = 1'b0;
    ing_err_valid        = 1'b0;
    arb_cmp_rsp_valid    = 1'b0;
    trk_cmp_rsp_valid    = 1'b0;
    trk_cmp_hdr_valid    = 1'b0;
    trk_cmp_dat_valid    = 1'b0;
    amo_dbuf_wr_valid    = 1'b0;
    egr_cmp_rsp_ready    = 1'b1;
    egr_cmp_dat_ready    = 1'b1;
  endtask

  // Directed stray and back-invalidation cases
  task automatic directed_dbuf();
    logic [255:0] d, wd;
    logic [31:0] be, wbe;
    logic [3:0] p, wp;
    int prior;
    logic [255:0] data0 = rand_beat();
    logic [255:0] data1 = rand_beat();

    // No arm
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd3}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    exp_strays++;
    repeat (4) @(posedge clk);
    ctl_clr(3);
    ctl_arm(3, 2'd1, 2'd1);
    prior = done_cnt[3];
    // Wrong opcode, stale generation, then a duplicate beat
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b0, 2'd1, 6'd3}, 1'b0, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd3}, 1'b0, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd3}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd3}, 1'b0, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd3}, 1'b1, '1, 4'd2, data1, 1'b0, 1'b1));
    exp_strays += 3;
    wait_done(3, prior);
    if (last_flags[3] !== 3'b011) fail("directed done flags");
    model[3][0] = '{1, data0, '1, 4'd0, 0, '0, 4'd0};
    model[3][1] = '{1, data1, '1, 4'd2, 0, '0, 4'd0};
    repeat (6) @(posedge clk);
    check_buffer(3);

    // Operand arm takes beat 0 only
    ctl_clr(4);
    ctl_arm(4, 2'd0, 2'd2);
    prior = done_cnt[4];
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd4}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd4}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    exp_strays++;
    wait_done(4, prior);

    // Back-invalidation entry 2
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b1;
    sf_dbuf_arm_bi    = 3'd2;
    sf_dbuf_arm_gen   = 2'd3;
    sf_dbuf_arm_node  = snp_node_of(66);
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b0;
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd3, 6'd10}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b1));
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd3, 6'd2}, 1'b1, '1, 4'd8, data1, 1'b0, 1'b1));
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd3, 6'd2}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    exp_strays++;
    repeat (10) @(posedge clk);
    if (sf_done_cnt[2] != 1 || sf_done_pdirty[2] !== 1'b1) fail("back-invalidation done");
    model[66][0] = '{0, '0, '0, 4'd0, 1, data0, 4'd0};
    model[66][1] = '{0, '0, '0, 4'd0, 1, data1, 4'd8};
    check_buffer(66);
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));

    // A single-bit upset is corrected, a double one poisons its chunk
    ctl_clr(9);
    do_fill(9);
    begin
      int addr = 9 * 2;
      int half = u_dbuf.bs_fill_half[addr];
      if (half == 0) u_dbuf.u_read.g_half[0].u_ram.mem[addr][17] ^= 1'b1;
      else u_dbuf.u_read.g_half[1].u_ram.mem[addr][17] ^= 1'b1;
      expect_beat(model[9][0], wd, wbe, wp);
      read_port(0, 9, 0, d, be, p);
      if (d !== wd || p !== wp) fail("single-bit upset not corrected");
      repeat (2) @(posedge clk);
      if (ce_events != 1) fail("corrected error not logged");
      if (half == 0) begin
        u_dbuf.u_read.g_half[0].u_ram.mem[addr][2*81+5] ^= 1'b1;
        u_dbuf.u_read.g_half[0].u_ram.mem[addr][2*81+40] ^= 1'b1;
      end else begin
        u_dbuf.u_read.g_half[1].u_ram.mem[addr][2*81+5] ^= 1'b1;
        u_dbuf.u_read.g_half[1].u_ram.mem[addr][2*81+40] ^= 1'b1;
      end
      read_port(1, 9, 0, d, be, p);
      if (p[2] !== 1'b1) fail("uncorrectable chunk not poisoned");
      if (d[63:0] !== wd[63:0] || p[0] !== wp[0]) fail("good chunk damaged");
      repeat (2) @(posedge clk);
      if (ue_events != 1) fail("uncorrectable error not logged");
    end
  endtask

  task automatic ctl_close(input int trk);
    ctl_sem.get(1);
    @(negedge clk);
    trk_dbuf_close_valid = 1'b1;
    trk_dbuf_close_trk   = trk[5:0];
    @(negedge clk);
    trk_dbuf_close_valid = 1'b0;
    ctl_sem.put(1);
  endtask

  // Expected contents of a beat the writer never sent, as writer data or as snoop data
  task automatic model_missing_wr(input int buf_idx, input int beat);
    model[buf_idx][beat].wr      = 1;
    model[buf_idx][beat].wr_data = '0;
    model[buf_idx][beat].wr_be   = '1;
    model[buf_idx][beat].wr_psn  = 4'hf;
  endtask

  task automatic model_missing_fill(input int buf_idx, input int beat);
    model[buf_idx][beat].fill      = 1;
    model[buf_idx][beat].fill_data = '0;
    model[buf_idx][beat].fill_psn  = 4'hf;
  endtask

  task automatic expect_no_done(input int trk, input int cycles);
    repeat (cycles) @(posedge clk);
    if (done_fq[trk].size() != 0) fail($sformatf("unexpected done for buffer %0d", trk));
  endtask

  // Close of a buffer whose writer did not send everything
  task automatic directed_close();
    int prior;
    logic [255:0] data0 = rand_beat();
    logic [255:0] data1 = rand_beat();
    logic [31:0] be;

    // WrData missing beat 1; a beat after the close is a stray
    ctl_clr(24);
    ctl_arm(24, 2'd2, 2'd1);
    prior = done_cnt[24];
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd24}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b1));
    model[24][0] = '{1, data0, '1, 4'd0, 0, '0, 4'd0};
    repeat (6) @(posedge clk);
    if (done_fq[24].size() != 0) fail("done before the line is complete");
    ctl_close(24);
    model_missing_wr(24, 1);
    wait_done(24, prior);
    if (last_flags[24] !== 3'b011) fail("close done flags, one beat missing");
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd24}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    exp_strays++;
    expect_no_done(24, 8);
    check_buffer(24);
    // A later LLC fill stays under the poisoned writer beat
    do_fill(24);
    check_buffer(24);

    // WrData missing both beats, over an earlier fill
    ctl_clr(25);
    do_fill(25);
    ctl_arm(25, 2'd0, 2'd1);
    prior = done_cnt[25];
    ctl_close(25);
    model_missing_wr(25, 0);
    model_missing_wr(25, 1);
    wait_done(25, prior);
    if (last_flags[25] !== 3'b001) fail("close done flags, both beats missing");
    expect_no_done(25, 8);
    check_buffer(25);

    // Partial write: beat 0 with some strobes arrives, beat 1 never does, then the fill
    ctl_clr(26);
    ctl_arm(26, 2'd1, 2'd1);
    prior = done_cnt[26];
    be = 32'h00ff_f00f;
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd26}, 1'b0, be, 4'd2, data0, 1'b0, 1'b0));
    model[26][0] = '{1, data0, be, 4'd2, 0, '0, 4'd0};
    repeat (4) @(posedge clk);
    ctl_close(26);
    model_missing_wr(26, 1);
    wait_done(26, prior);
    if (last_flags[26] !== 3'b001) fail("close done flags, partial write");
    do_fill(26);
    check_buffer(26);

    // A close in the cycle of the last beat: the beat counts, and one done reports it
    ctl_clr(27);
    ctl_arm(27, 2'd3, 2'd1);
    prior = done_cnt[27];
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd3, 6'd27}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    model[27][0] = '{1, data0, '1, 4'd0, 0, '0, 4'd0};
    model[27][1] = '{1, data1, '1, 4'd0, 0, '0, 4'd0};
    repeat (6) @(posedge clk);
    close_with_beat(27, dat_flit(
                    VH_DAT_WR_DATA, {1'b0, 2'd3, 6'd27}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0),
                    "close and last beat not in one cycle");
    wait_done(27, prior);
    if (last_flags[27] !== 3'b000) fail("done flags, close racing the last beat");
    expect_no_done(27, 10);
    check_buffer(27);

    // A close in the cycle of beat 0: beat 0 is kept, beat 1 is closed as missing
    ctl_clr(28);
    ctl_arm(28, 2'd1, 2'd1);
    prior = done_cnt[28];
    close_with_beat(28, dat_flit(
                    VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd28}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0),
                    "close and first beat not in one cycle");
    model[28][0] = '{1, data0, '1, 4'd0, 0, '0, 4'd0};
    model_missing_wr(28, 1);
    wait_done(28, prior);
    if (last_flags[28] !== 3'b001) fail("done flags, close racing the first beat");
    expect_no_done(28, 10);
    check_buffer(28);

    // A close of a buffer that is not armed, or whose line is complete, does nothing
    ctl_clr(29);
    do_fill(29);
    ctl_close(29);
    expect_no_done(29, 10);
    check_buffer(29);
    ctl_close(27);
    expect_no_done(27, 10);
    check_buffer(27);

    // SnpData missing beat 0 under a partial WrData line
    ctl_clr(30);
    ctl_arm(30, 2'd2, 2'd1);
    ctl_arm(30, 2'd2, 2'd3);
    prior = done_cnt[30];
    in_mb.put(dat_flit(
              VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd30}, 1'b0, 32'h0000_00ff, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(dat_flit(
              VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd30}, 1'b1, 32'hff00_0000, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b0, 2'd2, 6'd30}, 1'b1, '1, 4'd0, data0, 1'b0, 1'b1));
    model[30][0] = '{1, data0, 32'h0000_00ff, 4'd0, 0, '0, 4'd0};
    model[30][1] = '{1, data1, 32'hff00_0000, 4'd0, 1, data0, 4'd0};
    wait_done(30, prior);
    if (last_flags[30] !== 3'b000) fail("WrData done beside a snoop arm");
    repeat (4) @(posedge clk);
    ctl_close(30);
    model_missing_fill(30, 0);
    wait_done(30, prior + 1);
    if (last_flags[30] !== 3'b011) fail("close done flags, SnpData");
    expect_no_done(30, 8);
    check_buffer(30);

    // Operand never sent
    ctl_clr(31);
    ctl_arm(31, 2'd0, 2'd2);
    prior = done_cnt[31];
    ctl_close(31);
    wait_done(31, prior);
    if (last_flags[31] !== 3'b001) fail("close done flags, operand");
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd31}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    exp_strays++;
    expect_no_done(31, 8);

    // Back-invalidation entry 5 gets one beat of two
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b1;
    sf_dbuf_arm_bi    = 3'd5;
    sf_dbuf_arm_gen   = 2'd1;
    sf_dbuf_arm_node  = snp_node_of(69);
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b0;
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd1, 6'd5}, 1'b1, '1, 4'd4, data1, 1'b0, 1'b1));
    model[69][0] = '{0, '0, '0, 4'd0, 0, '0, 4'd0};
    model[69][1] = '{0, '0, '0, 4'd0, 1, data1, 4'd4};
    model_missing_fill(69, 0);
    repeat (6) @(posedge clk);
    if (sf_done_cnt[5] != 0) fail("back-invalidation done before close");
    @(negedge clk);
    sf_dbuf_close_valid = 1'b1;
    sf_dbuf_close_bi    = 3'd5;
    @(negedge clk);
    sf_dbuf_close_valid = 1'b0;
    repeat (6) @(posedge clk);
    if (sf_done_cnt[5] != 1 || sf_done_pdirty[5] !== 1'b1) fail("back-invalidation close done");
    check_buffer(69);
    @(negedge clk);
    sf_dbuf_close_valid = 1'b1;
    @(negedge clk);
    sf_dbuf_close_valid = 1'b0;
    repeat (6) @(posedge clk);
    if (sf_done_cnt[5] != 1) fail("second back-invalidation close answered");
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));
  endtask

  // SnpResp of a snoop in one of the buffer's jobs
  task automatic snp_resp(input logic [8:0] htid, input logic [6:0] src, input bit dhome);
    @(negedge clk);
    ing_rsp_valid = 1'b1;
    ing_rsp_flit = '0;
    ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] = VH_RSP_SNP_RESP;
    ing_rsp_flit[VH_RSP_SRC_LSB+:7] = src;
    ing_rsp_flit[VH_RSP_TGT_LSB+:7] = HOME_ID;
    ing_rsp_flit[VH_RSP_HTID_LSB+:9] = htid;
    ing_rsp_flit[VH_RSP_DHOME_BIT] = dhome;
    @(negedge clk);
    ing_rsp_valid = 1'b0;
  endtask

  // Close of a SnpData arm after its job, with and without the sender's SnpResp
  task automatic snp_close_owes(input int trk, input logic [1:0] gen, input int rsp_kind,
                                input bit owes);
    int prior;
    ctl_clr(trk);
    ctl_arm(trk, gen, 2'd3);
    prior = done_cnt[trk];
    case (rsp_kind)
      1: snp_resp({1'b0, gen, 6'(trk)}, snp_node_of(trk), 1'b0);
      2: snp_resp({1'b0, gen, 6'(trk)}, snp_node_of(trk), 1'b1);
      3: snp_resp({1'b0, gen, 6'(trk)}, snp_node_of(trk) ^ 7'd1, 1'b0);
      4: snp_resp({1'b0, gen + 2'd1, 6'(trk)}, snp_node_of(trk), 1'b0);
      default: ;
    endcase
    if (rsp_kind == 5) begin
      // The SnpResp and the close meet in one cycle
      ctl_sem.get(1);
      @(negedge clk);
      ing_rsp_valid = 1'b1;
      ing_rsp_flit = '0;
      ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] = VH_RSP_SNP_RESP;
      ing_rsp_flit[VH_RSP_SRC_LSB+:7] = snp_node_of(trk);
      ing_rsp_flit[VH_RSP_HTID_LSB+:9] = {1'b0, gen, 6'(trk)};
      trk_dbuf_close_valid = 1'b1;
      trk_dbuf_close_trk = trk[5:0];
      @(negedge clk);
      ing_rsp_valid = 1'b0;
      trk_dbuf_close_valid = 1'b0;
      ctl_sem.put(1);
    end else begin
      ctl_close(trk);
    end
    model_missing_fill(trk, 0);
    model_missing_fill(trk, 1);
    wait_done(trk, prior);
    repeat (4) @(posedge clk);
    if (dbuf_trk_owed[trk] !== owes)
      fail($sformatf(
           "buffer %0d SnpResp kind %0d: owed %0b, expected %0b",
           trk,
           rsp_kind,
           dbuf_trk_owed[trk],
           owes
           ));
    check_buffer(trk);
    // A late SnpResp with dhome clear ends any debt
    if (owes) begin
      snp_resp({1'b0, gen, 6'(trk)}, snp_node_of(trk), 1'b0);
      repeat (2) @(posedge clk);
      if (dbuf_trk_owed[trk]) fail("debt kept after the late SnpResp");
    end
  endtask

  // A sender whose SnpResp said no data home owes none when the timeout closes its arm
  task automatic directed_quiet_sender();
    snp_close_owes(32, 2'd1, 0, 1'b1);
    snp_close_owes(33, 2'd2, 1, 1'b0);
    snp_close_owes(34, 2'd3, 2, 1'b1);
    snp_close_owes(35, 2'd0, 3, 1'b1);
    snp_close_owes(36, 2'd1, 4, 1'b1);
    snp_close_owes(37, 2'd2, 5, 1'b0);

    // Back-invalidation entry 6: the core said no data, then the entry's timeout closes it
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b1;
    sf_dbuf_arm_bi    = 3'd6;
    sf_dbuf_arm_gen   = 2'd2;
    sf_dbuf_arm_node  = snp_node_of(70);
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b0;
    snp_resp({1'b1, 2'd2, 6'd6}, snp_node_of(70), 1'b0);
    @(negedge clk);
    sf_dbuf_close_valid = 1'b1;
    sf_dbuf_close_bi    = 3'd6;
    @(negedge clk);
    sf_dbuf_close_valid = 1'b0;
    repeat (6) @(posedge clk);
    if (dbuf_sf_owed_use[6*4+2]) fail("back-invalidation debt on a core that said no data");

    // A buffer written to the LLC poisoned whole drops its writer bytes and its fill
    ctl_clr(38);
    partial_write_first(38, 2'd1);
    do_fill(38);
    @(negedge clk);
    dir_p4_poison_valid = 1'b1;
    dir_p4_poison_trk   = 6'd38;
    @(negedge clk);
    dir_p4_poison_valid = 1'b0;
    for (int b = 0; b < 2; b++) begin
      model[38][b].wr = 0;
      model_missing_fill(38, b);
    end
    check_buffer(38);
  endtask

  // Beats that must never land: a third beat, a beat after the line is complete, a beat for a
  // freed tracker, and a queued beat whose tracker is freed and taken again while it waits
  task automatic directed_extra_beats();
    int prior;
    logic [255:0] data0 = rand_beat();
    logic [255:0] data1 = rand_beat();
    logic [255:0] other = rand_beat();

    ctl_clr(32);
    ctl_arm(32, 2'd1, 2'd1);
    prior = done_cnt[32];
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd32}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd32}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd32}, 1'b1, '1, 4'd0, other, 1'b0, 1'b0));
    exp_strays++;
    model[32][0] = '{1, data0, '1, 4'd0, 0, '0, 4'd0};
    model[32][1] = '{1, data1, '1, 4'd0, 0, '0, 4'd0};
    wait_done(32, prior);
    repeat (6) @(posedge clk);
    // Line already complete
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd32}, 1'b0, '1, 4'd0, other, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b0, 2'd1, 6'd32}, 1'b0, '1, 4'd0, other, 1'b0, 1'b0));
    exp_strays += 2;
    expect_no_done(32, 8);
    check_buffer(32);
    // Tracker freed and taken again: the old generation is a stray
    ctl_clr(32);
    ctl_arm(32, 2'd2, 2'd1);
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd32}, 1'b0, '1, 4'd0, other, 1'b0, 1'b0));
    exp_strays++;
    expect_no_done(32, 8);
    do_fill(32);
    check_buffer(32);
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));

    // Buffer 40 holds a partial writer beat and buffer 42 a fill beat in the same half, so a
    // stream of LLC fills into buffer 40 holds WrData for buffer 42 in the inbound queue
    ctl_clr(40);
    ctl_clr(42);
    ctl_arm(40, 2'd0, 2'd1);
    in_mb.put(dat_flit(
              VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd40}, 1'b0, 32'h0000_ffff, 4'd0, data0, 1'b0, 1'b0));
    repeat (6) @(posedge clk);
    do_fill(42);
    if (u_dbuf.bs_wr_half[80] !== u_dbuf.bs_fill_half[84]) fail("queue race setup: halves");
    ctl_arm(42, 2'd1, 2'd1);
    prior = done_cnt[42];
    for (int i = 0; i < 20; i++) lld_mb.put('{VH_DST_BUF, 7'd40, 1'b0, rand_beat(), 4'd0});
    repeat (4) @(posedge clk);
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd42}, 1'b0, '1, 4'd0, other, 1'b0, 1'b0));
    repeat (3) @(posedge clk);
    if (!(u_dbuf.iq_valid && !u_dbuf.iq_pop)) fail("queue race setup: beat not held");
    ctl_clr(42);
    ctl_arm(42, 2'd2, 2'd1);
    exp_strays++;
    repeat (30) @(posedge clk);
    if (done_fq[42].size() != 0) fail("stale queued beat completed the new owner's line");
    do_fill(42);
    check_buffer(42);
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));
  endtask

  task automatic mem_put(input int trk, input bit beat, input logic [255:0] data,
                         input logic [3:0] psn);
    int base = mem_driven[trk];
    mem_mb.put('{VH_DST_BUF, 7'(trk), beat, data, psn});
    while (mem_driven[trk] == base) @(posedge clk);
  endtask

  // A memory fill closed by the timeout: every beat not yet taken in reads as poisoned fill, and
  // a beat after the close is dropped and logged as late
  task automatic directed_mem_close();
    int prior;
    int late_before = late_beats;
    logic [255:0] data0 = rand_beat();
    logic [255:0] data1 = rand_beat();
    logic [255:0] fill0 = rand_beat();
    logic [255:0] fill1 = rand_beat();
    logic [31:0] be0 = 32'h0000_ff0f;
    logic [31:0] be1 = 32'hffff_0000;

    // Partial write whose fill brings beat 0 only, closed by the memory detach
    ctl_clr(44);
    ctl_arm(44, 2'd1, 2'd1);
    prior = done_cnt[44];
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd44}, 1'b0, be0, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd44}, 1'b1, be1, 4'd0, data1, 1'b0, 1'b0));
    model[44][0] = '{1, data0, be0, 4'd0, 0, '0, 4'd0};
    model[44][1] = '{1, data1, be1, 4'd0, 0, '0, 4'd0};
    wait_done(44, prior);
    mem_issue(44);
    mem_put(44, 1'b0, fill0, 4'd4);
    model[44][0].fill = 1;
    model[44][0].fill_data = fill0;
    model[44][0].fill_psn = 4'd4;
    mem_detach(44);
    model_missing_fill(44, 1);
    repeat (4) @(posedge clk);
    check_buffer(44);
    mem_put(44, 1'b1, fill1, 4'd0);
    repeat (4) @(posedge clk);
    if (late_beats != late_before + 1) fail("late memory beat not logged");
    if (late_recs.size() == 0 || late_recs[$] != {fill1[255:214], 6'd44, fill1[5:0], fill1[7:6],
                                                   1'b1, fill1[8]})
      fail("late memory beat logged without its own line, RID and RRESP");
    check_buffer(44);

    // A buffer close covers an outstanding memory fill too, and answers nothing without an arm
    ctl_clr(45);
    mem_issue(45);
    ctl_close(45);
    model_missing_fill(45, 0);
    model_missing_fill(45, 1);
    expect_no_done(45, 8);
    check_buffer(45);
    mem_put(45, 1'b1, fill1, 4'd0);
    mem_put(45, 1'b0, fill0, 4'd0);
    repeat (4) @(posedge clk);
    if (late_beats != late_before + 3) fail("late memory beats after a close not logged");
    if (late_recs.size() < 2 || late_recs[$-1] != {fill1[255:214], 6'd45, fill1[5:0], fill1[7:6],
                                                   1'b1, fill1[8]}
        || late_recs[$] != {fill0[255:214], 6'd45, fill0[5:0], fill0[7:6], 1'b0, fill0[8]})
      fail("late memory beats after a close logged without their own fields");
    check_buffer(45);

    // A beat taken in the cycle of the detach is kept
    ctl_clr(46);
    mem_issue(46);
    while (mem_mb.num() != 0 || mem_rtn_valid) @(posedge clk);
    issue_sem.get(1);
    @(negedge clk);
    mem_rtn_valid        = 1'b1;
    mem_rtn_dst          = VH_DST_BUF;
    mem_rtn_trk          = 6'd46;
    mem_rtn_beat         = 1'b1;
    mem_rtn_last         = 1'b1;
    mem_rtn_data         = fill1;
    mem_rtn_poison       = 4'd2;
    trk_mem_detach_valid = 1'b1;
    trk_mem_detach_trk   = 6'd46;
    @(posedge clk);
    if (!dbuf_mem_rtn_ready) fail("memory queue full at the detach");
    @(negedge clk);
    mem_rtn_valid        = 1'b0;
    trk_mem_detach_valid = 1'b0;
    issue_sem.put(1);
    model[46][1] = '{0, '0, '0, 4'd0, 1, fill1, 4'd2};
    model_missing_fill(46, 0);
    repeat (4) @(posedge clk);
    if (late_beats != late_before + 3) fail("beat taken with the detach counted as late");
    check_buffer(46);
  endtask

  // Buffers 40 and 46 hold writer bytes in half 0 of beat 0, so a stream of LLC fills into 40
  // takes half 1, which the memory fill of 46 needs too, and that beat waits in the queue. A
  // read of the beat meanwhile must wait for it.
  int cov_rd_held;

  always @(negedge clk) begin
    if (rst_n && lld_dbuf_rd_valid && !dbuf_lld_rd_ready && u_dbuf.u_read.lld_rd_wait)
      cov_rd_held++;
  end

  task automatic directed_queued_read();
    int prior40;
    int prior46;
    logic [255:0] d, wd;
    logic [31:0] be, wbe;
    logic [3:0] p, wp;
    logic [255:0] data0 = rand_beat();
    logic [255:0] data1 = rand_beat();
    logic [255:0] fill0 = rand_beat();
    logic [255:0] stream = rand_beat();
    logic [ 31:0] be0 = 32'h0000_ffff;

    ctl_clr(40);
    ctl_clr(46);
    ctl_arm(40, 2'd3, 2'd1);
    ctl_arm(46, 2'd3, 2'd1);
    prior40 = done_cnt[40];
    prior46 = done_cnt[46];
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd3, 6'd40}, 1'b0, be0, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd3, 6'd40}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd3, 6'd46}, 1'b0, be0, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd3, 6'd46}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    wait_done(40, prior40);
    wait_done(46, prior46);
    model[40][0] = '{1, data0, be0, 4'd0, 1, stream, 4'd0};
    model[40][1] = '{1, data1, '1, 4'd0, 0, '0, 4'd0};
    model[46][0] = '{1, data0, be0, 4'd0, 1, fill0, 4'd0};
    model[46][1] = '{1, data1, '1, 4'd0, 0, '0, 4'd0};
    if (u_dbuf.bs_wr_half[80] !== 1'b0 || u_dbuf.bs_wr_half[92] !== 1'b0)
      fail("queued read setup: halves");

    mem_issue(46);
    for (int i = 0; i < 20; i++) lld_mb.put('{VH_DST_BUF, 7'd40, 1'b0, stream, 4'd0});
    repeat (3) @(posedge clk);
    mem_mb.put('{VH_DST_BUF, 7'd46, 1'b0, fill0, 4'd0});
    while (!u_dbuf.mq_valid) @(posedge clk);
    repeat (2) @(posedge clk);
    if (!u_dbuf.mq_valid) fail("queued read setup: memory beat not held");
    expect_beat(model[46][0], wd, wbe, wp);
    read_port(0, 46, 0, d, be, p);
    if (d !== wd || be !== wbe || p !== wp) fail("read overtook its queued memory beat");
    if (cov_rd_held == 0) fail("read never held behind the memory queue");
    while (lld_mb.num() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    check_buffer(40);
    check_buffer(46);
  endtask

  // Queued beats that go stale while strays arrive every cycle are each counted. The head of
  // the inbound queue (beat 0 of buffer 42) waits behind a stream of LLC fills into buffer 40,
  // the beats behind it go stale, and they are dropped on consecutive cycles once the stream
  // ends, while strays keep coming.
  task automatic directed_late_run();
    logic [255:0] data0 = rand_beat();

    ctl_clr(40);
    ctl_clr(42);
    ctl_clr(43);
    ctl_clr(44);
    ctl_arm(40, 2'd0, 2'd1);
    in_mb.put(dat_flit(
              VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd40}, 1'b0, 32'h0000_ffff, 4'd0, data0, 1'b0, 1'b0));
    repeat (6) @(posedge clk);
    do_fill(42);
    if (u_dbuf.bs_wr_half[80] !== u_dbuf.bs_fill_half[84]) fail("stale run setup: halves");
    ctl_arm(42, 2'd1, 2'd1);
    ctl_arm(43, 2'd1, 2'd1);
    ctl_arm(44, 2'd1, 2'd1);
    for (int i = 0; i < 40; i++) lld_mb.put('{VH_DST_BUF, 7'd40, 1'b0, rand_beat(), 4'd0});
    repeat (4) @(posedge clk);
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd42}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    for (int b = 0; b < 2; b++) begin
      in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd43}, 1'(b), '1, 4'd0, data0, 1'b0, 1'b0));
      in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd44}, 1'(b), '1, 4'd0, data0, 1'b0, 1'b0));
    end
    repeat (6) @(posedge clk);
    if (u_dbuf.u_arm.iq_level != 5) fail("stale run setup: beats not queued");
    ctl_arm(43, 2'd2, 2'd1);
    ctl_arm(44, 2'd2, 2'd1);
    exp_strays += 4;
    while (lld_mb.num() > 2) @(posedge clk);
    for (int i = 0; i < 16; i++) begin
      in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd50}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
      exp_strays++;
    end
    repeat (40) @(posedge clk);
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));
    if (logged[VH_EV_DAT_STRAY] != strays) fail("stale run: strays counted but not logged");
    if (done_fq[43].size() != 0 || done_fq[44].size() != 0) fail("stale beats completed a line");
    ctl_clr(40);
    ctl_clr(42);
    ctl_clr(43);
    ctl_clr(44);
  endtask

  // Completion generator cases
  task automatic directed_cmp();
    logic [VH_DAT_W-1:0] f;
    logic [255:0] data[8];
    logic [3:0] psn[8];
    int at, at_prev;
    int sent_before;
    int counts[3];
    int guard;

    // Unloaded LLC return reaches egress the next cycle
    write_hdr(5, 7'd21, 8'h34, {1'b0, 2'd2, 6'd5}, VH_ST_UC);
    @(negedge clk);
    lld_cmp_book_valid = 1'b1;
    @(negedge clk);
    lld_cmp_book_valid = 1'b0;
    lld_egr_cycle = -1;
    data[0] = rand_beat();
    data[1] = rand_beat();
    lld_mb.put('{VH_DST_EGR, 7'd5, 1'b0, data[0], 4'd0});
    lld_mb.put('{VH_DST_EGR, 7'd5, 1'b1, data[1], 4'd4});
    sent_before = sent_cnt;
    pop_dat(f, at);
    if (at != lld_egr_cycle + 1)
      fail($sformatf("LLC to egress took %0d cycles", at - lld_egr_cycle));
    check_flit(f, 7'd21, 8'h34, {1'b0, 2'd2, 6'd5}, VH_ST_UC, VH_ERR_OK, 1'b0, data[0], 4'd0,
               "LLC beat 0");
    pop_dat(f, at);
    check_flit(f, 7'd21, 8'h34, {1'b0, 2'd2, 6'd5}, VH_ST_UC, VH_ERR_OK, 1'b1, data[1], 4'd4,
               "LLC beat 1");
    repeat (3) @(posedge clk);
    if (sent_cnt != sent_before + 1) fail("sent pulse for LLC line");

    // A line dropped for refetch hands its booking back
    @(negedge clk);
    lld_cmp_book_valid = 1'b1;
    @(negedge clk);
    lld_cmp_book_valid = 1'b0;
    repeat (3) @(negedge clk);
    lld_cmp_unbook_valid = 1'b1;
    @(negedge clk);
    lld_cmp_unbook_valid = 1'b0;

    // Bookings fill the queue while egress is stalled
    egr_cmp_dat_ready = 1'b0;
    for (int l = 0; l < 4; l++) write_hdr(10 + l, 7'(l), 8'(l), {1'b0, 2'd0, 6'(10 + l)}, VH_ST_SC);
    for (int l = 0; l < 4; l++) begin
      @(posedge clk);
      if (!cmp_lld_book_ready) fail("booking refused with room");
      @(negedge clk);
      lld_cmp_book_valid = 1'b1;
      @(negedge clk);
      lld_cmp_book_valid = 1'b0;
    end
    @(posedge clk);
    if (cmp_lld_book_ready) fail("booking allowed beyond the queue");
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        data[l*2+b] = rand_beat();
        psn[l*2+b]  = rand_psn();
        lld_mb.put('{VH_DST_EGR, 7'(10 + l), 1'(b), data[l*2+b], psn[l*2+b]});
      end
    end
    repeat (20) @(posedge clk);
    // Seven beats queued and one in the output register leave room for one beat only
    if (cmp_lld_book_ready) fail("booking allowed with room for one beat");
    @(negedge clk);
    egr_cmp_dat_ready = 1'b1;
    for (int l = 0; l < 4; l++) begin
      for (int b = 0; b < 2; b++) begin
        pop_dat(f, at);
        check_flit(f, 7'(l), 8'(l), {1'b0, 2'd0, 6'(10 + l)}, VH_ST_SC, VH_ERR_OK, 1'(b),
                   data[l*2+b], psn[l*2+b], "queued LLC beat");
      end
    end
    @(posedge clk);
    if (!cmp_lld_book_ready) fail("bookings not returned");

    // Lines are granted in turn, so a long LLC queue does not hold back the others. The LLC
    // lines come from three trackers, because a tracker sends one line per header.
    egr_cmp_dat_ready = 1'b0;
    for (int l = 0; l < 3; l++)
      write_hdr(23 + l, 7'(43 + l), 8'h80, {1'b0, 2'd0, 6'(23 + l)}, VH_ST_SC);
    write_hdr(21, 7'd41, 8'h81, {1'b0, 2'd0, 6'd21}, VH_ST_SC);
    write_hdr(22, 7'd42, 8'h82, {1'b0, 2'd0, 6'd22}, VH_ST_UC);
    for (int l = 0; l < 3; l++) begin
      @(negedge clk);
      lld_cmp_book_valid = 1'b1;
      @(negedge clk);
      lld_cmp_book_valid = 1'b0;
      for (int b = 0; b < 2; b++) lld_mb.put('{VH_DST_EGR, 7'(23 + l), 1'(b), rand_beat(), 4'd0});
    end
    mem_mb.put('{VH_DST_EGR, 7'd21, 1'b0, rand_beat(), 4'd0});
    mem_mb.put('{VH_DST_EGR, 7'd21, 1'b1, rand_beat(), 4'd0});
    send_cmp_dat(22, 1'b1);
    repeat (10) @(posedge clk);
    @(negedge clk);
    egr_cmp_dat_ready = 1'b1;
    begin
      int llc_lines = 0;
      int others = 0;
      for (int i = 0; i < 10; i++) begin
        pop_dat(f, at);
        if (f[VH_DAT_BEAT_BIT] == 1'b0) begin
          if (f[VH_DAT_TXN_LSB+:8] == 8'h80) llc_lines++;
          else if (llc_lines < 3) others++;
        end
      end
      if (others != 2) fail("LLC lines starve the other sources");
    end

    // Malformed read, atomic and writeback
    @(negedge clk);
    ing_err_valid = 1'b1;
    ing_err_opc   = VH_REQ_RD_SHARED;
    ing_err_src   = 7'd17;
    ing_err_txnid = 8'h5a;
    @(posedge clk);
    while (!cmp_ing_err_ready) @(posedge clk);
    @(negedge clk);
    ing_err_opc   = VH_REQ_ATOM_CAS;
    ing_err_src   = 7'd33;
    ing_err_txnid = 8'h11;
    @(posedge clk);
    while (!cmp_ing_err_ready) @(posedge clk);
    @(negedge clk);
    ing_err_opc   = VH_REQ_WB_DIRTY;
    ing_err_src   = 7'd2;
    ing_err_txnid = 8'h77;
    @(posedge clk);
    while (!cmp_ing_err_ready) @(posedge clk);
    @(negedge clk);
    ing_err_valid = 1'b0;
    pop_dat(f, at_prev);
    check_flit(f, 7'd17, 8'h5a, 9'd0, VH_ST_I, VH_ERR_DERR, 1'b0, '0, 4'hf, "error read beat 0");
    pop_dat(f, at);
    check_flit(f, 7'd17, 8'h5a, 9'd0, VH_ST_I, VH_ERR_DERR, 1'b1, '0, 4'hf, "error read beat 1");
    if (at != at_prev + 1) fail("error CompData beats not back to back");
    pop_dat(f, at);
    check_flit(f, 7'd33, 8'h11, 9'd0, VH_ST_I, VH_ERR_DERR, 1'b0, '0, 4'hf, "error atomic");
    guard = 0;
    while (rsp_q.size() == 0) begin
      @(posedge clk);
      if (++guard > 20) fail("no error Comp");
    end
    begin
      logic [VH_RSP_W-1:0] r = rsp_q.pop_front();
      if (r[VH_RSP_OPC_LSB+:4] !== VH_RSP_COMP || r[VH_RSP_TGT_LSB+:7] !== 7'd2 ||
          r[VH_RSP_TXN_LSB+:8] !== 8'h77 || r[VH_RSP_ERR_LSB+:2] !== VH_ERR_DERR ||
          r[VH_RSP_SRC_LSB+:7] !== HOME_ID || r[VH_RSP_HTID_LSB+:9] !== 9'd0)
        fail("error Comp fields");
    end

    // Three RSP sources held together share the channel
    @(negedge clk);
    ing_err_valid     = 1'b1;
    ing_err_opc       = VH_REQ_EVICT;
    ing_err_src       = 7'd1;
    ing_err_txnid     = 8'd1;
    arb_cmp_rsp_valid = 1'b1;
    arb_cmp_rsp_opc   = VH_RSP_RETRY_ACK;
    arb_cmp_rsp_tgt   = 7'd4;
    arb_cmp_rsp_txnid = 8'd9;
    arb_cmp_rsp_qos   = 2'd3;
    trk_cmp_rsp_valid = 1'b1;
    trk_cmp_rsp_opc   = VH_RSP_COMP_DBID;
    trk_cmp_rsp_tgt   = 7'd8;
    trk_cmp_rsp_txnid = 8'd3;
    trk_cmp_rsp_htid  = 9'h45;
    trk_cmp_rsp_resp  = VH_ST_I;
    trk_cmp_rsp_err   = VH_ERR_OK;
    rsp_q.delete();
    begin
      bit stop = 0;
      fork
        begin
          for (int i = 0; i < 90; i++) begin
            @(negedge clk);
            egr_cmp_rsp_ready = ($urandom_range(0, 2) != 0);
          end
          @(negedge clk);
          egr_cmp_rsp_ready = 1'b1;
          stop = 1;
        end
        begin
          do @(posedge clk); while (!(stop && ing_err_valid && cmp_ing_err_ready));
          @(negedge clk);
          ing_err_valid = 1'b0;
        end
        begin
          do @(posedge clk); while (!(stop && arb_cmp_rsp_valid && cmp_arb_rsp_ready));
          @(negedge clk);
          arb_cmp_rsp_valid = 1'b0;
        end
        begin
          do @(posedge clk); while (!(stop && trk_cmp_rsp_valid && cmp_trk_rsp_ready));
          @(negedge clk);
          trk_cmp_rsp_valid = 1'b0;
        end
      join
    end
    repeat (3) @(posedge clk);
    counts = '{0, 0, 0};
    foreach (rsp_q[i]) begin
      case (rsp_q[i][VH_RSP_OPC_LSB+:4])
        VH_RSP_COMP: counts[0]++;
        VH_RSP_RETRY_ACK: begin
          counts[1]++;
          if (rsp_q[i][VH_RSP_QOS_LSB+:2] !== 2'd3) fail("RetryAck qos");
        end
        VH_RSP_COMP_DBID: begin
          counts[2]++;
          if (rsp_q[i][VH_RSP_HTID_LSB+:9] !== 9'h45) fail("CompDBIDResp htid");
        end
        default: fail("unexpected RSP opcode");
      endcase
    end
    if (counts[0] < 15 || counts[1] < 15 || counts[2] < 15 ||
        counts[0] + counts[1] + counts[2] < 50)
      fail($sformatf("RSP sharing %0d %0d %0d", counts[0], counts[1], counts[2]));

    // Memory stream, forced poison, and three sources at once
    write_hdr(6, 7'd30, 8'h66, {1'b0, 2'd3, 6'd6}, VH_ST_UC);
    write_hdr(7, 7'd31, 8'h67, {1'b0, 2'd3, 6'd7}, VH_ST_SC);
    write_hdr(8, 7'd32, 8'h68, {1'b0, 2'd3, 6'd8}, VH_ST_I);
    ctl_clr(8);
    do_fill(8);
    for (int i = 0; i < 4; i++) data[i] = rand_beat();
    sent_before = sent_cnt;
    @(negedge clk);
    lld_cmp_book_valid = 1'b1;
    @(negedge clk);
    lld_cmp_book_valid = 1'b0;
    fork
      begin
        mem_mb.put('{VH_DST_EGR, 7'd6, 1'b0, data[0], 4'd1});
        mem_mb.put('{VH_DST_EGR, 7'd6, 1'b1, data[1], 4'd0});
      end
      begin
        lld_mb.put('{VH_DST_EGR, 7'd7, 1'b0, data[2], 4'd0});
        repeat (2) @(posedge clk);
        lld_mb.put('{VH_DST_EGR, 7'd7, 1'b1, data[3], 4'd0});
      end
      begin
        send_cmp_dat(8, 1'b0);
      end
    join
    begin
      logic [VH_DAT_W-1:0] fl[6];
      int seen7 = 0, seen8 = 0, seen6 = 0;
      logic [255:0] d8  [2];
      logic [ 31:0] be8;
      logic [  3:0] p8  [2];
      for (int b = 0; b < 2; b++) expect_beat(model[8][b], d8[b], be8, p8[b]);
      for (int i = 0; i < 6; i++) pop_dat(fl[i], at);
      for (int i = 0; i < 6; i++) begin
        case (fl[i][VH_DAT_TXN_LSB+:8])
          8'h66: begin
            check_flit(fl[i], 7'd30, 8'h66, {1'b0, 2'd3, 6'd6}, VH_ST_UC, VH_ERR_OK, 1'(seen6),
                       data[seen6], seen6 ? 4'd0 : 4'd1, "memory beat");
            seen6++;
          end
          8'h67: begin
            check_flit(fl[i], 7'd31, 8'h67, {1'b0, 2'd3, 6'd7}, VH_ST_SC, VH_ERR_OK, 1'(seen7),
                       data[2+seen7], 4'd0, "LLC beat");
            if (seen7 == 0 && (i == 5 || fl[i+1][VH_DAT_TXN_LSB+:8] !== 8'h67))
              fail("LLC line split");
            seen7++;
          end
          8'h68: begin
            check_flit(fl[i], 7'd32, 8'h68, {1'b0, 2'd3, 6'd8}, VH_ST_I, VH_ERR_OK, 1'(seen8),
                       d8[seen8], p8[seen8], "buffer beat");
            if (seen8 == 0 && (i == 5 || fl[i+1][VH_DAT_TXN_LSB+:8] !== 8'h68))
              fail("buffer line split");
            seen8++;
          end
          default: fail("unexpected CompData");
        endcase
      end
    end
    repeat (3) @(posedge clk);
    if (sent_cnt != sent_before + 3) fail("sent pulses for three lines");

    // Timeout CompData, its header written in the same cycle
    @(negedge clk);
    trk_cmp_hdr_valid  = 1'b1;
    trk_cmp_hdr_trk    = 6'd6;
    trk_cmp_hdr_tgt    = 7'd30;
    trk_cmp_hdr_txnid  = 8'h99;
    trk_cmp_hdr_htid   = {1'b0, 2'd1, 6'd6};
    trk_cmp_hdr_resp   = VH_ST_UD;
    trk_cmp_hdr_err    = VH_ERR_OK;
    trk_cmp_dat_valid  = 1'b1;
    trk_cmp_dat_trk    = 6'd6;
    trk_cmp_dat_src    = 1'b0;
    trk_cmp_dat_poison = 1'b1;
    @(posedge clk);
    if (!cmp_trk_dat_ready) fail("CompData job not idle");
    @(negedge clk);
    trk_cmp_hdr_valid = 1'b0;
    trk_cmp_dat_valid = 1'b0;
    for (int b = 0; b < 2; b++) begin
      pop_dat(f, at);
      check_flit(f, 7'd30, 8'h99, {1'b0, 2'd1, 6'd6}, VH_ST_UD, VH_ERR_OK, 1'(b), '0, 4'hf,
                 "forced poison");
    end
  endtask

  function automatic logic [VH_DAT_W-1:0] from_node(input logic [VH_DAT_W-1:0] f,
                                                    input logic [6:0] node);
    f[VH_DAT_SRC_LSB+:7] = node;
    return f;
  endfunction

  task automatic sf_arm(input int bi, input logic [1:0] gen, input logic [6:0] node);
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b1;
    sf_dbuf_arm_bi    = 3'(bi);
    sf_dbuf_arm_gen   = gen;
    sf_dbuf_arm_node  = node;
    @(negedge clk);
    sf_dbuf_arm_valid = 1'b0;
  endtask

  // Beats from a node other than the arm's are strays. They must not land and must not count
  // toward the done, whatever their order with the expected sender's beats.
  task automatic directed_wrong_node();
    int prior;
    logic [6:0] wrong;
    logic [6:0] expect_nodes[$];
    logic [255:0] data0 = rand_beat();
    logic [255:0] data1 = rand_beat();
    logic [255:0] other = rand_beat();

    // Writer line: a wrong beat 1 first, then the writer's two beats
    stray_nodes.delete();
    ctl_clr(12);
    ctl_arm(12, 2'd1, 2'd1);
    prior = done_cnt[12];
    wrong = wr_node_of(12) ^ 7'd1;
    expect_nodes.push_back(wrong);
    expect_nodes.push_back(7'd39);
    expect_nodes.push_back(7'd36);
    in_mb.put(
        from_node(
        dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd12}, 1'b1, '1, 4'd0, other, 1'b0, 1'b1), wrong));
    exp_strays++;
    expect_no_done(12, 8);
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd12}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    in_mb.put(
        from_node(
        dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd12}, 1'b1, '1, 4'd0, other, 1'b0, 1'b1), 7'd39));
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd1, 6'd12}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    exp_strays++;
    wait_done(12, prior);
    if (last_flags[12] !== 3'b000) fail("wrong node: writer flags taken from a stray");
    model[12][0] = '{1, data0, '1, 4'd0, 0, '0, 4'd0};
    model[12][1] = '{1, data1, '1, 4'd0, 0, '0, 4'd0};
    repeat (6) @(posedge clk);
    check_buffer(12);

    // Operand from another agent, then from the requester
    ctl_clr(13);
    ctl_arm(13, 2'd2, 2'd2);
    prior = done_cnt[13];
    in_mb.put(
        from_node(
        dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd13}, 1'b0, '1, 4'd0, other, 1'b0, 1'b0), 7'd36));
    exp_strays++;
    expect_no_done(13, 8);
    in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd2, 6'd13}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0));
    wait_done(13, prior);
    repeat (6) @(posedge clk);
    if (opnd_written[13] !== data0[127:0]) fail("wrong node: operand taken from a stray");

    // Snoop data from a core that is not the snooped owner, both beats
    ctl_clr(14);
    ctl_arm(14, 2'd0, 2'd3);
    prior = done_cnt[14];
    wrong = snp_node_of(14) ^ 7'd4;
    expect_nodes.push_back(wrong);
    expect_nodes.push_back(wrong);
    expect_nodes.push_back(7'd13);
    expect_nodes.push_back(7'd0);
    expect_nodes.push_back(7'd1);
    for (int b = 0; b < 2; b++)
      in_mb.put(
          from_node(
          dat_flit(VH_DAT_SNP_DATA, {1'b0, 2'd0, 6'd14}, 1'(b), '1, 4'd0, other, 1'b0, 1'b1), wrong
          ));
    exp_strays += 2;
    expect_no_done(14, 8);
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b0, 2'd0, 6'd14}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b0));
    in_mb.put(dat_flit(VH_DAT_SNP_DATA, {1'b0, 2'd0, 6'd14}, 1'b0, '1, 4'd2, data0, 1'b0, 1'b0));
    wait_done(14, prior);
    if (last_flags[14] !== 3'b001) fail("wrong node: snoop flags taken from a stray");
    model[14][0] = '{0, '0, '0, 4'd0, 1, data0, 4'd2};
    model[14][1] = '{0, '0, '0, 4'd0, 1, data1, 4'd0};
    repeat (6) @(posedge clk);
    check_buffer(14);

    // Back-invalidation open to any core: the first beat fixes the sender of the second
    sf_arm(6, 2'd2, VH_NODE_ANY);
    in_mb.put(
        from_node(
        dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd2, 6'd6}, 1'b1, '1, 4'd0, data1, 1'b0, 1'b1), 7'd12));
    in_mb.put(
        from_node(
        dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd2, 6'd6}, 1'b0, '1, 4'd0, other, 1'b0, 1'b0), 7'd13));
    exp_strays++;
    repeat (10) @(posedge clk);
    if (sf_done_cnt[6] != 0) fail("wrong node: back-invalidation done from two cores");
    in_mb.put(
        from_node(
        dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd2, 6'd6}, 1'b0, '1, 4'd0, data0, 1'b0, 1'b0), 7'd12));
    repeat (10) @(posedge clk);
    if (sf_done_cnt[6] != 1 || sf_done_pdirty[6] !== 1'b1)
      fail("wrong node: back-invalidation done");
    model[70][0] = '{0, '0, '0, 4'd0, 1, data0, 4'd0};
    model[70][1] = '{0, '0, '0, 4'd0, 1, data1, 4'd0};
    check_buffer(70);

    // Back-invalidation of a line with no owner takes no data at all
    sf_arm(7, 2'd1, VH_NODE_NONE);
    for (int b = 0; b < 2; b++)
      in_mb.put(
          from_node(
          dat_flit(VH_DAT_SNP_DATA, {1'b1, 2'd1, 6'd7}, 1'(b), '1, 4'd0, other, 1'b0, 1'b1), 7'(b)
          ));
    exp_strays += 2;
    repeat (10) @(posedge clk);
    if (sf_done_cnt[7] != 0) fail("wrong node: back-invalidation without owner took data");
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));
    if (stray_nodes != expect_nodes) fail("wrong node: strays logged with other nodes");
  endtask

  // ALU writes beside a steady stream of memory returns: each write waits for at most one
  // return, and its data reads back as fill
  task automatic directed_alu_beside_memory();
    int waited;
    int worst = 0;
    logic [255:0] result;
    logic [3:0] psn;

    for (int t = 36; t < 60; t++) begin
      ctl_clr(t);
      mem_issue(t);
    end
    ctl_clr(60);
    ctl_clr(61);
    mem_fast = 1'b1;
    for (int t = 36; t < 60; t++) begin
      for (int b = 0; b < 2; b++) begin
        rtn_t r = '{VH_DST_BUF, 7'(t), 1'(b), rand_beat(), 4'd0};
        model[t][b].fill = 1;
        model[t][b].fill_data = r.data;
        model[t][b].fill_psn = r.psn;
        mem_mb.put(r);
      end
    end
    repeat (3) @(posedge clk);
    for (int w = 0; w < 4; w++) begin
      int trk = 60 + w / 2;
      result = rand_beat();
      psn = 4'(w);
      if (!u_dbuf.mq_valid) fail("ALU beside memory: no memory return queued");
      alu_write(trk, w, result, psn, waited);
      model[trk][w%2] = '{0, '0, '0, 4'd0, 1, result, psn};
      if (waited > worst) worst = waited;
    end
    mem_fast = 1'b0;
    repeat (40) @(posedge clk);
    $display("ALU beside memory: longest wait %0d cycles", worst);
    if (worst > 1) fail("ALU beside memory: an ALU write waited behind several returns");
    for (int t = 36; t < 62; t++) check_buffer(t);
  endtask

  // Log records of events that meet in one cycle: inbound strays every cycle with late memory
  // beats between them, first few enough for the queue and then a burst that overflows it
  task automatic directed_event_burst();
    int strays_before = strays;
    int late_before = late_beats;
    int stray_logged = logged[VH_EV_DAT_STRAY];
    int late_logged = logged[VH_EV_AXI_LATE];
    int offered_before;
    int logged_before;
    logic [255:0] data0 = rand_beat();
    logic [255:0] late_data[$];

    ctl_clr(50);
    ctl_clr(51);
    stray_recs.delete();
    late_recs.delete();
    repeat (20) @(posedge clk);
    if (model_level != 0) fail("event burst: model not idle");
    for (int i = 0; i < 6; i++)
      in_mb.put(from_node(
                dat_flit(
                    VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd50}, 1'(i), '1, 4'd0, data0, 1'b0, 1'b0
                ),
                7'(20 + i)
                ));
    for (int i = 0; i < 3; i++) begin
      late_data.push_back(rand_beat());
      mem_mb.put('{VH_DST_BUF, 7'd51, 1'(i), late_data[i], 4'd0});
    end
    repeat (30) @(posedge clk);
    if (strays != strays_before + 6 || late_beats != late_before + 3)
      fail("event burst: strays or late beats not counted");
    if (logged[VH_EV_DAT_STRAY] != stray_logged + 6 || logged[VH_EV_AXI_LATE] != late_logged + 3)
      fail("event burst: events met in a cycle and were not all logged");
    for (int i = 0; i < 6; i++)
      if (stray_recs[i] !== {7'(20 + i), VH_DAT_WR_DATA, 1'(i), 3'd0, 1'b0, 2'd0, 6'd50})
        fail($sformatf("event burst: stray %0d logged out of order or with other fields", i));
    for (int i = 0; i < 3; i++)
      if (late_recs[i] !== {late_data[i][255:214], 6'd51, late_data[i][5:0], late_data[i][7:6],
                            1'(i), late_data[i][8]})
        fail($sformatf("event burst: late beat %0d logged with other fields", i));

    // Two events a cycle for a while: the queue fills and the rest are only counted
    offered_before = model_offered;
    logged_before = logged[VH_EV_DAT_STRAY] + logged[VH_EV_AXI_LATE];
    strays_before = strays;
    late_before = late_beats;
    for (int i = 0; i < 40; i++)
      in_mb.put(
          from_node(
          dat_flit(VH_DAT_WR_DATA, {1'b0, 2'd0, 6'd50}, 1'(i), '1, 4'd0, data0, 1'b0, 1'b0), 7'(i)
          ));
    for (int i = 0; i < 20; i++) mem_mb.put('{VH_DST_BUF, 7'd51, 1'(i), rand_beat(), 4'd0});
    repeat (80) @(posedge clk);
    if (strays != strays_before + 40 || late_beats != late_before + 20)
      fail("event burst: overflow events not counted");
    if (logged[VH_EV_DAT_STRAY] + logged[VH_EV_AXI_LATE] - logged_before !=
        model_offered - offered_before)
      fail($sformatf(
           "event burst: %0d logged, the queue rule gives %0d",
           logged[VH_EV_DAT_STRAY] + logged[VH_EV_AXI_LATE] - logged_before,
           model_offered - offered_before
           ));
    if (model_offered - offered_before >= 60) fail("event burst: the queue never filled");
    $display("event burst: 60 events, %0d logged", model_offered - offered_before);
  endtask

  // Flip bits of beat 0 of a buffer: one in chunk 0 and two in chunk 2
  task automatic upset_beat(input int buf_idx);
    int addr = buf_idx * 2;
    if (u_dbuf.bs_fill_half[addr] == 0) begin
      u_dbuf.u_read.g_half[0].u_ram.mem[addr][17] ^= 1'b1;
      u_dbuf.u_read.g_half[0].u_ram.mem[addr][2*81+5] ^= 1'b1;
      u_dbuf.u_read.g_half[0].u_ram.mem[addr][2*81+40] ^= 1'b1;
    end else begin
      u_dbuf.u_read.g_half[1].u_ram.mem[addr][17] ^= 1'b1;
      u_dbuf.u_read.g_half[1].u_ram.mem[addr][2*81+5] ^= 1'b1;
      u_dbuf.u_read.g_half[1].u_ram.mem[addr][2*81+40] ^= 1'b1;
    end
  endtask

  // A read that finds a correctable and an uncorrectable chunk, a stray WrData beat and a late
  // memory beat, with the read moved from 6 cycles before to 6 cycles after the stray and the
  // late beat from 3 before to 3 after, so that all four kinds are counted in one cycle at some
  // of the offsets
  int mix_cycles_three;
  int mix_cycles_four;
  bit mix_watch;

  always @(posedge clk) begin
    int kinds;
    if (rst_n && mix_watch) begin
      kinds = int'(dbuf_ev_cnt[VH_EV_BUF_UE]) + int'(dbuf_ev_cnt[VH_EV_BUF_CE]) +
          int'(dbuf_ev_cnt[VH_EV_DAT_STRAY]) + int'(dbuf_ev_cnt[VH_EV_AXI_LATE]);
      if (kinds >= 3) mix_cycles_three++;
      if (kinds == 4) mix_cycles_four++;
    end
  end

  task automatic directed_event_mix();
    logic [255:0] d;
    logic [31:0] be;
    logic [3:0] p;
    logic [VH_DAT_W-1:0] stray;
    int ce_before = ce_events;
    int ue_before = ue_events;
    ctl_clr(50);
    ctl_clr(51);
    ctl_clr(52);
    do_fill(52);
    upset_beat(52);
    repeat (20) @(posedge clk);
    mix_cycles_three = 0;
    mix_cycles_four = 0;
    mix_watch = 1'b1;
    for (int offset = -6; offset <= 6; offset++) begin
      for (int late = -3; late <= 3; late++) begin
        stray = dat_flit(VH_DAT_WR_DATA, 9'd50, 1'b0, '1, 4'd0, rand_beat(), 1'b0, 1'b0);
        fork
          begin
            repeat (6 + offset) @(negedge clk);
            read_port(0, 52, 0, d, be, p);
          end
          begin
            repeat (6) @(negedge clk);
            in_mb.put(from_node(stray, 7'd9));
          end
          begin
            repeat (6 + late) @(negedge clk);
            mem_mb.put('{VH_DST_BUF, 7'd51, 1'b0, rand_beat(), 4'd0});
          end
        join
        repeat (30) @(posedge clk);
      end
    end
    mix_watch = 1'b0;
    upset_beat(52);
    ctl_clr(52);
    if (ce_events != ce_before + 91 || ue_events != ue_before + 91)
      fail("event mix: an upset read not counted");
    $display("event mix: %0d cycles with three kinds, %0d with all four", mix_cycles_three,
             mix_cycles_four);
    if (mix_cycles_four == 0) fail("event mix: no cycle with all four kinds");
  endtask

  // Worst mix for the shared write slot: LLC returns and inbound beats every cycle while
  // memory returns stream in and ALU results wait. The writer beats of the partial writes land
  // first, so the fills of both the LLC and memory are bound to one half. With same_half set,
  // the LLC returns only beat 0 of odd trackers, and so does memory first, so that both want
  // half 0 in every cycle and only the LLC hold lets memory in.
  task automatic directed_shared_wait(input bit same_half);
    int lld_trk[$];
    int mem_trk[$];
    int in_trk[$];
    logic [1:0] gen = 2'd2;
    int waited;
    int alu_worst = 0;
    int holds_before = lld_hold_cycles;

    lld_latency  = 4;
    shared_worst = 0;
    for (int t = 0; t < 16; t++) lld_trk.push_back(2 * t + 1);
    for (int t = 0; t < 12; t++) mem_trk.push_back(2 * t + (same_half ? 35 : 34));
    for (int t = 0; t < 12; t++) in_trk.push_back(2 * t);

    // Writer beats first for the LLC and memory fills
    foreach (lld_trk[i]) partial_write_first(lld_trk[i], gen);
    foreach (mem_trk[i]) partial_write_first(mem_trk[i], gen);
    foreach (mem_trk[i]) mem_issue(mem_trk[i]);
    foreach (in_trk[i]) begin
      ctl_clr(in_trk[i]);
      ctl_arm(in_trk[i], gen, 2'd1);
    end
    ctl_clr(60);
    ctl_clr(61);
    repeat (20) @(posedge clk);

    // Then everything at once
    mem_fast = 1'b1;
    foreach (mem_trk[i]) begin
      for (int b = 0; b < 2; b++) begin
        rtn_t r = '{VH_DST_BUF, 7'(mem_trk[i]), 1'(b), rand_beat(), rand_psn()};
        model[mem_trk[i]][b].fill = 1;
        model[mem_trk[i]][b].fill_data = r.data;
        model[mem_trk[i]][b].fill_psn = r.psn;
        mem_mb.put(r);
      end
    end
    foreach (lld_trk[i]) begin
      for (int b = 0; b < (same_half ? 1 : 2); b++) begin
        rtn_t r = '{VH_DST_BUF, 7'(lld_trk[i]), 1'(b), rand_beat(), rand_psn()};
        model[lld_trk[i]][b].fill = 1;
        model[lld_trk[i]][b].fill_data = r.data;
        model[lld_trk[i]][b].fill_psn = r.psn;
        lld_mb.put(r);
      end
    end
    foreach (in_trk[i]) begin
      for (int b = 0; b < 2; b++) begin
        logic [255:0] data = rand_beat();
        logic [ 31:0] be = rand_be();
        logic [  3:0] psn = rand_psn();
        model[in_trk[i]][b].wr = 1;
        model[in_trk[i]][b].wr_data = data;
        model[in_trk[i]][b].wr_be = be;
        model[in_trk[i]][b].wr_psn = psn;
        in_mb.put(dat_flit(
                  VH_DAT_WR_DATA, {1'b0, gen, 6'(in_trk[i])}, b[0], be, psn, data, 1'b0, 1'b0));
      end
    end
    for (int w = 0; w < 4; w++) begin
      int trk = 60 + w / 2;
      logic [255:0] result = rand_beat();
      logic [3:0] psn = 4'(w);
      alu_write(trk, w, result, psn, waited);
      model[trk][w%2] = '{0, '0, '0, 4'd0, 1, result, psn};
      if (waited > alu_worst) alu_worst = waited;
    end
    while (mem_mb.num() != 0 || lld_mb.num() != 0 || in_mb.num() != 0 || lld_pipe.size() != 0)
      @(posedge clk);
    repeat (40) @(posedge clk);
    mem_fast = 1'b0;
    lld_latency = 0;

    $display(
        "shared slot, fills %0s: longest refusal %0d cycles, ALU wait %0d, LLC held %0d cycles",
        same_half ? "in one half" : "in both halves", shared_worst, alu_worst,
        lld_hold_cycles - holds_before);
    if (shared_worst > 11) fail("shared slot refused for more than 11 cycles in a row");
    if (shared_worst < 4) fail("shared slot never waited long enough to take its turn");
    if (same_half && lld_hold_cycles == holds_before) fail("LLC reads never held");
    foreach (lld_trk[i]) check_buffer(lld_trk[i]);
    foreach (mem_trk[i]) check_buffer(mem_trk[i]);
    foreach (in_trk[i]) check_buffer(in_trk[i]);
    check_buffer(60);
    check_buffer(61);
  endtask

  // Partial WrData of a line, taken in before any fill
  task automatic partial_write_first(input int trk, input logic [1:0] gen);
    int prior;
    ctl_clr(trk);
    ctl_arm(trk, gen, 2'd1);
    prior = done_cnt[trk];
    for (int b = 0; b < 2; b++) begin
      logic [255:0] data = rand_beat();
      logic [ 31:0] be = 32'h0000_ffff >> (8 * b);
      model[trk][b].wr = 1;
      model[trk][b].wr_data = data;
      model[trk][b].wr_be = be;
      model[trk][b].wr_psn = 4'd0;
      in_mb.put(dat_flit(VH_DAT_WR_DATA, {1'b0, gen, 6'(trk)}, b[0], be, 4'd0, data, 1'b0, 1'b0));
    end
    wait_done(trk, prior);
  endtask


  // Late beats around the close of a timed-out tracker. Beats in the window between the timeout
  // notice and the close are strays, and so is a beat in the close cycle, but each still pays its
  // beat of the debt. The beats still missing after the close follow in the next cycle and pay
  // the rest.
  task automatic late_close(input int trk, input logic [1:0] gen, input logic [1:0] kind,
                            input logic [1:0] early, input logic [1:0] closing);
    int prior;
    logic [2:0] opc = (kind == 2'd3) ? VH_DAT_SNP_DATA : VH_DAT_WR_DATA;
    logic [8:0] htid = {1'b0, gen, 6'(trk)};
    logic [1:0] owed = 2'b11 & ~early & ~closing;
    logic [1:0] recorded;
    ctl_clr(trk);
    ctl_arm(trk, gen, kind);
    prior = done_cnt[trk];
    ctl_sem.get(1);
    @(negedge clk);
    trk_dbuf_tmo_valid = 1'b1;
    trk_dbuf_tmo_trk   = trk[5:0];
    @(negedge clk);
    trk_dbuf_tmo_valid = 1'b0;
    repeat (2) @(posedge clk);
    for (int b = 0; b < 2; b++)
      if (early[b]) in_mb.put(dat_flit(opc, htid, 1'(b), '1, 4'd0, rand_beat(), 1'b0, 1'b0));
    @(negedge clk);
    @(posedge clk);
    for (int b = 0; b < 2; b++)
      if (closing[b]) in_mb.put(dat_flit(opc, htid, 1'(b), '1, 4'd0, rand_beat(), 1'b0, 1'b0));
    @(negedge clk);
    trk_dbuf_close_valid = 1'b1;
    trk_dbuf_close_trk   = trk[5:0];
    @(posedge clk);
    if ((closing != 2'b00) && !(ing_dat_valid && trk_dbuf_close_valid))
      fail("close and late beat not in one cycle");
    for (int b = 0; b < 2; b++)
      if (owed[b]) in_mb.put(dat_flit(opc, htid, 1'(b), '1, 4'd0, rand_beat(), 1'b0, 1'b0));
    @(negedge clk);
    trk_dbuf_close_valid = 1'b0;
    ctl_sem.put(1);
    recorded = (kind == 2'd3) ? u_dbuf.u_owe.snp_miss[trk] : u_dbuf.u_owe.wr_miss[trk];
    exp_strays += 2;
    for (int b = 0; b < 2; b++) begin
      if (kind == 2'd3) model_missing_fill(trk, b);
      else model_missing_wr(trk, b);
    end
    wait_done(trk, prior);
    if (last_flags[trk][0] !== 1'b1) fail("late close done without poison");
    if (recorded !== owed)
      fail($sformatf("buffer %0d kind %0d: debt %b recorded, %b owed", trk, kind, recorded, owed));
    repeat (4) @(posedge clk);
    if (dbuf_trk_owed[trk]) fail($sformatf("buffer %0d: debt kept after every beat came", trk));
    check_buffer(trk);
  endtask

  // The same beats into a back-invalidation buffer are taken, up to the close cycle
  task automatic late_close_bi(input int bi, input logic [1:0] gen, input logic [1:0] early,
                               input logic [1:0] closing);
    int prior = sf_done_cnt[bi];
    int buf_idx = 64 + bi;
    logic [8:0] htid = {1'b1, gen, 6'(bi)};
    logic [1:0] owed = 2'b11 & ~early & ~closing;
    logic [1:0] recorded;
    logic [255:0] data;
    sf_arm(bi, gen, snp_node_of(buf_idx));
    for (int b = 0; b < 2; b++) begin
      model[buf_idx][b] = '{0, '0, '0, 4'd0, 0, '0, 4'd0};
      if (owed[b]) model_missing_fill(buf_idx, b);
    end
    repeat (2) @(posedge clk);
    for (int b = 0; b < 2; b++)
      if (early[b]) begin
        data = rand_beat();
        model[buf_idx][b] = '{0, '0, '0, 4'd0, 1, data, 4'd0};
        in_mb.put(dat_flit(VH_DAT_SNP_DATA, htid, 1'(b), '1, 4'd0, data, 1'b0, 1'b0));
      end
    @(negedge clk);
    @(posedge clk);
    for (int b = 0; b < 2; b++)
      if (closing[b]) begin
        data = rand_beat();
        model[buf_idx][b] = '{0, '0, '0, 4'd0, 1, data, 4'd0};
        in_mb.put(dat_flit(VH_DAT_SNP_DATA, htid, 1'(b), '1, 4'd0, data, 1'b0, 1'b0));
      end
    @(negedge clk);
    sf_dbuf_close_valid = 1'b1;
    sf_dbuf_close_bi    = 3'(bi);
    @(posedge clk);
    if ((closing != 2'b00) && !(ing_dat_valid && sf_dbuf_close_valid))
      fail("back-invalidation close and late beat not in one cycle");
    for (int b = 0; b < 2; b++)
      if (owed[b]) begin
        in_mb.put(dat_flit(VH_DAT_SNP_DATA, htid, 1'(b), '1, 4'd0, rand_beat(), 1'b0, 1'b0));
        exp_strays++;
      end
    @(negedge clk);
    sf_dbuf_close_valid = 1'b0;
    recorded = u_dbuf.u_owe.bi_miss[{bi[2:0], gen}];
    if (recorded !== owed)
      fail($sformatf("entry %0d: debt %b recorded, %b owed", bi, recorded, owed));
    repeat (8) @(posedge clk);
    if (sf_done_cnt[bi] != prior + 1) fail("back-invalidation close not reported once");
    if (dbuf_sf_owed_use[{bi[2:0], gen}])
      fail($sformatf("entry %0d: debt kept after every beat came", bi));
    check_buffer(buf_idx);
  endtask

  task automatic directed_late_payment();
    // WrData
    late_close(40, 2'd1, 2'd1, 2'b01, 2'b10);
    late_close(41, 2'd2, 2'd1, 2'b00, 2'b01);
    late_close(42, 2'd3, 2'd1, 2'b10, 2'b00);
    late_close(43, 2'd0, 2'd1, 2'b00, 2'b00);
    // SnpData
    late_close(44, 2'd1, 2'd3, 2'b01, 2'b10);
    late_close(45, 2'd2, 2'd3, 2'b00, 2'b10);
    late_close(46, 2'd3, 2'd3, 2'b10, 2'b00);
    // Back-invalidation SnpData
    late_close_bi(2, 2'd1, 2'b01, 2'b10);
    late_close_bi(3, 2'd2, 2'b00, 2'b01);
    late_close_bi(4, 2'd3, 2'b10, 2'b00);
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    lld_latency = 0;
    lld_second = 1'b0;
    lld_hold_cycles = 0;
    strays = 0;
    late_beats = 0;
    cov_rd_held = 0;
    exp_strays = 0;
    ce_events = 0;
    ue_events = 0;
    sent_cnt = 0;
    idle_inputs();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    directed_dbuf();
    directed_close();
    directed_extra_beats();
    directed_wrong_node();
    directed_mem_close();
    directed_queued_read();
    directed_late_run();
    directed_cmp();
    directed_quiet_sender();
    directed_late_payment();

    // Random transactions on sixteen trackers at a time, with egress backpressure
    fork
      begin
        repeat (8000) begin
          @(negedge clk);
          egr_cmp_dat_ready = ($urandom_range(0, 3) != 0);
        end
        egr_cmp_dat_ready = 1'b1;
      end
    join_none
    for (int t = 0; t < 16; t++) begin
      fork
        automatic int thread = t;
        begin
          for (int i = 0; i < 80; i++) random_txn(16 + thread + 16 * (i % 3));
        end
      join_none
    end
    wait fork;
    repeat (10) @(posedge clk);
    if (strays != exp_strays) fail($sformatf("strays %0d, expected %0d", strays, exp_strays));
    // The second upset read also carries the first, still uncorrected, single-bit error
    if (ce_events != 2 || ue_events != 1) fail("unexpected ECC events");
    if (late_beats != 3) fail($sformatf("%0d late memory beats, expected 3", late_beats));
    if (logged[VH_EV_DAT_STRAY] != strays || logged[VH_EV_AXI_LATE] != late_beats ||
        logged[VH_EV_BUF_CE] != ce_events || logged[VH_EV_BUF_UE] != ue_events)
      fail("events counted but not logged");
    if (model_offered != logged[VH_EV_DAT_STRAY] + logged[VH_EV_AXI_LATE] +
        logged[VH_EV_BUF_CE] + logged[VH_EV_BUF_UE])
      fail("log offers differ from the queue model");
    directed_alu_beside_memory();
    order_check = 1'b1;
    directed_event_burst();
    directed_event_mix();
    order_check = 1'b0;
    $display("event order: %0d offers checked", order_checked);
    if (order_queue.size() != 0 || order_checked < 50) fail("event order: too few offers checked");
    directed_shared_wait(1'b0);
    directed_shared_wait(1'b1);
    $display(
        "two writes %0d, inbound waits %0d, memory waits %0d, fills dropped %0d, merged reads %0d",
        cov_two_writes, cov_ing_wait, cov_mem_wait, cov_fill_dropped, cov_merge_read);
    if (cov_two_writes == 0 || cov_fill_dropped == 0 || cov_merge_read == 0)
      fail("placement corners not reached");
    $display("max inbound queue %0d", max_iq);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    fail("timeout");
  end

endmodule

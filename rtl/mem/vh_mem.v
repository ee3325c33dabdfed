// The memory interface is an AXI4 master with 48 read slots and the 32-slot write queue. Each
// tracker has at most one memory read waiting here. It goes out on AR once no older
// unacknowledged write of its line is left, and its beats go to the egress or a line buffer as
// the sink takes them. A read held on a write that fails is answered from that write's data
// with every chunk poisoned. When the read was granted UC, the tracker is first told to mark
// it dirty, and the requester then owns the line instead of the LLC.
`include "vh_widths.vh"

module vh_mem #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,
    input wire [`VH_SLICE_W-1:0] strap_slice_idx,
    input wire dir_init_done,
    input wire [`VH_SLA_W-1:0] dir_p1_sla,
    output wire [`VH_AXI_ID_W-1:0] axi_awid,
    output wire [`VH_PA_W-1:0] axi_awaddr,
    output wire [`VH_AXI_LEN_W-1:0] axi_awlen,
    output wire [`VH_AXI_SIZE_W-1:0] axi_awsize,
    output wire [`VH_AXI_BURST_W-1:0] axi_awburst,
    output wire axi_awvalid,
    input wire axi_awready,
    output wire [`VH_BEAT_W-1:0] axi_wdata,
    output wire [`VH_BE_W-1:0] axi_wstrb,
    output wire axi_wlast,
    output wire [`VH_AXI_USER_W-1:0] axi_wuser,
    output wire axi_wvalid,
    input wire axi_wready,
    input wire [`VH_AXI_ID_W-1:0] axi_bid,
    input wire [`VH_AXI_RESP_W-1:0] axi_bresp,
    input wire axi_bvalid,
    output wire axi_bready,
    output wire [`VH_AXI_ID_W-1:0] axi_arid,
    output wire [`VH_PA_W-1:0] axi_araddr,
    output wire [`VH_AXI_LEN_W-1:0] axi_arlen,
    output wire [`VH_AXI_SIZE_W-1:0] axi_arsize,
    output wire [`VH_AXI_BURST_W-1:0] axi_arburst,
    output wire axi_arvalid,
    input wire axi_arready,
    input wire [`VH_AXI_ID_W-1:0] axi_rid,
    input wire [`VH_BEAT_W-1:0] axi_rdata,
    input wire [`VH_AXI_RESP_W-1:0] axi_rresp,
    input wire axi_rlast,
    input wire [`VH_AXI_USER_W-1:0] axi_ruser,
    input wire axi_rvalid,
    output wire axi_rready,
    input wire dir_p4_mem_rd_valid,
    input wire [`VH_LINE_W-1:0] dir_p4_mem_rd_line,
    input wire [`VH_TRK_W-1:0] dir_p4_mem_rd_trk,
    input wire [`VH_DST_W-1:0] dir_p4_mem_rd_dst,
    input wire trk_cmp_hdr_valid,
    input wire [`VH_TRK_W-1:0] trk_cmp_hdr_trk,
    input wire [`VH_RESP_W-1:0] trk_cmp_hdr_resp,
    input wire dir_p4_wq_valid,
    input wire [`VH_LINE_W-1:0] dir_p4_wq_line,
    input wire dir_p4_wq_src_llc,
    // The data array reads the way itself, so set and way are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [SET_W-1:0] dir_p4_wq_set,
    input wire [`VH_WAY_W-1:0] dir_p4_wq_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_BUF_W-1:0] dir_p4_wq_buf,
    input wire dir_p4_wq_notify,
    input wire [`VH_TRK_W-1:0] dir_p4_wq_trk,
    input wire trk_free_valid,
    input wire [`VH_TRK_W-1:0] trk_free_idx,
    input wire dir_p4_restore_drop_valid,
    input wire [`VH_WQ_SLOT_W-1:0] dir_p4_restore_drop_slot,
    input wire lld_rtn_valid,
    input wire [`VH_DST_W-1:0] lld_rtn_dst,
    input wire [`VH_BUF_W-1:0] lld_rtn_idx,
    input wire lld_rtn_beat,
    // Write-queue returns always come as two beats in order, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire lld_rtn_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_BEAT_W-1:0] lld_rtn_data,
    input wire [`VH_PSN_W-1:0] lld_rtn_poison,
    input wire trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,
    input wire dbuf_mem_rd_ready,
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    // Memory writes carry whole lines, and the return timing is fixed at two cycles
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_BE_W-1:0] dbuf_rd_be,
    input wire dbuf_mem_rd_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_PSN_W-1:0] dbuf_rd_poison,
    input wire dbuf_mem_rtn_ready,
    input wire cmp_mem_rtn_ready,
    input wire trk_mem_p0_gnt,
    input wire lld_mem_rd_valid,
    input wire [`VH_WQ_SLOT_W-1:0] lld_mem_rd_slot,
    input wire lld_mem_rd_beat,
    output wire mem_lld_rd_ready,
    output wire mem_lld_rd_rvalid,
    output wire [`VH_BEAT_W-1:0] mem_lld_rd_data,
    output wire [`VH_PSN_W-1:0] mem_lld_rd_poison,
    output wire mem_p3_wq_full,
    output wire mem_p3_wq_match,
    output wire [`VH_WQ_SLOT_W-1:0] mem_wq_slot_next,
    output wire mem_rtn_valid,
    output wire [`VH_DST_W-1:0] mem_rtn_dst,
    output wire [`VH_TRK_W-1:0] mem_rtn_trk,
    output wire mem_rtn_beat,
    output wire mem_rtn_last,
    output wire [`VH_BEAT_W-1:0] mem_rtn_data,
    output wire [`VH_PSN_W-1:0] mem_rtn_poison,
    output wire mem_rtn_served,
    output wire [`VH_AXI_ID_W-1:0] mem_rtn_rid,
    output wire [`VH_AXI_RESP_W-1:0] mem_rtn_rresp,
    output wire [`VH_LINE_W-1:0] mem_rtn_line,
    output wire mem_trk_rd_done_valid,
    output wire [`VH_TRK_W-1:0] mem_trk_rd_done_trk,
    output wire mem_trk_rd_done_poison,
    output wire mem_trk_rd_taken_valid,
    output wire [`VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    output wire [1:0] mem_cmp_rtn_valid,
    output wire [2*`VH_TRK_W-1:0] mem_cmp_rtn_trk,
    output wire mem_trk_rd_dirty_valid,
    output wire [`VH_TRK_W-1:0] mem_trk_rd_dirty_trk,
    output wire mem_trk_wr_done_valid,
    output wire [`VH_TRK_W-1:0] mem_trk_wr_done_trk,
    output wire mem_trk_wr_done_err,
    output wire mem_dbuf_rd_valid,
    output wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    output wire mem_dbuf_rd_beat,
    output wire mem_p0_req_valid,
    output wire [`VH_WQ_SLOT_W-1:0] mem_p0_req_slot,
    output wire [`VH_SLA_W-1:0] mem_p0_req_sla,
    output wire mem_ev_valid,
    output wire [`VH_EV_W-1:0] mem_ev_class,
    output wire [`VH_PA_W-1:0] mem_ev_addr,
    output wire [`VH_NODE_W-1:0] mem_ev_node,
    output wire [`VH_EV_INFO_W-1:0] mem_ev_info,
    output wire [`VH_EV_N-1:0] mem_ev_cnt,
    output wire mem_perf_rd,
    output wire mem_perf_wr
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam READ_SLOT_W = VH_AXI_ID_W;

  // Write queue
  reg [VH_WQ_SLOT_N-1:0] read_hold_slots;
  wire serve_read_valid;
  wire [VH_WQ_SLOT_W-1:0] serve_slot;
  wire serve_beat;
  wire serve_read_ready;
  wire serve_take;
  wire serve_take_ok;
  wire [VH_WQ_SLOT_W-1:0] detach_slot;
  wire detach_take;
  wire detach_take_ok;
  wire serve_rdata_valid;
  wire [VH_BEAT_W-1:0] serve_rdata;
  wire [VH_LINE_W-1:0] serve_line;
  wire wq_read_hold;
  wire wq_read_serve;
  wire [VH_WQ_SLOT_W-1:0] wq_read_slot;
  wire wq_b_valid;
  wire [VH_WQ_SLOT_W-1:0] wq_b_slot;
  wire wq_b_err;
  wire wq_ev_valid;
  wire [VH_EV_W-1:0] wq_ev_class;
  wire [VH_PA_W-1:0] wq_ev_addr;
  wire [VH_EV_INFO_W-1:0] wq_ev_info;
  wire [VH_EV_N-1:0] wq_ev_cnt;

  vh_mem_wq u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(strap_slice_idx),
      .dir_init_done(dir_init_done),
      .dir_p1_sla(dir_p1_sla),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wuser(axi_wuser),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .dir_p4_wq_valid(dir_p4_wq_valid),
      .dir_p4_wq_line(dir_p4_wq_line),
      .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
      .dir_p4_wq_buf(dir_p4_wq_buf),
      .dir_p4_wq_notify(dir_p4_wq_notify),
      .dir_p4_wq_trk(dir_p4_wq_trk),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
      .dir_p4_mem_rd_line(dir_p4_mem_rd_line),
      .dir_p4_restore_drop_valid(dir_p4_restore_drop_valid),
      .dir_p4_restore_drop_slot(dir_p4_restore_drop_slot),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .read_hold_slots(read_hold_slots),
      .serve_read_valid(serve_read_valid),
      .serve_read_slot(serve_slot),
      .serve_read_beat(serve_beat),
      .serve_take_valid(serve_take),
      .detach_slot(detach_slot),
      .detach_take_valid(detach_take),
      .detach_take_ok(detach_take_ok),
      .mem_p3_wq_full(mem_p3_wq_full),
      .mem_p3_wq_match(mem_p3_wq_match),
      .mem_wq_slot_next(mem_wq_slot_next),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .mem_p0_req_valid(mem_p0_req_valid),
      .mem_p0_req_slot(mem_p0_req_slot),
      .mem_p0_req_sla(mem_p0_req_sla),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_rvalid(mem_lld_rd_rvalid),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .serve_read_ready(serve_read_ready),
      .serve_take_ok(serve_take_ok),
      .serve_rdata_valid(serve_rdata_valid),
      .serve_rdata(serve_rdata),
      .serve_read_line(serve_line),
      .wq_read_hold(wq_read_hold),
      .wq_read_serve(wq_read_serve),
      .wq_read_slot(wq_read_slot),
      .wq_b_valid(wq_b_valid),
      .wq_b_slot(wq_b_slot),
      .wq_b_err(wq_b_err),
      .wq_ev_valid(wq_ev_valid),
      .wq_ev_class(wq_ev_class),
      .wq_ev_addr(wq_ev_addr),
      .wq_ev_info(wq_ev_info),
      .wq_ev_cnt(wq_ev_cnt),
      .wq_perf_wr(mem_perf_wr)
  );

  // One-hot decode built from two predecoded halves, which is far smaller than comparing the
  // index against every constant
  function [VH_WQ_SLOT_N-1:0] slot_hot;
    input [VH_WQ_SLOT_W-1:0] slot;
    reg [3:0] high;
    reg [7:0] low;
    integer w;
    begin
      high = 4'd1 << slot[4:3];
      low  = 8'd1 << slot[2:0];
      for (w = 0; w < VH_WQ_SLOT_N; w = w + 1) slot_hot[w] = high[w/8] && low[w%8];
    end
  endfunction

  // Read requests, one per tracker
  reg [VH_TRK_N-1:0] request_valid;
  reg [VH_TRK_N-1:0] request_hold;
  reg [VH_TRK_N-1:0] request_serve;
  reg [VH_TRK_N-1:0] request_own;
  reg [VH_MEM_ROW_W-1:0] request_row[0:VH_TRK_N-1];
  reg [VH_DST_W-1:0] request_dst[0:VH_TRK_N-1];
  reg [VH_WQ_SLOT_W-1:0] request_slot[0:VH_TRK_N-1];

  // A B in the same cycle settles a hold that the lookup has just reported
  wire new_b_hit = wq_b_valid && (wq_b_slot == wq_read_slot);
  wire new_hold = wq_read_hold && !new_b_hit;
  wire new_serve = wq_read_serve || (wq_read_hold && new_b_hit && wq_b_err);

  // The header of a read's pass leaves the tracker in its P4 cycle. Only a read granted UC to
  // the egress can take over a dirty line, the same test the tracker applies to the notice.
  wire new_own = (dir_p4_mem_rd_dst == VH_DST_EGR) && trk_cmp_hdr_valid
      && (trk_cmp_hdr_trk == dir_p4_mem_rd_trk) && (trk_cmp_hdr_resp == VH_ST_UC);

  // AR choice
  reg [VH_TRK_N-1:0] ar_candidates;
  always @* begin : ar_ready
    integer t;
    for (t = 0; t < VH_TRK_N; t = t + 1)
    ar_candidates[t] = request_valid[t] && !request_hold[t] && !request_serve[t];
  end

  // Only the arbiter's index is used, not its one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VH_TRK_N-1:0] ar_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [READ_SLOT_W-1:0] read_slot_free_idx;
  wire read_slot_free_any;

  wire ar_load;
  wire [VH_TRK_W-1:0] ar_pick;
  wire ar_any;
  vh_rr_arb #(
      .N(VH_TRK_N)
  ) u_ar_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(ar_candidates),
      .arb_take(ar_load && read_slot_free_any),
      .arb_gnt(ar_grant),
      .arb_gnt_idx(ar_pick),
      .arb_any(ar_any)
  );
  wire ar_issue = ar_load && read_slot_free_any && ar_any;

  // Address rows
  wire [VH_MEM_ROW_W-1:0] row_new;
  // Only the checker looks at whether a row is free
  /* verilator lint_off UNUSEDSIGNAL */
  wire row_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VH_LINE_W-1:0] ar_line;

  vh_mem_axi_addr u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .addr_load(ar_load),
      .addr_issue(ar_issue),
      .addr_id(read_slot_free_idx),
      .axi_axvalid(axi_arvalid),
      .axi_axready(axi_arready),
      .axi_axid(axi_arid),
      .axi_axlen(axi_arlen),
      .axi_axsize(axi_arsize),
      .axi_axburst(axi_arburst),
      .addr_perf(mem_perf_rd)
  );
  assign axi_araddr = {ar_line, {VH_LINE_LSB{1'b0}}};

  // Serve engine
  reg [VH_TRK_N-1:0] serve_candidates;
  always @* begin : serve_ready
    integer t;
    for (t = 0; t < VH_TRK_N; t = t + 1) serve_candidates[t] = request_valid[t] && request_serve[t];
  end

  wire [VH_TRK_W-1:0] serve_pick;
  wire serve_start;
  wire serve_busy;
  wire serve_block;
  wire serve_push;
  wire [VH_TRK_W-1:0] serve_trk;
  wire [VH_DST_W-1:0] serve_dst;
  wire rtn_empty;

  vh_mem_serve u_serve (
      .clk(clk),
      .rst_n(rst_n),
      .serve_candidates(serve_candidates),
      .serve_pick(serve_pick),
      .serve_pick_own(request_own[serve_pick]),
      .serve_pick_dst(request_dst[serve_pick]),
      .serve_pick_slot(request_slot[serve_pick]),
      .serve_start(serve_start),
      .serve_wait(detach_take),
      .serve_busy(serve_busy),
      .serve_block(serve_block),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .rtn_empty(rtn_empty),
      .serve_read_valid(serve_read_valid),
      .serve_slot(serve_slot),
      .serve_beat(serve_beat),
      .serve_read_ready(serve_read_ready),
      .serve_take_ok(serve_take_ok),
      .serve_rdata_valid(serve_rdata_valid),
      .serve_take(serve_take),
      .serve_push(serve_push),
      .serve_trk(serve_trk),
      .serve_dst(serve_dst)
  );

  // A read granted UC whose tracker times out while it waits on a write of its line never gets
  // memory's data, so the requester takes the line dirty as a served reader does and its
  // poisoned CompData goes out UD. The serve engine leaves its notice for a cycle meanwhile.
  wire detach_waiting = trk_mem_detach_valid && request_valid[trk_mem_detach_trk]
      && request_own[trk_mem_detach_trk]
      && (request_hold[trk_mem_detach_trk] || request_serve[trk_mem_detach_trk]);
  assign detach_slot = request_slot[trk_mem_detach_trk];
  assign detach_take = detach_waiting && detach_take_ok;

  assign mem_trk_rd_dirty_valid = serve_take || detach_take;
  assign mem_trk_rd_dirty_trk = detach_take ? trk_mem_detach_trk : serve_trk;

  // Return FIFO
  wire rtn_in_valid;
  wire rtn_in_ready;
  wire rtn_head_drop;

  // Slots that reads are waiting on
  always @* begin : hold_slots
    integer t;
    read_hold_slots = {VH_WQ_SLOT_N{1'b0}};
    for (t = 0; t < VH_TRK_N; t = t + 1) begin
      if (request_valid[t] && (request_hold[t] || request_serve[t]))
        read_hold_slots = read_hold_slots | slot_hot(request_slot[t]);
    end
    if (serve_busy) read_hold_slots[serve_slot] = 1'b1;
  end

  // Request table update
  always @(posedge clk or negedge rst_n) begin : request_regs
    integer t;
    if (!rst_n) begin
      for (t = 0; t < VH_TRK_N; t = t + 1) begin
        request_valid[t] <= 1'b0;
        request_hold[t]  <= 1'b0;
        request_serve[t] <= 1'b0;
        request_own[t]   <= 1'b0;
      end
    end else begin
      for (t = 0; t < VH_TRK_N; t = t + 1) begin
        if (request_valid[t] && request_hold[t] && wq_b_valid && (request_slot[t] == wq_b_slot)) begin
          request_hold[t] <= 1'b0;
          if (wq_b_err) request_serve[t] <= 1'b1;
        end
        if ((ar_issue && (ar_pick == t[VH_TRK_W-1:0]))
            || (serve_start && (serve_pick == t[VH_TRK_W-1:0]))
            || (trk_mem_detach_valid && (trk_mem_detach_trk == t[VH_TRK_W-1:0]))) begin
          request_valid[t] <= 1'b0;
          request_hold[t]  <= 1'b0;
          request_serve[t] <= 1'b0;
        end
        if (dir_p4_mem_rd_valid && (dir_p4_mem_rd_trk == t[VH_TRK_W-1:0])) begin
          request_valid[t] <= 1'b1;
          request_hold[t]  <= new_hold;
          request_serve[t] <= new_serve;
          request_own[t]   <= new_own;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dir_p4_mem_rd_valid) begin
      request_row[dir_p4_mem_rd_trk]  <= row_new;
      request_dst[dir_p4_mem_rd_trk]  <= dir_p4_mem_rd_dst;
      request_slot[dir_p4_mem_rd_trk] <= wq_read_slot;
    end
  end

  // Read slots and R channel
  wire r_take;
  wire r_known;
  wire r_drop;
  wire [VH_PSN_W-1:0] r_poison;
  wire [VH_TRK_W-1:0] r_trk;
  wire [VH_DST_W-1:0] r_dst;
  wire r_beat;
  wire [VH_MEM_ROW_W-1:0] r_row;

  vh_mem_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .dir_init_done(dir_init_done),
      .ar_issue(ar_issue),
      .ar_pick(ar_pick),
      .ar_dst(request_dst[ar_pick]),
      .ar_row(request_row[ar_pick]),
      .read_slot_free_idx(read_slot_free_idx),
      .read_slot_free_any(read_slot_free_any),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .axi_rid(axi_rid),
      .axi_rresp_err(axi_rresp[1]),
      .axi_rlast(axi_rlast),
      .axi_ruser(axi_ruser),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .serve_block(serve_block),
      .rtn_head_drop(rtn_head_drop),
      .rtn_in_ready(rtn_in_ready),
      .r_take(r_take),
      .r_known(r_known),
      .r_drop(r_drop),
      .r_poison(r_poison),
      .r_trk(r_trk),
      .r_dst(r_dst),
      .r_beat(r_beat),
      .r_row(r_row)
  );

  // Row frees, from a request that is served or detached before AR, or a slot at RLAST
  wire row_detach_free = trk_mem_detach_valid && request_valid[trk_mem_detach_trk]
      && !(ar_issue && (ar_pick == trk_mem_detach_trk));
  wire row_replace_free = dir_p4_mem_rd_valid && request_valid[dir_p4_mem_rd_trk]
      && !(ar_issue && (ar_pick == dir_p4_mem_rd_trk));

  vh_mem_rows u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .row_take(dir_p4_mem_rd_valid),
      .row_line(dir_p4_mem_rd_line),
      .row_new(row_new),
      .row_any(row_any),
      .row_serve_free(serve_start),
      .row_serve(request_row[serve_pick]),
      .row_detach_free(row_detach_free),
      .row_detach(request_row[trk_mem_detach_trk]),
      .row_replace_free(row_replace_free),
      .row_replace(request_row[dir_p4_mem_rd_trk]),
      .row_last_free(r_take && r_known && axi_rlast),
      .row_last(r_row),
      .ar_issue(ar_issue),
      .ar_row(request_row[ar_pick]),
      .ar_line(ar_line)
  );

  // Return FIFO input from a serve beat or an R beat
  wire r_push = r_take && !r_drop;
  assign rtn_in_valid = serve_push || r_push;
  wire [VH_DST_W-1:0] rtn_in_dst = serve_push ? serve_dst : r_dst;
  wire [VH_TRK_W-1:0] rtn_in_trk = serve_push ? serve_trk : r_trk;
  wire rtn_in_beat = serve_push ? serve_beat : r_beat;
  wire [VH_PSN_W-1:0] rtn_in_poison = serve_push ? {VH_PSN_W{1'b1}} : r_poison;
  wire [VH_BEAT_W-1:0] rtn_in_data = serve_push ? serve_rdata : axi_rdata;
  wire [VH_AXI_ID_W-1:0] rtn_in_rid = serve_push ? {VH_AXI_ID_W{1'b0}} : axi_rid;
  wire [VH_AXI_RESP_W-1:0] rtn_in_rresp = serve_push ? {VH_AXI_RESP_W{1'b0}} : axi_rresp;
  wire [VH_LINE_W-1:0] r_line_s1;

  vh_mem_rtn u_rtn (
      .clk(clk),
      .rst_n(rst_n),
      .rtn_in_valid(rtn_in_valid),
      .rtn_in_dst(rtn_in_dst),
      .rtn_in_trk(rtn_in_trk),
      .rtn_in_beat(rtn_in_beat),
      .rtn_in_poison(rtn_in_poison),
      .rtn_in_data(rtn_in_data),
      .rtn_in_served(serve_push),
      .rtn_in_rid(rtn_in_rid),
      .rtn_in_rresp(rtn_in_rresp),
      .rtn_in_line(serve_line),
      .rtn_in_line_late(r_push),
      .rtn_line_late(r_line_s1),
      .rtn_in_ready(rtn_in_ready),
      .rtn_empty(rtn_empty),
      .rtn_head_drop(rtn_head_drop),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
      .dbuf_mem_rtn_ready(dbuf_mem_rtn_ready),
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
      .mem_cmp_rtn_trk(mem_cmp_rtn_trk)
  );

  // Events

  vh_mem_ev u_ev (
      .clk(clk),
      .rst_n(rst_n),
      .row_we(dir_p4_mem_rd_valid),
      .row_waddr(row_new),
      .row_wdata(dir_p4_mem_rd_line),
      .r_take(r_take),
      .r_known(r_known),
      .r_drop(r_drop),
      .r_row(r_row),
      .r_trk(r_trk),
      .axi_rid(axi_rid),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .r_line_s1(r_line_s1),
      .q_drop(rtn_head_drop),
      .q_trk(mem_rtn_trk),
      .q_rid(mem_rtn_rid),
      .q_rresp(mem_rtn_rresp),
      .q_beat(mem_rtn_beat),
      .q_served(mem_rtn_served),
      .q_line(mem_rtn_line),
      .wq_ev_valid(wq_ev_valid),
      .wq_ev_class(wq_ev_class),
      .wq_ev_addr(wq_ev_addr),
      .wq_ev_info(wq_ev_info),
      .wq_ev_cnt(wq_ev_cnt),
      .mem_ev_valid(mem_ev_valid),
      .mem_ev_class(mem_ev_class),
      .mem_ev_addr(mem_ev_addr),
      .mem_ev_node(mem_ev_node),
      .mem_ev_info(mem_ev_info),
      .mem_ev_cnt(mem_ev_cnt)
  );

endmodule

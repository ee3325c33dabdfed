// Memory interface checks: AXI handshakes, outstanding limits, IDs and line ordering
`default_nettype none
`include "vh_widths.vh"

module vh_mem_chk (
    input wire clk,
    input wire rst_n,
    input wire [`VH_AXI_ID_W-1:0] axi_awid,
    input wire [`VH_PA_W-1:0] axi_awaddr,
    input wire [`VH_AXI_LEN_W-1:0] axi_awlen,
    input wire [`VH_AXI_SIZE_W-1:0] axi_awsize,
    input wire [`VH_AXI_BURST_W-1:0] axi_awburst,
    input wire axi_awvalid,
    input wire axi_awready,
    input wire [`VH_BEAT_W-1:0] axi_wdata,
    input wire [`VH_BE_W-1:0] axi_wstrb,
    input wire axi_wlast,
    input wire [`VH_AXI_USER_W-1:0] axi_wuser,
    input wire axi_wvalid,
    input wire axi_wready,
    input wire [`VH_AXI_ID_W-1:0] axi_bid,
    input wire axi_bvalid,
    input wire axi_bready,
    input wire [`VH_AXI_ID_W-1:0] axi_arid,
    input wire [`VH_PA_W-1:0] axi_araddr,
    input wire [`VH_AXI_LEN_W-1:0] axi_arlen,
    input wire [`VH_AXI_SIZE_W-1:0] axi_arsize,
    input wire [`VH_AXI_BURST_W-1:0] axi_arburst,
    input wire axi_arvalid,
    input wire axi_arready,
    input wire [`VH_AXI_ID_W-1:0] axi_rid,
    input wire axi_rlast,
    input wire axi_rvalid,
    input wire axi_rready,
    input wire dir_p4_mem_rd_valid,
    input wire [`VH_LINE_W-1:0] dir_p4_mem_rd_line,
    input wire [`VH_TRK_W-1:0] dir_p4_mem_rd_trk,
    input wire dir_p4_wq_valid,
    input wire [`VH_LINE_W-1:0] dir_p4_wq_line,
    input wire [`VH_WQ_SLOT_W-1:0] mem_wq_slot_next,
    input wire mem_rtn_valid,
    input wire [`VH_DST_W-1:0] mem_rtn_dst,
    input wire [`VH_TRK_W-1:0] mem_rtn_trk,
    input wire mem_rtn_beat,
    input wire [`VH_BEAT_W-1:0] mem_rtn_data,
    input wire cmp_mem_rtn_ready,
    input wire dbuf_mem_rtn_ready,
    input wire trk_mem_detach_valid,
    input wire [`VH_TRK_W-1:0] trk_mem_detach_trk,
    input wire mem_trk_rd_dirty_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_rd_dirty_trk,
    input wire mem_dbuf_rd_valid,
    input wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    input wire mem_dbuf_rd_beat,
    input wire dbuf_mem_rd_ready,
    input wire dbuf_mem_rd_rvalid,
    input wire ar_issue,
    input wire [`VH_TRK_W-1:0] ar_pick,
    input wire mem_p3_wq_full,
    input wire lld_rtn_valid,
    input wire [`VH_DST_W-1:0] lld_rtn_dst,
    input wire [`VH_BUF_W-1:0] lld_rtn_idx,
    input wire lld_mem_rd_valid,
    input wire [`VH_WQ_SLOT_W-1:0] lld_mem_rd_slot,
    input wire dir_p4_restore_drop_valid,
    input wire [`VH_WQ_SLOT_W-1:0] dir_p4_restore_drop_slot,
    input wire [`VH_WQ_SLOT_N-1:0] wq_free_next,
    input wire [`VH_WQ_SLOT_N-1:0] wq_wr_match,
    input wire [`VH_WQ_SLOT_N-1:0] wq_rd_match,
    input wire [`VH_WQ_SLOT_N-1:0] wq_src_llc,
    input wire [`VH_TRK_N-1:0] request_valid,
    input wire [`VH_TRK_N-1:0] request_hold,
    input wire [`VH_TRK_N-1:0] request_serve,
    input wire [`VH_TRK_N-1:0] request_own,
    input wire wq_req_shown,
    input wire wq_req_live,
    input wire row_any,
    input wire rtn_head_drop
);

  localparam RD_N = `VH_AXI_RD_N;
  localparam WR_N = `VH_WQ_SLOT_N;
  localparam [`VH_DST_W-1:0] DST_EGR = 2'd0;

  wire ar_hs = axi_arvalid && axi_arready;
  wire aw_hs = axi_awvalid && axi_awready;
  wire w_hs = axi_wvalid && axi_wready;
  wire b_hs = axi_bvalid && axi_bready;
  wire r_hs = axi_rvalid && axi_rready;

  // Handshakes hold still while waiting
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_arvalid && !axi_arready) |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_awvalid && !axi_awready) |=> axi_awvalid && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_wvalid && !axi_wready) |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wlast
  ) && $stable(
      axi_wuser
  ));

  // A detach may withdraw a beat that is waiting, since that beat is never delivered
  a_rtn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_rtn_valid && !((mem_rtn_dst == DST_EGR) ? cmp_mem_rtn_ready : dbuf_mem_rtn_ready)
          && !(trk_mem_detach_valid && (trk_mem_detach_trk == mem_rtn_trk)))
      |=> mem_rtn_valid && $stable(
      mem_rtn_trk
  ) && $stable(
      mem_rtn_beat
  ) && $stable(
      mem_rtn_data
  ));

  a_dbuf_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_dbuf_rd_valid && !dbuf_mem_rd_ready) |=> mem_dbuf_rd_valid
          && $stable(
      mem_dbuf_rd_buf
  ) && $stable(
      mem_dbuf_rd_beat
  ));

  a_dbuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_dbuf_rd_valid && dbuf_mem_rd_ready) |-> ##2 dbuf_mem_rd_rvalid);

  // Every transfer is one line
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> (axi_arlen == 8'd1) && (axi_arsize == 3'd5) && (axi_arburst == 2'b01)
          && (axi_araddr[5:0] == 6'd0));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> (axi_awlen == 8'd1) && (axi_awsize == 3'd5) && (axi_awburst == 2'b01)
          && (axi_awaddr[5:0] == 6'd0));

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> (&axi_wstrb));

  // IDs in flight
  reg [RD_N-1:0] rd_live;
  reg [WR_N-1:0] wr_live;
  integer w_owed;
  integer w_beat;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live <= '0;
      wr_live <= '0;
      w_owed  <= 0;
      w_beat  <= 0;
    end else begin
      if (r_hs && axi_rlast && (axi_rid < RD_N)) rd_live[axi_rid] <= 1'b0;
      if (ar_hs) rd_live[axi_arid] <= 1'b1;
      if (b_hs && (axi_bid < WR_N)) wr_live[axi_bid[4:0]] <= 1'b0;
      if (aw_hs) wr_live[axi_awid[4:0]] <= 1'b1;
      w_owed <= w_owed + (aw_hs ? 2 : 0) - (w_hs ? 1 : 0);
      if (w_hs) w_beat <= axi_wlast ? 0 : w_beat + 1;
    end
  end

  a_arid_range :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> (axi_arid < RD_N));

  a_awid_range :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> (axi_awid < WR_N));

  a_arid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> !rd_live[axi_arid]);

  a_awid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |-> !wr_live[axi_awid[4:0]]);

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rd_live) <= RD_N);

  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(wr_live) <= WR_N);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> (w_owed > 0));

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> (axi_wlast == (w_beat == 1)));

  // Ordering by line: nothing goes on AXI while an older write of its line waits for B
  reg [`VH_LINE_W-1:0] wq_line[0:WR_N-1];
  reg [WR_N-1:0] wq_open;
  longint wq_age[0:WR_N-1];
  reg [`VH_LINE_W-1:0] rd_line[0:`VH_TRK_N-1];
  longint rd_age[0:`VH_TRK_N-1];
  longint now;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_open <= '0;
      now <= 0;
    end else begin
      now <= now + 1;
      if (b_hs && (axi_bid < WR_N)) wq_open[axi_bid[4:0]] <= 1'b0;
      if (dir_p4_wq_valid) begin
        wq_open[mem_wq_slot_next] <= 1'b1;
        wq_line[mem_wq_slot_next] <= dir_p4_wq_line;
        wq_age[mem_wq_slot_next]  <= now;
      end
      if (dir_p4_mem_rd_valid) begin
        rd_line[dir_p4_mem_rd_trk] <= dir_p4_mem_rd_line;
        rd_age[dir_p4_mem_rd_trk]  <= now;
      end
    end
  end

  function automatic bit older_write_open(input [`VH_LINE_W-1:0] line, input longint age,
                                          input int self);
    older_write_open = 1'b0;
    for (int j = 0; j < WR_N; j++)
    if ((j != self) && wq_open[j] && (wq_line[j] == line) && (wq_age[j] <= age))
      older_write_open = 1'b1;
  endfunction

  a_raw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ar_issue |-> !older_write_open(
      rd_line[ar_pick], rd_age[ar_pick], -1
  ));

  a_waw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |-> !older_write_open(
      wq_line[axi_awid[4:0]], wq_age[axi_awid[4:0]] - 1, int'(axi_awid)
  ));

  // Dirty notice comes at least two cycles ahead of the served data
  a_dirty_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_trk_rd_dirty_valid |=> !(mem_rtn_valid && (mem_rtn_trk == $past(
      mem_trk_rd_dirty_trk
  ))));

  // A read granted UC and closed by its tracker's timeout while it waits for the B of a write
  // of its line gets no data from memory. The requester must take the line dirty at once, or
  // it would hold the only good copy clean and the restore pass would yield to it.
  a_detach_held_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_mem_detach_valid && request_valid[trk_mem_detach_trk] && request_own[trk_mem_detach_trk]
          && request_hold[trk_mem_detach_trk])
      |-> mem_trk_rd_dirty_valid && (mem_trk_rd_dirty_trk == trk_mem_detach_trk));

  // Write-queue slots
  localparam [`VH_DST_W-1:0] DST_WQ = 2'd2;
  reg [WR_N-1:0] free_now;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_now <= '1;
    else free_now <= wq_free_next;
  end

  a_slot_next_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_wq_valid |-> free_now[mem_wq_slot_next]);

  a_full_conservative :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_p3_wq_full |-> ($countones(
      free_now
  ) >= 2));

  a_one_tail_wr :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wq_wr_match));

  a_one_tail_rd :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wq_rd_match));

  a_rtn_to_llc_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_rtn_valid && (lld_rtn_dst == DST_WQ)) |->
          (lld_rtn_idx[6:5] == 2'b00) && !free_now[lld_rtn_idx[4:0]] && wq_src_llc[lld_rtn_idx[4:0]]);

  // Request flags are cleared with the entry, and a shown restore names a waiting slot
  a_rq_flags_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ((request_hold | request_serve) & ~request_valid) == '0);

  a_req_shown_live :
  assert property (@(posedge clk) disable iff (!rst_n) wq_req_shown |-> wq_req_live);

  // At most 64 requests and 48 slots hold address rows, so a row is always free
  a_row_free :
  assert property (@(posedge clk) disable iff (!rst_n) dir_p4_mem_rd_valid |-> row_any);

  a_restore_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      lld_mem_rd_valid |-> !free_now[lld_mem_rd_slot]);

  // A dropped restore pass names a held slot and reads nothing from it
  a_restore_drop_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_p4_restore_drop_valid |-> !free_now[dir_p4_restore_drop_slot]
          && !(lld_mem_rd_valid && (lld_mem_rd_slot == dir_p4_restore_drop_slot)));

  // A beat dropped from the return queue and a beat taken from R are never reported in the
  // same cycle, so each late beat gets its own record
  a_late_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_head_drop |-> !axi_rready);

endmodule

bind vh_mem vh_mem_chk u_chk (
    .*,
    .wq_free_next(u_wq.free_next),
    .wq_wr_match (u_wq.write_match),
    .wq_rd_match (u_wq.read_match),
    .wq_src_llc  (u_wq.wq_src_llc),
    .wq_req_shown(u_wq.restore_shown),
    .wq_req_live (u_wq.restore_live)
);

// A failed write's slot waits for the tracker that wrote it only while that tracker is live.
// The tracker can be held from the arbiter for a silent core long after it frees, and the
// restore pass must not wait for that.
module vh_mem_wait_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire [    `VH_TRK_N-1:0] ent_live,
    input wire [`VH_WQ_SLOT_N-1:0] wq_waited,
    input wire [    `VH_TRK_W-1:0] wq_trk   [`VH_WQ_SLOT_N]
);

  for (genvar s = 0; s < `VH_WQ_SLOT_N; s++) begin : g_slot
    a_wait_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wq_waited[s] && !ent_live[wq_trk[s]]) |=> !wq_waited[s] || ent_live[wq_trk[s]]);
  end

endmodule

bind vh_home vh_mem_wait_chk u_mem_wait_chk (
    .clk(clk),
    .rst_n(home_rst_n),
    .ent_live(u_trk.ent_live),
    .wq_waited(u_mem.u_wq.wq_waited),
    .wq_trk(u_mem.u_wq.wq_trk)
);

`default_nettype wire

// The memory write queue has 32 line slots, each one AXI write with the slot number as its
// ID. A write waits for the B of an older write to the same line, and reads of a line with an
// unacknowledged write are told which slot to wait for. A slot whose B returns an error keeps
// its data, which answers the reads held on it. The failed line then has one owner: a reader
// granted UC takes it dirty, a newer write replaces it, and otherwise it goes back into the
// LLC through a restore pass, once the tracker that waited for the write has freed.
`include "vh_widths.vh"

module vh_mem_wq (
    input wire clk,
    input wire rst_n,
    input wire [`VH_SLICE_W-1:0] strap_slice_idx,
    input wire dir_init_done,
    input wire [`VH_SLA_W-1:0] dir_p1_sla,
    output wire [`VH_AXI_ID_W-1:0] axi_awid,
    output reg [`VH_PA_W-1:0] axi_awaddr,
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
    output reg axi_bready,
    input wire dir_p4_wq_valid,
    // Lines are matched by their slice-local part, which is unique inside the slice
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_LINE_W-1:0] dir_p4_wq_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire dir_p4_wq_src_llc,
    input wire [`VH_BUF_W-1:0] dir_p4_wq_buf,
    input wire dir_p4_wq_notify,
    input wire [`VH_TRK_W-1:0] dir_p4_wq_trk,
    input wire trk_free_valid,
    input wire [`VH_TRK_W-1:0] trk_free_idx,
    input wire dir_p4_mem_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_LINE_W-1:0] dir_p4_mem_rd_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire dir_p4_restore_drop_valid,
    input wire [`VH_WQ_SLOT_W-1:0] dir_p4_restore_drop_slot,
    input wire lld_rtn_valid,
    input wire [`VH_DST_W-1:0] lld_rtn_dst,
    // Write-queue returns name a slot in the low bits of the index
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_BUF_W-1:0] lld_rtn_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire lld_rtn_beat,
    input wire [`VH_BEAT_W-1:0] lld_rtn_data,
    input wire [`VH_PSN_W-1:0] lld_rtn_poison,
    input wire dbuf_mem_rd_ready,
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    input wire [`VH_PSN_W-1:0] dbuf_rd_poison,
    input wire trk_mem_p0_gnt,
    input wire lld_mem_rd_valid,
    input wire [`VH_WQ_SLOT_W-1:0] lld_mem_rd_slot,
    input wire lld_mem_rd_beat,
    input wire [`VH_WQ_SLOT_N-1:0] read_hold_slots,
    input wire serve_read_valid,
    input wire [`VH_WQ_SLOT_W-1:0] serve_read_slot,
    input wire serve_read_beat,
    input wire serve_take_valid,
    input wire [`VH_WQ_SLOT_W-1:0] detach_slot,
    input wire detach_take_valid,
    output wire detach_take_ok,
    output reg mem_p3_wq_full,
    output reg mem_p3_wq_match,
    output reg [`VH_WQ_SLOT_W-1:0] mem_wq_slot_next,
    output reg mem_trk_wr_done_valid,
    output reg [`VH_TRK_W-1:0] mem_trk_wr_done_trk,
    output reg mem_trk_wr_done_err,
    output wire mem_dbuf_rd_valid,
    output wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    output wire mem_dbuf_rd_beat,
    output wire mem_p0_req_valid,
    output wire [`VH_WQ_SLOT_W-1:0] mem_p0_req_slot,
    output wire [`VH_SLA_W-1:0] mem_p0_req_sla,
    output wire mem_lld_rd_ready,
    output wire mem_lld_rd_rvalid,
    output wire [`VH_BEAT_W-1:0] mem_lld_rd_data,
    output wire [`VH_PSN_W-1:0] mem_lld_rd_poison,
    output wire serve_read_ready,
    output wire serve_take_ok,
    output wire serve_rdata_valid,
    output wire [`VH_BEAT_W-1:0] serve_rdata,
    output wire [`VH_LINE_W-1:0] serve_read_line,
    output wire wq_read_hold,
    output wire wq_read_serve,
    output wire [`VH_WQ_SLOT_W-1:0] wq_read_slot,
    output wire wq_b_valid,
    output wire [`VH_WQ_SLOT_W-1:0] wq_b_slot,
    output wire wq_b_err,
    output reg wq_ev_valid,
    output reg [`VH_EV_W-1:0] wq_ev_class,
    output reg [`VH_PA_W-1:0] wq_ev_addr,
    output reg [`VH_EV_INFO_W-1:0] wq_ev_info,
    output reg [`VH_EV_N-1:0] wq_ev_cnt,
    output wire wq_perf_wr
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_N = VH_WQ_SLOT_N;
  localparam SLOT_W = VH_WQ_SLOT_W;

  // Slot states
  localparam SLOT_STATE_W = 3;
  localparam [SLOT_STATE_W-1:0] SLOT_FREE = 3'd0;
  localparam [SLOT_STATE_W-1:0] SLOT_WAIT = 3'd1;
  localparam [SLOT_STATE_W-1:0] SLOT_AXI = 3'd2;
  localparam [SLOT_STATE_W-1:0] SLOT_SERVE = 3'd3;
  localparam [SLOT_STATE_W-1:0] SLOT_RESTORE = 3'd4;
  localparam [SLOT_STATE_W-1:0] SLOT_GRANTED = 3'd5;

  // Slot table
  reg [SLOT_STATE_W-1:0] wq_state[0:SLOT_N-1];
  reg [VH_SLA_W-1:0] wq_sla[0:SLOT_N-1];
  reg [VH_BUF_W-1:0] wq_buf[0:SLOT_N-1];
  reg [VH_TRK_W-1:0] wq_trk[0:SLOT_N-1];
  reg [SLOT_W-1:0] wq_hold_slot[0:SLOT_N-1];
  reg [1:0] wq_beats[0:SLOT_N-1];
  reg [SLOT_N-1:0] wq_src_llc;
  reg [SLOT_N-1:0] wq_notify;
  reg [SLOT_N-1:0] wq_tail;
  reg [SLOT_N-1:0] wq_hold;
  reg [SLOT_N-1:0] wq_restored;
  reg [SLOT_N-1:0] wq_passed;
  reg [SLOT_N-1:0] wq_waited;

  // P4 line lookups
  wire [VH_SLA_W-1:0] write_sla = dir_p4_wq_line[VH_LINE_W-1:VH_SLA_LSB-VH_LINE_LSB];
  wire [VH_SLA_W-1:0] read_sla = dir_p4_mem_rd_line[VH_LINE_W-1:VH_SLA_LSB-VH_LINE_LSB];
  reg [SLOT_N-1:0] write_match;
  reg [SLOT_N-1:0] read_match;
  always @* begin : line_match
    integer s;
    for (s = 0; s < SLOT_N; s = s + 1) begin
      write_match[s] = dir_p4_wq_valid && (wq_state[s] != SLOT_FREE) && wq_tail[s] && (wq_sla[s] == write_sla);
      read_match[s] = dir_p4_mem_rd_valid && (wq_state[s] != SLOT_FREE) && wq_tail[s]
          && (wq_sla[s] == read_sla);
    end
  end

  wire [SLOT_N-1:0] write_match_hot;
  wire [SLOT_W-1:0] write_match_slot;
  wire write_match_any;
  vh_ffs #(
      .N(SLOT_N)
  ) u_write_match (
      .ffs_in(write_match),
      .ffs_onehot(write_match_hot),
      .ffs_idx(write_match_slot),
      .ffs_any(write_match_any)
  );

  wire [SLOT_N-1:0] read_match_hot;
  wire [SLOT_W-1:0] read_match_slot;
  wire read_match_any;
  vh_ffs #(
      .N(SLOT_N)
  ) u_read_match (
      .ffs_in(read_match),
      .ffs_onehot(read_match_hot),
      .ffs_idx(read_match_slot),
      .ffs_any(read_match_any)
  );

  // Queued write of the P3 op's line
  // A write enters in P4, and the set interlock keeps ops of its set out of P1 until then,
  // so the compare in P2 sees every write queued before the op.
  reg [VH_SLA_W-1:0] p2_sla;
  reg [  SLOT_N-1:0] p2_match;
  always @* begin : p2_line_match
    integer s;
    for (s = 0; s < SLOT_N; s = s + 1)
    p2_match[s] = (wq_state[s] != SLOT_FREE) && (wq_sla[s] == p2_sla);
  end

  always @(posedge clk) p2_sla <= dir_p1_sla;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_p3_wq_match <= 1'b0;
    else mem_p3_wq_match <= |p2_match;
  end

  // B response
  // A B for an ID that has no write on AXI is dropped
  assign wq_b_valid = axi_bvalid && axi_bready && !axi_bid[VH_AXI_ID_W-1]
      && (wq_state[axi_bid[SLOT_W-1:0]] == SLOT_AXI);
  assign wq_b_slot = axi_bid[SLOT_W-1:0];
  assign wq_b_err = axi_bresp[1];

  // Restore request, held on one slot until granted
  reg restore_shown;
  reg [SLOT_W-1:0] restore_slot;
  wire restore_hit = read_match[restore_slot] || write_match[restore_slot];
  wire restore_live = (wq_state[restore_slot] == SLOT_RESTORE);
  assign mem_p0_req_valid = restore_shown && restore_live && !restore_hit;
  assign mem_p0_req_slot  = restore_slot;
  assign mem_p0_req_sla   = wq_sla[restore_slot];
  wire restore_grant = mem_p0_req_valid && trk_mem_p0_gnt;

  // Read lookup result
  // A write and a read of one line in the same P4 cycle come from one op, and the write is
  // taken as the older of the two.
  wire read_same_p4 = dir_p4_wq_valid && dir_p4_mem_rd_valid && (write_sla == read_sla);
  wire [SLOT_STATE_W-1:0] read_match_state = wq_state[read_match_slot];
  wire read_on_pending = read_match_any && ((read_match_state == SLOT_WAIT) || (read_match_state == SLOT_AXI));
  // A restore pass can be replayed after its grant, so a read may still reach a granted slot.
  // It gets the poisoned data too rather than the stale memory copy.
  wire read_on_failed = read_match_any && ((read_match_state == SLOT_SERVE) || (read_match_state == SLOT_RESTORE)
      || (read_match_state == SLOT_GRANTED));
  assign wq_read_hold  = dir_p4_mem_rd_valid && (read_same_p4 || read_on_pending);
  assign wq_read_serve = dir_p4_mem_rd_valid && !read_same_p4 && read_on_failed;
  assign wq_read_slot  = read_same_p4 ? mem_wq_slot_next : read_match_slot;

  wire [SLOT_STATE_W-1:0] write_match_state = wq_state[write_match_slot];
  wire write_on_pending = write_match_any && ((write_match_state == SLOT_WAIT) || (write_match_state == SLOT_AXI))
      && !(wq_b_valid && (wq_b_slot == write_match_slot));

  // Reads held this cycle count as holders when the B decides what a failed slot does. So does
  // the tracker that waits for the write until it frees. A CleanShared may still take its line
  // back from the owner, and a restore pass run before that would yield to the owner.
  reg [SLOT_N-1:0] hold_now;
  always @* begin
    hold_now = read_hold_slots | wq_waited;
    if (wq_read_hold || wq_read_serve) hold_now[wq_read_slot] = 1'b1;
  end

  // AW choice
  reg [SLOT_N-1:0] aw_candidates;
  always @* begin : aw_ready
    integer s;
    for (s = 0; s < SLOT_N; s = s + 1) begin
      aw_candidates[s] = (wq_state[s] == SLOT_WAIT) && !wq_hold[s] && (!wq_src_llc[s] || (wq_beats[s] == 2'd2));
    end
  end

  wire aw_load;
  // Only the arbiter and search indices are used, not their one-hot forms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_N-1:0] aw_grant;
  wire [SLOT_N-1:0] restore_hot;
  wire free_any;
  wire write_order_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] aw_pick;
  wire aw_any;
  vh_rr_arb #(
      .N(SLOT_N)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(aw_candidates),
      .arb_take(aw_load),
      .arb_gnt(aw_grant),
      .arb_gnt_idx(aw_pick),
      .arb_any(aw_any)
  );
  wire aw_issue = aw_load && aw_any;
  wire [VH_LINE_W-1:0] aw_line = vh_line_of_sla(wq_sla[aw_pick], strap_slice_idx);

  // Slot next state
  reg [SLOT_STATE_W-1:0] state_next[0:SLOT_N-1];
  reg [SLOT_N-1:0] tail_next;
  reg [SLOT_N-1:0] hold_next;
  reg [SLOT_N-1:0] restored_next;
  reg [SLOT_N-1:0] passed_next;
  reg [SLOT_N-1:0] free_next;
  reg [SLOT_N-1:0] axi_next;
  wire new_valid = dir_p4_wq_valid;
  wire [SLOT_W-1:0] new_slot = mem_wq_slot_next;
  wire lld_last_read = lld_mem_rd_valid && lld_mem_rd_beat;

  // Tracker waiting for each write, until it frees
  reg [SLOT_N-1:0] waited_next;
  always @* begin : waited_slots
    integer s;
    for (s = 0; s < SLOT_N; s = s + 1) begin
      waited_next[s] = wq_waited[s] && !(trk_free_valid && (wq_trk[s] == trk_free_idx));
      if (new_valid && (new_slot == s[SLOT_W-1:0])) waited_next[s] = dir_p4_wq_notify;
    end
  end

  always @* begin : slot_next_state
    integer s;
    for (s = 0; s < SLOT_N; s = s + 1) begin
      state_next[s] = wq_state[s];
      tail_next[s] = wq_tail[s];
      hold_next[s] = wq_hold[s];
      restored_next[s] = wq_restored[s];
      passed_next[s] = wq_passed[s] || (serve_take_valid && (serve_read_slot == s[SLOT_W-1:0]))
          || (detach_take_valid && (detach_slot == s[SLOT_W-1:0]));

      // A B releases writes that wait on it, whatever its response
      if (wq_b_valid && (wq_hold_slot[s] == wq_b_slot)) hold_next[s] = 1'b0;

      case (wq_state[s])
        SLOT_WAIT: if (aw_issue && (aw_pick == s[SLOT_W-1:0])) state_next[s] = SLOT_AXI;
        // A reader granted UC whose tracker timed out while it was held has taken the line
        SLOT_AXI:
        if (wq_b_valid && (wq_b_slot == s[SLOT_W-1:0])) begin
          if (!wq_b_err) state_next[s] = SLOT_FREE;
          else if (hold_now[s]) state_next[s] = SLOT_SERVE;
          else if (wq_tail[s] && !write_match_hot[s] && !passed_next[s])
            state_next[s] = SLOT_RESTORE;
          else state_next[s] = SLOT_FREE;
        end
        // A reader that was not granted UC cannot carry the dirty line, so the line still goes
        // back into the LLC unless a reader took it, a restore has already run or a newer
        // write replaces it.
        SLOT_SERVE:
        if (!hold_now[s]) begin
          if (wq_restored[s] || passed_next[s] || !wq_tail[s] || write_match_hot[s])
            state_next[s] = SLOT_FREE;
          else state_next[s] = SLOT_RESTORE;
        end
        SLOT_RESTORE:
        if (restore_grant && (restore_slot == s[SLOT_W-1:0])) state_next[s] = SLOT_GRANTED;
        else if (read_match_hot[s] && !read_same_p4) state_next[s] = SLOT_SERVE;
        else if (write_match_hot[s]) state_next[s] = SLOT_FREE;
        // A restore pass that found a newer owner of the line ends without the data array
        SLOT_GRANTED:
        if ((lld_last_read && (lld_mem_rd_slot == s[SLOT_W-1:0]))
            || (dir_p4_restore_drop_valid && (dir_p4_restore_drop_slot == s[SLOT_W-1:0]))) begin
          state_next[s] = hold_now[s] ? SLOT_SERVE : SLOT_FREE;
          restored_next[s] = 1'b1;
        end
        default: ;
      endcase

      // A newer write of the line takes over as its tail
      if (write_match_hot[s]) tail_next[s] = 1'b0;
      if (state_next[s] == SLOT_FREE) tail_next[s] = 1'b0;

      if (new_valid && (new_slot == s[SLOT_W-1:0])) begin
        state_next[s] = SLOT_WAIT;
        tail_next[s] = 1'b1;
        hold_next[s] = write_on_pending;
        restored_next[s] = 1'b0;
        passed_next[s] = 1'b0;
      end
      free_next[s] = (state_next[s] == SLOT_FREE);
      axi_next[s]  = (state_next[s] == SLOT_AXI);
    end
  end

  // Next free slot, and full while fewer than two are left
  wire [SLOT_N-1:0] free_hot;
  wire [SLOT_W-1:0] free_first;
  vh_ffs #(
      .N(SLOT_N)
  ) u_free (
      .ffs_in(free_next),
      .ffs_onehot(free_hot),
      .ffs_idx(free_first),
      .ffs_any(free_any)
  );
  wire free_two = |(free_next & ~free_hot);

  // Next restore request to show
  reg [SLOT_N-1:0] restore_next;
  always @* begin : restore_ready
    integer s;
    for (s = 0; s < SLOT_N; s = s + 1) restore_next[s] = (state_next[s] == SLOT_RESTORE);
  end
  wire [SLOT_W-1:0] restore_first;
  wire restore_any;
  vh_ffs #(
      .N(SLOT_N)
  ) u_restore (
      .ffs_in(restore_next),
      .ffs_onehot(restore_hot),
      .ffs_idx(restore_first),
      .ffs_any(restore_any)
  );
  wire restore_keep = restore_shown && (state_next[restore_slot] == SLOT_RESTORE);

  always @(posedge clk or negedge rst_n) begin : slot_regs
    integer s;
    if (!rst_n) begin
      for (s = 0; s < SLOT_N; s = s + 1) begin
        wq_state[s] <= SLOT_FREE;
        wq_beats[s] <= 2'd0;
        wq_hold_slot[s] <= {SLOT_W{1'b0}};
      end
      wq_tail <= {SLOT_N{1'b0}};
      wq_hold <= {SLOT_N{1'b0}};
      wq_restored <= {SLOT_N{1'b0}};
      wq_passed <= {SLOT_N{1'b0}};
      wq_waited <= {SLOT_N{1'b0}};
      wq_src_llc <= {SLOT_N{1'b0}};
      wq_notify <= {SLOT_N{1'b0}};
      mem_wq_slot_next <= {SLOT_W{1'b0}};
      mem_p3_wq_full <= 1'b1;
      restore_shown <= 1'b0;
      restore_slot <= {SLOT_W{1'b0}};
      axi_bready <= 1'b0;
    end else begin
      for (s = 0; s < SLOT_N; s = s + 1) begin
        wq_state[s] <= state_next[s];
        if (new_valid && (new_slot == s[SLOT_W-1:0])) begin
          wq_beats[s] <= 2'd0;
          wq_hold_slot[s] <= write_match_slot;
        end else if (lld_rtn_valid && (lld_rtn_dst == VH_DST_WQ) && (lld_rtn_idx[SLOT_W-1:0] == s[SLOT_W-1:0])) begin
          wq_beats[s] <= wq_beats[s] + 2'd1;
        end
      end
      wq_tail <= tail_next;
      wq_hold <= hold_next;
      wq_restored <= restored_next;
      wq_passed <= passed_next;
      wq_waited <= waited_next;
      if (new_valid) begin
        wq_src_llc[new_slot] <= dir_p4_wq_src_llc;
        wq_notify[new_slot]  <= dir_p4_wq_notify;
      end
      mem_wq_slot_next <= free_first;
      mem_p3_wq_full   <= !free_two;
      if (!restore_keep) begin
        restore_shown <= restore_any;
        restore_slot  <= restore_first;
      end
      // BREADY is raised only after initialization and while a write is out
      axi_bready <= dir_init_done && (|axi_next);
    end
  end

  always @(posedge clk) begin
    if (new_valid) begin
      wq_sla[new_slot] <= write_sla;
      wq_buf[new_slot] <= dir_p4_wq_buf;
      wq_trk[new_slot] <= dir_p4_wq_trk;
    end
  end

  // Write completion to the tracker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_trk_wr_done_valid <= 1'b0;
    else mem_trk_wr_done_valid <= wq_b_valid && wq_notify[wq_b_slot];
  end

  always @(posedge clk) begin
    mem_trk_wr_done_trk <= wq_trk[wq_b_slot];
    mem_trk_wr_done_err <= wq_b_err;
  end

  // AW channel
  vh_mem_axi_addr u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .addr_load(aw_load),
      .addr_issue(aw_issue),
      .addr_id({{(VH_AXI_ID_W - SLOT_W) {1'b0}}, aw_pick}),
      .axi_axvalid(axi_awvalid),
      .axi_axready(axi_awready),
      .axi_axid(axi_awid),
      .axi_axlen(axi_awlen),
      .axi_axsize(axi_awsize),
      .axi_axburst(axi_awburst),
      .addr_perf(wq_perf_wr)
  );

  always @(posedge clk) begin
    if (aw_issue) axi_awaddr <= {aw_line, {VH_LINE_LSB{1'b0}}};
  end

  // W order follows the AW handshakes
  wire write_order_valid;
  wire write_order_ready;
  wire [SLOT_W-1:0] write_order_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W:0] write_order_level;
  /* verilator lint_on UNUSEDSIGNAL */
  vh_fifo #(
      .W(SLOT_W),
      .DEPTH(SLOT_N)
  ) u_w_order (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(axi_awvalid && axi_awready),
      .fifo_in_ready(write_order_in_ready),
      .fifo_in_data(axi_awid[SLOT_W-1:0]),
      .fifo_out_valid(write_order_valid),
      .fifo_out_ready(write_order_ready),
      .fifo_out_data(write_order_slot),
      .fifo_level(write_order_level)
  );

  // W beats, data RAM and W FIFO
  wire ecc_valid;
  wire [SLOT_W-1:0] ecc_slot;
  wire ecc_ue;
  wire [1:0] ecc_chunk;
  wire [VH_ECC_W-1:0] ecc_syndrome;

  vh_mem_wd u_wd (
      .clk(clk),
      .rst_n(rst_n),
      .order_valid(write_order_valid),
      .order_slot(write_order_slot),
      .order_ready(write_order_ready),
      .order_from_ram(wq_src_llc[write_order_slot]),
      .order_buffer(wq_buf[write_order_slot]),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wuser(axi_wuser),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .serve_read_valid(serve_read_valid),
      .serve_read_slot(serve_read_slot),
      .serve_read_beat(serve_read_beat),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_rvalid(mem_lld_rd_rvalid),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .serve_read_ready(serve_read_ready),
      .serve_rdata_valid(serve_rdata_valid),
      .serve_rdata(serve_rdata),
      .ecc_valid(ecc_valid),
      .ecc_slot(ecc_slot),
      .ecc_ue(ecc_ue),
      .ecc_chunk(ecc_chunk),
      .ecc_syndrome(ecc_syndrome)
  );

  // Once a restore pass is granted the LLC owns the line, and only one reader may take it
  assign serve_read_line = vh_line_of_sla(wq_sla[serve_read_slot], strap_slice_idx);
  assign serve_take_ok = !wq_passed[serve_read_slot] && !wq_restored[serve_read_slot]
      && (wq_state[serve_read_slot] != SLOT_GRANTED);
  assign detach_take_ok = !wq_passed[detach_slot] && !wq_restored[detach_slot]
      && (wq_state[detach_slot] != SLOT_GRANTED);

  // Events, B errors ahead of data RAM errors
  wire ev_berr = wq_b_valid && wq_b_err;
  wire ev_ecc = ecc_valid;
  wire [SLOT_W-1:0] ev_slot = ev_berr ? wq_b_slot : ecc_slot;
  wire [VH_LINE_W-1:0] ev_line = vh_line_of_sla(wq_sla[ev_slot], strap_slice_idx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_ev_valid <= 1'b0;
      wq_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      wq_ev_valid <= ev_berr || ev_ecc;
      wq_ev_cnt <= {VH_EV_N{1'b0}};
      wq_ev_cnt[VH_EV_AXI_BERR] <= ev_berr;
      wq_ev_cnt[VH_EV_WQ_ECC] <= ev_ecc;
    end
  end

  always @(posedge clk) begin
    wq_ev_class <= ev_berr ? VH_EV_AXI_BERR : VH_EV_WQ_ECC;
    wq_ev_addr <= {ev_line, {VH_LINE_LSB{1'b0}}};
    wq_ev_info <= ev_berr ? {{(VH_EV_INFO_W - SLOT_W - 2) {1'b0}}, axi_bresp, wq_b_slot}
        : {ev_slot, ecc_ue, ecc_chunk, ecc_syndrome};
  end

endmodule

// Tracker sends: one round-robin pick per cycle for each kind of send, and the outbound
// registers. The entry table raises the requests through vh_trk_pend and clears them on the
// picks that come back. Header and arm commands from the P3 decision go ahead of the picked
// ones.
`include "vh_widths.vh"

module vh_trk_send (
    input wire clk,
    input wire rst_n,

    // requests from the entries
    input wire [`VH_TRK_N-1:0] send_free_req,
    input wire [`VH_TRK_N-1:0] send_leave_req,
    input wire [`VH_TRK_N-1:0] send_rsp_req,
    input wire [`VH_TRK_N-1:0] send_dat_req,
    input wire [`VH_TRK_N-1:0] send_amo_req,
    input wire [`VH_TRK_N-1:0] send_arm_req,
    input wire [`VH_TRK_N-1:0] send_rewrite_req,
    input wire [`VH_TRK_N-1:0] send_timeout_req,
    input wire [`VH_TRK_N-1:0] send_close_req,
    input wire                 handoff_valid,
    input wire [`VH_TRK_W-1:0] handoff_idx,

    // entry fields read by the outbound registers
    input wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,
    input wire [`VH_TRK_N*`VH_TXN_W-1:0] ent_txnid_flat,
    input wire [`VH_TRK_N*`VH_GEN_W-1:0] ent_gen_flat,
    input wire [`VH_TRK_N*`VH_REQ_OPC_W-1:0] ent_opc_flat,
    input wire [`VH_TRK_N*`VH_REQ_SIZE_W-1:0] ent_size_flat,
    input wire [`VH_TRK_N*`VH_OFFSET_W-1:0] ent_offset_flat,
    input wire [`VH_TRK_N*`VH_RSP_OPC_W-1:0] ent_rsp_opc_flat,
    input wire [`VH_TRK_N*`VH_RESP_W-1:0] ent_rsp_resp_flat,
    input wire [`VH_TRK_N*`VH_ERR_W-1:0] ent_rsp_err_flat,
    input wire [`VH_TRK_N*`VH_RESP_W-1:0] ent_hdr_resp_flat,
    input wire [`VH_TRK_N*`VH_ERR_W-1:0] ent_hdr_err_flat,
    input wire [`VH_TRK_N*`VH_ARM_KIND_W-1:0] ent_arm_kind_flat,
    input wire [`VH_TRK_N-1:0] ent_cdat_src,
    input wire [`VH_TRK_N-1:0] ent_cdat_poison,
    input wire [`VH_TRK_N-1:0] ent_amo_now,
    input wire [`VH_TRK_N-1:0] ent_read_missing,
    input wire [`VH_TRK_N-1:0] ent_memory_read,
    input wire [`VH_TRK_N-1:0] ent_wait_snoop,
    input wire [`VH_TRK_N-1:0] ent_live,

    // allocation and the decision for the request op in P3
    input wire                  alloc_valid,
    input wire [ `VH_TRK_W-1:0] alloc_idx,
    input wire                  update_valid,
    input wire                  update_replay,
    input wire [ `VH_TRK_W-1:0] update_idx,
    input wire                  decision_arm_snoop,
    input wire                  decision_arm_write,
    input wire [`VH_NODE_W-1:0] decision_arm_node,
    input wire                  decision_fenced,
    input wire                  decision_response,
    input wire                  decision_header_valid,
    input wire [`VH_RESP_W-1:0] decision_header_resp,
    input wire [ `VH_ERR_W-1:0] decision_header_err,

    input wire cmp_trk_rsp_ready,
    input wire cmp_trk_dat_ready,

    // picks back to the entries
    output wire                 free_valid,
    output wire [`VH_TRK_W-1:0] free_idx,
    output wire                 leave_valid,
    output wire [`VH_TRK_W-1:0] leave_idx,
    output wire                 rsp_load,
    output wire [`VH_TRK_W-1:0] rsp_pick,
    output wire                 dat_load,
    output wire [`VH_TRK_W-1:0] dat_pick,
    output wire                 amo_valid,
    output wire [`VH_TRK_W-1:0] amo_pick,
    output wire                 amo_skip,
    output wire                 arm_take,
    output wire [`VH_TRK_W-1:0] arm_pick,
    output wire                 rewrite_take,
    output wire [`VH_TRK_W-1:0] rewrite_pick,
    output wire                 timeout_valid,
    output wire [`VH_TRK_W-1:0] timeout_pick,
    output wire                 close_valid,
    output wire [`VH_TRK_W-1:0] close_pick,

    // outbound
    output reg                      trk_arb_free_valid,
    output reg [     `VH_TRK_W-1:0] trk_arb_free_idx,
    output reg                      trk_cmp_rsp_valid,
    output reg [ `VH_RSP_OPC_W-1:0] trk_cmp_rsp_opc,
    output reg [    `VH_NODE_W-1:0] trk_cmp_rsp_tgt,
    output reg [     `VH_TXN_W-1:0] trk_cmp_rsp_txnid,
    output reg [     `VH_TRK_W-1:0] trk_cmp_rsp_trk,
    output reg [    `VH_HTID_W-1:0] trk_cmp_rsp_htid,
    output reg [    `VH_RESP_W-1:0] trk_cmp_rsp_resp,
    output reg [     `VH_ERR_W-1:0] trk_cmp_rsp_err,
    output reg                      trk_cmp_hdr_valid,
    output reg [     `VH_TRK_W-1:0] trk_cmp_hdr_trk,
    output reg [    `VH_NODE_W-1:0] trk_cmp_hdr_tgt,
    output reg [     `VH_TXN_W-1:0] trk_cmp_hdr_txnid,
    output reg [    `VH_HTID_W-1:0] trk_cmp_hdr_htid,
    output reg [    `VH_RESP_W-1:0] trk_cmp_hdr_resp,
    output reg [     `VH_ERR_W-1:0] trk_cmp_hdr_err,
    output reg                      trk_cmp_dat_valid,
    output reg [     `VH_TRK_W-1:0] trk_cmp_dat_trk,
    output reg                      trk_cmp_dat_src,
    output reg                      trk_cmp_dat_poison,
    output reg                      trk_dbuf_arm_valid,
    output reg [     `VH_TRK_W-1:0] trk_dbuf_arm_trk,
    output reg [     `VH_GEN_W-1:0] trk_dbuf_arm_gen,
    output reg [`VH_ARM_KIND_W-1:0] trk_dbuf_arm_kind,
    output reg [    `VH_NODE_W-1:0] trk_dbuf_arm_node,
    output reg                      trk_dbuf_clr_valid,
    output reg [     `VH_TRK_W-1:0] trk_dbuf_clr_trk,
    output reg                      trk_dbuf_close_valid,
    output reg [     `VH_TRK_W-1:0] trk_dbuf_close_trk,
    output reg                      trk_amo_valid,
    output reg [     `VH_TRK_W-1:0] trk_amo_trk,
    output reg [ `VH_REQ_OPC_W-1:0] trk_amo_opc,
    output reg [`VH_REQ_SIZE_W-1:0] trk_amo_size,
    output reg [  `VH_OFFSET_W-1:0] trk_amo_offset,
    output reg                      trk_mem_detach_valid,
    output reg [     `VH_TRK_W-1:0] trk_mem_detach_trk,
    output reg                      trk_snp_abort_valid,
    output reg [     `VH_TRK_W-1:0] trk_snp_abort_trk,
    output reg [       `VH_TRK_W:0] trk_perf_busy
);

  localparam N = 64;
  localparam [1:0] ARM_WR_LINE = 2'd1;
  localparam [1:0] ARM_SNP_LINE = 2'd3;

  // Picks
  wire [  5:0] free_pick;
  wire [  5:0] leave_pick;
  wire [  5:0] tmo_pick;
  wire [N-1:0] free_gnt;
  wire         free_any;
  wire [N-1:0] leave_gnt;
  wire         leave_any;
  wire [N-1:0] rsp_gnt;
  wire         rsp_any;
  wire [N-1:0] dat_gnt;
  wire         dat_any;
  wire [N-1:0] amo_gnt;
  wire         amo_any;
  wire [N-1:0] arm_gnt;
  wire         arm_any;
  wire [N-1:0] rewrite_gnt;
  wire         rewrite_any;
  wire [N-1:0] tmo_gnt;
  wire         tmo_any;
  wire [N-1:0] close_gnt;
  wire         close_any;

  wire         p3_ok = update_valid && !update_replay;
  wire         p3_arm = p3_ok && (decision_arm_snoop || decision_arm_write);
  wire         p3_hdr = p3_ok && decision_header_valid;

  // Error completions carry htid 0, so a requester that still runs sends no CompAck for them.
  // A response decided after a fenced pass is one too, because a fenced CleanShared decides
  // its Comp at a later pass, once its write is answered.
  reg  [N-1:0] error_rsp;
  reg  [N-1:0] fenced_seen;
  wire [  8:0] update_htid = {1'b0, ent_gen_flat[update_idx*2+:2], update_idx};
  wire [  8:0] pick_htid = {1'b0, ent_gen_flat[rsp_pick*2+:2], rsp_pick};
  wire [  8:0] header_htid = decision_fenced ? 9'd0 : update_htid;
  wire [  8:0] rsp_htid = error_rsp[rsp_pick] ? 9'd0 : pick_htid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_rsp   <= {N{1'b0}};
      fenced_seen <= {N{1'b0}};
    end else begin
      if (p3_ok && decision_response)
        error_rsp[update_idx] <= decision_fenced || fenced_seen[update_idx];
      if (p3_ok && decision_fenced) fenced_seen[update_idx] <= 1'b1;
      if (alloc_valid) begin
        error_rsp[alloc_idx]   <= 1'b0;
        fenced_seen[alloc_idx] <= 1'b0;
      end
    end
  end

  assign rsp_load = rsp_any && (!trk_cmp_rsp_valid || cmp_trk_rsp_ready);
  assign dat_load = dat_any && (!trk_cmp_dat_valid || cmp_trk_dat_ready);
  assign arm_take = arm_any && !p3_arm;
  assign rewrite_take = rewrite_any && !p3_hdr;

  vh_rr_arb #(
      .N(N)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_free_req),
      .arb_take(1'b1),
      .arb_gnt(free_gnt),
      .arb_gnt_idx(free_pick),
      .arb_any(free_any)
  );

  // The leave pick feeds the chain links in the CAM in the same cycle, so it uses an OR of
  // the one-hot grant for its index instead of the priority encoder in vh_rr_arb.
  reg  [N-1:0] leave_mask;
  wire [N-1:0] leave_high = send_leave_req & leave_mask;
  wire [N-1:0] leave_source = (|leave_high) ? leave_high : send_leave_req;
  assign leave_gnt = leave_source & ~(leave_source - 1'b1);
  assign leave_any = |send_leave_req;

  reg [5:0] leave_pick_or;
  integer k;
  always @* begin
    leave_pick_or = 6'd0;
    for (k = 0; k < N; k = k + 1) leave_pick_or = leave_pick_or | ({6{leave_gnt[k]}} & k[5:0]);
  end
  assign leave_pick = leave_pick_or;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) leave_mask <= {N{1'b1}};
    else if (!handoff_valid && leave_any) leave_mask <= ~((leave_gnt << 1) - 1'b1);
  end

  vh_rr_arb #(
      .N(N)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_rsp_req),
      .arb_take(rsp_load),
      .arb_gnt(rsp_gnt),
      .arb_gnt_idx(rsp_pick),
      .arb_any(rsp_any)
  );

  vh_rr_arb #(
      .N(N)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_dat_req),
      .arb_take(dat_load),
      .arb_gnt(dat_gnt),
      .arb_gnt_idx(dat_pick),
      .arb_any(dat_any)
  );

  vh_rr_arb #(
      .N(N)
  ) u_amo_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_amo_req),
      .arb_take(1'b1),
      .arb_gnt(amo_gnt),
      .arb_gnt_idx(amo_pick),
      .arb_any(amo_any)
  );

  vh_rr_arb #(
      .N(N)
  ) u_arm_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_arm_req),
      .arb_take(arm_take),
      .arb_gnt(arm_gnt),
      .arb_gnt_idx(arm_pick),
      .arb_any(arm_any)
  );

  vh_rr_arb #(
      .N(N)
  ) u_rewrite_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_rewrite_req),
      .arb_take(rewrite_take),
      .arb_gnt(rewrite_gnt),
      .arb_gnt_idx(rewrite_pick),
      .arb_any(rewrite_any)
  );

  vh_rr_arb #(
      .N(N)
  ) u_tmo_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_timeout_req),
      .arb_take(1'b1),
      .arb_gnt(tmo_gnt),
      .arb_gnt_idx(tmo_pick),
      .arb_any(tmo_any)
  );

  // A close waits for the arm it ends, which the entry leaves out of its request
  vh_rr_arb #(
      .N(N)
  ) u_close_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(send_close_req),
      .arb_take(1'b1),
      .arb_gnt(close_gnt),
      .arb_gnt_idx(close_pick),
      .arb_any(close_any)
  );

  assign free_valid = free_any;
  assign free_idx = free_pick;

  // A hand-off whose successor issues now takes the leave slot
  assign leave_valid = handoff_valid || leave_any;
  assign leave_idx = handoff_valid ? handoff_idx : leave_pick;

  assign amo_valid = amo_any;
  assign amo_skip = ent_read_missing[amo_pick];
  assign timeout_valid = tmo_any;
  assign timeout_pick = tmo_pick;
  assign close_valid = close_any;

  function [6:0] busy_count;
    input [N-1:0] vec;
    integer b;
    begin
      busy_count = 7'd0;
      for (b = 0; b < N; b = b + 1) busy_count = busy_count + {6'd0, vec[b]};
    end
  endfunction

  wire [6:0] busy_now = busy_count(ent_live);

  // Outbound registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cmp_rsp_valid <= 1'b0;
      trk_cmp_dat_valid <= 1'b0;
      trk_cmp_hdr_valid <= 1'b0;
      trk_dbuf_arm_valid <= 1'b0;
      trk_dbuf_clr_valid <= 1'b0;
      trk_dbuf_close_valid <= 1'b0;
      trk_amo_valid <= 1'b0;
      trk_mem_detach_valid <= 1'b0;
      trk_snp_abort_valid <= 1'b0;
      trk_arb_free_valid <= 1'b0;
      trk_perf_busy <= 7'd0;
    end else begin
      if (rsp_load) trk_cmp_rsp_valid <= 1'b1;
      else if (cmp_trk_rsp_ready) trk_cmp_rsp_valid <= 1'b0;
      if (dat_load) trk_cmp_dat_valid <= 1'b1;
      else if (cmp_trk_dat_ready) trk_cmp_dat_valid <= 1'b0;
      trk_cmp_hdr_valid <= p3_hdr || rewrite_take;
      trk_dbuf_arm_valid <= p3_arm || arm_take;
      trk_dbuf_clr_valid <= alloc_valid;
      trk_dbuf_close_valid <= close_any;
      trk_amo_valid <= amo_any && !amo_skip;
      trk_mem_detach_valid <= tmo_any && ent_memory_read[tmo_pick];
      trk_snp_abort_valid <= tmo_any && ent_wait_snoop[tmo_pick];
      trk_arb_free_valid <= free_any;
      trk_perf_busy <= busy_now;
    end
  end

  always @(posedge clk) begin
    if (rsp_load) begin
      trk_cmp_rsp_opc   <= ent_rsp_opc_flat[rsp_pick*4+:4];
      trk_cmp_rsp_tgt   <= ent_src_flat[rsp_pick*7+:7];
      trk_cmp_rsp_txnid <= ent_txnid_flat[rsp_pick*8+:8];
      trk_cmp_rsp_trk   <= rsp_pick;
      trk_cmp_rsp_htid  <= rsp_htid;
      trk_cmp_rsp_resp  <= ent_rsp_resp_flat[rsp_pick*3+:3];
      trk_cmp_rsp_err   <= ent_rsp_err_flat[rsp_pick*2+:2];
    end
    if (dat_load) begin
      trk_cmp_dat_trk    <= dat_pick;
      trk_cmp_dat_src    <= ent_cdat_src[dat_pick] || ent_amo_now[dat_pick];
      trk_cmp_dat_poison <= ent_cdat_poison[dat_pick] && !ent_amo_now[dat_pick];
    end
    if (p3_hdr) begin
      trk_cmp_hdr_trk   <= update_idx;
      trk_cmp_hdr_tgt   <= ent_src_flat[update_idx*7+:7];
      trk_cmp_hdr_txnid <= ent_txnid_flat[update_idx*8+:8];
      trk_cmp_hdr_htid  <= header_htid;
      trk_cmp_hdr_resp  <= decision_header_resp;
      trk_cmp_hdr_err   <= decision_header_err;
    end else begin
      trk_cmp_hdr_trk   <= rewrite_pick;
      trk_cmp_hdr_tgt   <= ent_src_flat[rewrite_pick*7+:7];
      trk_cmp_hdr_txnid <= ent_txnid_flat[rewrite_pick*8+:8];
      trk_cmp_hdr_htid  <= {1'b0, ent_gen_flat[rewrite_pick*2+:2], rewrite_pick};
      trk_cmp_hdr_resp  <= ent_hdr_resp_flat[rewrite_pick*3+:3];
      trk_cmp_hdr_err   <= ent_hdr_err_flat[rewrite_pick*2+:2];
    end
    if (p3_arm) begin
      trk_dbuf_arm_trk  <= update_idx;
      trk_dbuf_arm_gen  <= ent_gen_flat[update_idx*2+:2];
      trk_dbuf_arm_kind <= decision_arm_write ? ARM_WR_LINE : ARM_SNP_LINE;
      trk_dbuf_arm_node <= decision_arm_write ? ent_src_flat[update_idx*7+:7] : decision_arm_node;
    end else begin
      trk_dbuf_arm_trk  <= arm_pick;
      trk_dbuf_arm_gen  <= ent_gen_flat[arm_pick*2+:2];
      trk_dbuf_arm_kind <= ent_arm_kind_flat[arm_pick*2+:2];
      trk_dbuf_arm_node <= ent_src_flat[arm_pick*7+:7];
    end
    trk_dbuf_clr_trk   <= alloc_idx;
    trk_dbuf_close_trk <= close_pick;
    trk_amo_trk        <= amo_pick;
    trk_amo_opc        <= ent_opc_flat[amo_pick*5+:5];
    trk_amo_size       <= ent_size_flat[amo_pick*3+:3];
    trk_amo_offset     <= ent_offset_flat[amo_pick*6+:6];
    trk_mem_detach_trk <= tmo_pick;
    trk_snp_abort_trk  <= tmo_pick;
    trk_arb_free_idx   <= free_pick;
  end

  wire unused_ok = &{
    1'b0,
    free_gnt,
    rsp_gnt,
    dat_gnt,
    amo_gnt,
    arm_gnt,
    rewrite_gnt,
    tmo_gnt,
    close_gnt,
    1'b0
  };

endmodule

// Tracker pending sends: what each entry still has to send, and the picks that send it.
// The directory decision sets the completions, CompData, ALU starts and header rewrites at the
// end of P3, answers and the timeout add arms, closes and CompData, and vh_trk_send picks one
// request of each kind per cycle and clears it here. A completion held for a memory write is
// released once the write is done, with DERR if the write failed or its wait timed out.
`include "vh_widths.vh"

module vh_trk_pend (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire                 alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire                 alloc_data,
    input wire                 alloc_atomic,
    input wire [`VH_TRK_N-1:0] ent_live,
    // CompData held until that of the atomic ahead on the line has left. An atomic sends no
    // other completion, and its DBIDResp goes out while it waits in the chain.
    input wire [`VH_TRK_N-1:0] ent_held,

    // requests raised by the entry table
    input wire [`VH_TRK_N-1:0] send_free_req,
    input wire [`VH_TRK_N-1:0] send_leave_req,
    input wire [`VH_TRK_N-1:0] send_amo_req,
    input wire [`VH_TRK_N-1:0] send_timeout_req,
    input wire                 handoff_valid,
    input wire [`VH_TRK_W-1:0] handoff_idx,

    // entry fields and waits
    input wire [    `VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,
    input wire [     `VH_TRK_N*`VH_TXN_W-1:0] ent_txnid_flat,
    input wire [     `VH_TRK_N*`VH_GEN_W-1:0] ent_gen_flat,
    input wire [ `VH_TRK_N*`VH_REQ_OPC_W-1:0] ent_opc_flat,
    input wire [`VH_TRK_N*`VH_REQ_SIZE_W-1:0] ent_size_flat,
    input wire [  `VH_TRK_N*`VH_OFFSET_W-1:0] ent_offset_flat,
    input wire [               `VH_TRK_N-1:0] ent_amo_now,
    input wire [               `VH_TRK_N-1:0] ent_read_missing,
    input wire [               `VH_TRK_N-1:0] ent_wait_snp,
    input wire [               `VH_TRK_N-1:0] ent_dat_wait,
    input wire [               `VH_TRK_N-1:0] ent_closing,
    input wire [               `VH_TRK_N-1:0] ent_wait_rd,
    input wire [               `VH_TRK_N-1:0] ent_rd_mem,
    input wire [               `VH_TRK_N-1:0] ent_rd_buf,
    input wire [               `VH_TRK_N-1:0] ent_wait_wr,
    input wire [               `VH_TRK_N-1:0] ent_wr_mem,
    input wire [               `VH_TRK_N-1:0] ent_wait_amo,
    input wire [               `VH_TRK_N-1:0] ent_blocked,

    // decision for the request op in P3
    input wire                     upd_valid,
    input wire [    `VH_TRK_W-1:0] upd_idx,
    input wire                     upd_replay,
    input wire                     dec_p3_atomic,
    input wire                     dec_p3_comp_data,
    input wire                     dec_p3_comp_data_source,
    input wire                     dec_p3_comp_data_poison,
    input wire                     dec_p3_response,
    input wire                     dec_p3_response_end,
    input wire [`VH_RSP_OPC_W-1:0] dec_p3_response_opcode,
    input wire [   `VH_RESP_W-1:0] dec_p3_response_state,
    input wire [    `VH_ERR_W-1:0] dec_p3_response_error,
    input wire                     dec_p3_arm_snoop,
    input wire                     dec_p3_arm_write,
    input wire [   `VH_NODE_W-1:0] dec_p3_arm_node,
    input wire                     dec_p3_header_valid,
    input wire [   `VH_RESP_W-1:0] dec_p3_header_state,
    input wire [    `VH_ERR_W-1:0] dec_p3_header_error,
    input wire                     dec_p3_fenced,

    // answers
    input wire                 snp_trk_done_valid,
    input wire [`VH_TRK_W-1:0] snp_trk_done_trk,
    input wire                 snp_trk_done_dhome,
    input wire                 snp_trk_done_lost,
    input wire                 dbuf_trk_done_valid,
    input wire [`VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire                 mem_trk_wr_done_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire                 mem_trk_wr_done_err,
    input wire                 mem_trk_rd_dirty_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_rd_dirty_trk,
    input wire                 amo_trk_done_valid,
    input wire [`VH_TRK_W-1:0] amo_trk_done_trk,
    input wire                 cmp_trk_rsp_ready,
    input wire                 cmp_trk_dat_ready,

    // pending sends and the picks
    output wire [`VH_TRK_N-1:0] ent_amo_pend,
    output wire [`VH_TRK_N-1:0] ent_cdat_pend,
    output wire [`VH_TRK_N-1:0] ent_rsp_pend,
    output wire [`VH_TRK_N-1:0] ent_rsp_end,
    output wire [`VH_TRK_N-1:0] ent_arm_req,
    output wire [`VH_TRK_N-1:0] ent_hdr_rewrite,
    output wire                 free_valid,
    output wire [`VH_TRK_W-1:0] free_idx,
    output wire                 leave_valid,
    output wire [`VH_TRK_W-1:0] leave_idx,
    output wire                 rsp_load,
    output wire [`VH_TRK_W-1:0] rsp_pick,
    output wire                 amo_valid,
    output wire [`VH_TRK_W-1:0] amo_pick,
    output wire                 amo_skip,
    output wire                 timeout_valid,
    output wire [`VH_TRK_W-1:0] timeout_pick,

    // view of one entry for the op in P2
    input  wire [ `VH_TRK_W-1:0] view_idx,
    output wire [`VH_RESP_W-1:0] ent_p2_header_state,
    output wire [ `VH_ERR_W-1:0] ent_p2_header_error,

    // outbound
    output wire                      trk_arb_free_valid,
    output wire [     `VH_TRK_W-1:0] trk_arb_free_idx,
    output wire                      trk_cmp_rsp_valid,
    output wire [ `VH_RSP_OPC_W-1:0] trk_cmp_rsp_opc,
    output wire [    `VH_NODE_W-1:0] trk_cmp_rsp_tgt,
    output wire [     `VH_TXN_W-1:0] trk_cmp_rsp_txnid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_rsp_trk,
    output wire [    `VH_HTID_W-1:0] trk_cmp_rsp_htid,
    output wire [    `VH_RESP_W-1:0] trk_cmp_rsp_resp,
    output wire [     `VH_ERR_W-1:0] trk_cmp_rsp_err,
    output wire                      trk_cmp_hdr_valid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_hdr_trk,
    output wire [    `VH_NODE_W-1:0] trk_cmp_hdr_tgt,
    output wire [     `VH_TXN_W-1:0] trk_cmp_hdr_txnid,
    output wire [    `VH_HTID_W-1:0] trk_cmp_hdr_htid,
    output wire [    `VH_RESP_W-1:0] trk_cmp_hdr_resp,
    output wire [     `VH_ERR_W-1:0] trk_cmp_hdr_err,
    output wire                      trk_cmp_dat_valid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_dat_trk,
    output wire                      trk_cmp_dat_src,
    output wire                      trk_cmp_dat_poison,
    output wire                      trk_dbuf_arm_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_arm_trk,
    output wire [     `VH_GEN_W-1:0] trk_dbuf_arm_gen,
    output wire [`VH_ARM_KIND_W-1:0] trk_dbuf_arm_kind,
    output wire [    `VH_NODE_W-1:0] trk_dbuf_arm_node,
    output wire                      trk_dbuf_clr_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_clr_trk,
    output wire                      trk_dbuf_close_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_close_trk,
    output wire                      trk_amo_valid,
    output wire [     `VH_TRK_W-1:0] trk_amo_trk,
    output wire [ `VH_REQ_OPC_W-1:0] trk_amo_opc,
    output wire [`VH_REQ_SIZE_W-1:0] trk_amo_size,
    output wire [  `VH_OFFSET_W-1:0] trk_amo_offset,
    output wire                      trk_mem_detach_valid,
    output wire [     `VH_TRK_W-1:0] trk_mem_detach_trk,
    output wire                      trk_snp_abort_valid,
    output wire [     `VH_TRK_W-1:0] trk_snp_abort_trk,
    output wire [       `VH_TRK_W:0] trk_perf_busy
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;
  localparam [1:0] ARM_NONE = 2'd0;
  localparam [1:0] ARM_WR_LINE = 2'd1;
  localparam [1:0] ARM_WR_OPND = 2'd2;

  reg [N-1:0] e_amo_pend;
  reg [N-1:0] e_cdat_pend;
  reg [N-1:0] e_cdat_src;
  reg [N-1:0] e_cdat_poison;
  reg [N-1:0] e_rsp_pend;
  reg [N-1:0] e_rsp_end;
  reg [3:0] e_rsp_opc[0:N-1];
  reg [2:0] e_rsp_resp[0:N-1];
  reg [1:0] e_rsp_err[0:N-1];
  reg [N-1:0] e_arm_req;
  reg [1:0] e_arm_kind[0:N-1];
  reg [N-1:0] e_close_req;
  reg [N-1:0] e_hdr_rewrite;
  reg [2:0] e_hdr_resp[0:N-1];
  reg [1:0] e_hdr_err[0:N-1];
  reg [N-1:0] e_wr_err;

  assign ent_amo_pend = e_amo_pend;
  assign ent_cdat_pend = e_cdat_pend;
  assign ent_rsp_pend = e_rsp_pend;
  assign ent_rsp_end = e_rsp_end;
  assign ent_arm_req = e_arm_req;
  assign ent_hdr_rewrite = e_hdr_rewrite;

  wire [64*4-1:0] ent_rsp_opc_flat;
  wire [64*3-1:0] ent_rsp_resp_flat;
  wire [64*2-1:0] ent_rsp_err_flat;
  wire [64*3-1:0] ent_hdr_resp_flat;
  wire [64*2-1:0] ent_hdr_err_flat;
  wire [64*2-1:0] ent_arm_kind_flat;

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_send_flat
      assign ent_rsp_opc_flat[gi*4+:4]  = e_rsp_opc[gi];
      assign ent_rsp_resp_flat[gi*3+:3] = e_rsp_resp[gi];
      assign ent_rsp_err_flat[gi*2+:2]  = e_rsp_err[gi];
      assign ent_hdr_resp_flat[gi*3+:3] = e_hdr_resp[gi];
      assign ent_hdr_err_flat[gi*2+:2]  = e_hdr_err[gi];
      assign ent_arm_kind_flat[gi*2+:2] = e_arm_kind[gi];
    end
  endgenerate

  // One pick per cycle for each kind of send
  wire       dat_load;
  wire [5:0] dat_pick;
  wire       arm_take;
  wire [5:0] arm_pick;
  wire       rewrite_take;
  wire [5:0] rewrite_pick;
  wire       close_any;
  wire [5:0] close_pick;

  vh_trk_send u_send (
      .clk(clk),
      .rst_n(rst_n),
      .send_free_req(send_free_req),
      .send_leave_req(send_leave_req),
      .send_rsp_req(e_rsp_pend & ~e_arm_req),
      .send_dat_req((e_cdat_pend | ent_amo_now) & ~ent_held),
      .send_amo_req(send_amo_req),
      .send_arm_req(e_arm_req),
      .send_rewrite_req(e_hdr_rewrite),
      .send_timeout_req(send_timeout_req),
      .send_close_req(e_close_req & ~e_arm_req),
      .handoff_valid(handoff_valid),
      .handoff_idx(handoff_idx),
      .ent_src_flat(ent_src_flat),
      .ent_txnid_flat(ent_txnid_flat),
      .ent_gen_flat(ent_gen_flat),
      .ent_opc_flat(ent_opc_flat),
      .ent_size_flat(ent_size_flat),
      .ent_offset_flat(ent_offset_flat),
      .ent_rsp_opc_flat(ent_rsp_opc_flat),
      .ent_rsp_resp_flat(ent_rsp_resp_flat),
      .ent_rsp_err_flat(ent_rsp_err_flat),
      .ent_hdr_resp_flat(ent_hdr_resp_flat),
      .ent_hdr_err_flat(ent_hdr_err_flat),
      .ent_arm_kind_flat(ent_arm_kind_flat),
      .ent_cdat_src(e_cdat_src),
      .ent_cdat_poison(e_cdat_poison),
      .ent_amo_now(ent_amo_now),
      .ent_read_missing(ent_read_missing),
      .ent_memory_read(ent_wait_rd & ent_rd_mem),
      .ent_wait_snoop(ent_wait_snp),
      .ent_live(ent_live),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .update_valid(upd_valid),
      .update_replay(upd_replay),
      .update_idx(upd_idx),
      .decision_arm_snoop(dec_p3_arm_snoop),
      .decision_arm_write(dec_p3_arm_write),
      .decision_arm_node(dec_p3_arm_node),
      .decision_fenced(dec_p3_fenced),
      .decision_response(dec_p3_response || dec_p3_response_end),
      .decision_header_valid(dec_p3_header_valid),
      .decision_header_resp(dec_p3_header_state),
      .decision_header_err(dec_p3_header_error),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .free_valid(free_valid),
      .free_idx(free_idx),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .rsp_load(rsp_load),
      .rsp_pick(rsp_pick),
      .dat_load(dat_load),
      .dat_pick(dat_pick),
      .amo_valid(amo_valid),
      .amo_pick(amo_pick),
      .amo_skip(amo_skip),
      .arm_take(arm_take),
      .arm_pick(arm_pick),
      .rewrite_take(rewrite_take),
      .rewrite_pick(rewrite_pick),
      .timeout_valid(timeout_valid),
      .timeout_pick(timeout_pick),
      .close_valid(close_any),
      .close_pick(close_pick),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx),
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
      .trk_perf_busy(trk_perf_busy)
  );

  // Pending sends
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_amo_pend <= {N{1'b0}};
      e_cdat_pend <= {N{1'b0}};
      e_cdat_src <= {N{1'b0}};
      e_cdat_poison <= {N{1'b0}};
      e_rsp_pend <= {N{1'b0}};
      e_rsp_end <= {N{1'b0}};
      e_arm_req <= {N{1'b0}};
      e_close_req <= {N{1'b0}};
      e_hdr_rewrite <= {N{1'b0}};
      e_wr_err <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) begin
        e_rsp_opc[e]  <= VH_RSP_COMP;
        e_rsp_resp[e] <= VH_ST_I;
        e_rsp_err[e]  <= VH_ERR_OK;
        e_arm_kind[e] <= ARM_NONE;
        e_hdr_resp[e] <= VH_ST_I;
        e_hdr_err[e]  <= VH_ERR_OK;
      end
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[5:0])) begin
          // I/O writes and atomics send their DBID and arm their WrData
          e_close_req[e] <= 1'b0;
          e_amo_pend[e] <= 1'b0;
          e_cdat_pend[e] <= 1'b0;
          e_rsp_pend[e] <= alloc_data;
          e_rsp_end[e] <= 1'b0;
          e_rsp_opc[e] <= alloc_atomic ? VH_RSP_DBID : VH_RSP_COMP_DBID;
          e_rsp_resp[e] <= VH_ST_I;
          e_rsp_err[e] <= VH_ERR_OK;
          e_arm_req[e] <= alloc_data;
          e_arm_kind[e] <= alloc_atomic ? ARM_WR_OPND : ARM_WR_LINE;
          e_hdr_rewrite[e] <= 1'b0;
          e_hdr_resp[e] <= VH_ST_I;
          e_hdr_err[e] <= VH_ERR_OK;
          e_wr_err[e] <= 1'b0;
        end else if (ent_live[e]) begin
          // Decision at the end of P3
          if (upd_valid && (upd_idx == e[5:0]) && !upd_replay) begin
            if (dec_p3_atomic) e_amo_pend[e] <= 1'b1;
            if (dec_p3_comp_data) begin
              e_cdat_pend[e] <= 1'b1;
              e_cdat_src[e] <= dec_p3_comp_data_source;
              e_cdat_poison[e] <= dec_p3_comp_data_poison;
            end
            if (dec_p3_response || dec_p3_response_end) begin
              e_rsp_pend[e] <= dec_p3_response;
              e_rsp_end[e]  <= dec_p3_response_end;
              e_rsp_opc[e]  <= dec_p3_response_opcode;
              e_rsp_resp[e] <= dec_p3_response_state;
              // A failed memory write of the request stays reported
              e_rsp_err[e]  <= e_wr_err[e] ? VH_ERR_DERR : dec_p3_response_error;
            end
            if (dec_p3_header_valid) begin
              e_hdr_resp[e] <= dec_p3_header_state;
              e_hdr_err[e]  <= dec_p3_header_error;
            end
          end

          // Answers
          if (snp_trk_done_valid && (snp_trk_done_trk == e[5:0]) && ent_wait_snp[e] &&
              ent_dat_wait[e] && !ent_closing[e] && !snp_trk_done_dhome) begin
            e_arm_req[e]  <= 1'b1;
            e_arm_kind[e] <= ARM_NONE;
          end
          if (dbuf_trk_done_valid && (dbuf_trk_done_trk == e[5:0]) && ent_dat_wait[e])
            e_close_req[e] <= 1'b0;
          // The buffer fills a fenced owner's data with poison, as after a timeout
          if (snp_trk_done_valid && (snp_trk_done_trk == e[5:0]) && snp_trk_done_lost &&
              ent_dat_wait[e] && !ent_closing[e])
            e_close_req[e] <= 1'b1;
          if (mem_trk_wr_done_valid && (mem_trk_wr_done_trk == e[5:0]) && ent_wait_wr[e] &&
              ent_wr_mem[e] && mem_trk_wr_done_err)
            e_wr_err[e] <= 1'b1;
          if (amo_trk_done_valid && (amo_trk_done_trk == e[5:0]) && ent_wait_amo[e]) begin
            e_cdat_pend[e] <= 1'b1;
            e_cdat_src[e] <= 1'b1;
            e_cdat_poison[e] <= 1'b0;
          end
          if (mem_trk_rd_dirty_valid && (mem_trk_rd_dirty_trk == e[5:0]) &&
              (e_hdr_resp[e] == VH_ST_UC)) begin
            e_hdr_rewrite[e] <= 1'b1;
            e_hdr_resp[e] <= VH_ST_UD;
          end

          // A completion held for a memory write goes out once the write is done
          if (e_rsp_end[e] && !ent_wait_wr[e] && !ent_blocked[e]) begin
            e_rsp_end[e]  <= 1'b0;
            e_rsp_pend[e] <= 1'b1;
            if (e_wr_err[e]) e_rsp_err[e] <= VH_ERR_DERR;
          end

          // Sends
          if (rsp_load && (rsp_pick == e[5:0])) e_rsp_pend[e] <= 1'b0;
          if (dat_load && (dat_pick == e[5:0])) e_cdat_pend[e] <= 1'b0;
          if (arm_take && (arm_pick == e[5:0])) e_arm_req[e] <= 1'b0;
          if (close_any && (close_pick == e[5:0])) e_close_req[e] <= 1'b0;
          if (rewrite_take && (rewrite_pick == e[5:0])) e_hdr_rewrite[e] <= 1'b0;
          if (amo_valid && (amo_pick == e[5:0])) begin
            e_amo_pend[e] <= 1'b0;
            if (amo_skip) begin
              // The line never came, so the old value goes back poisoned
              e_cdat_pend[e] <= 1'b1;
              e_cdat_src[e] <= 1'b1;
              e_cdat_poison[e] <= 1'b1;
            end
          end

          // Close whatever is outstanding
          if (timeout_valid && (timeout_pick == e[5:0])) begin
            // The buffer fills what never came with poisoned zeros and then reports done, so the
            // tracker goes on as if the data had arrived
            if (ent_dat_wait[e] && !ent_closing[e]) e_close_req[e] <= 1'b1;
            // A memory write whose response never came counts as failed
            if (ent_wait_wr[e] && ent_wr_mem[e]) e_wr_err[e] <= 1'b1;
            if (ent_wait_rd[e] && ent_rd_mem[e] && !ent_rd_buf[e]) begin
              e_cdat_pend[e] <= 1'b1;
              e_cdat_src[e] <= 1'b0;
              e_cdat_poison[e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // View for the op in P2
  assign ent_p2_header_state = e_hdr_resp[view_idx];
  assign ent_p2_header_error = e_hdr_err[view_idx];

endmodule
